module sb_order (
    clk,
    rst_n,
    cm_valid,
    cm_ld_cnt,
    cm_sq_cnt,
    l1st0_ready,
    l1st1_ready,
    reg_coalesce_disable,
    sq_window_kind,
    sq_window_line,
    sq_window_start,
    sq_window_end,
    sq_window_split,
    sq_window_data,
    sq_window_line2,
    sq_window_end2
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 8;
  parameter MDP_ENTRIES = 64;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input cm_valid;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input l1st0_ready;
  input l1st1_ready;
  input reg_coalesce_disable;
  input [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  input [SQ_WINDOW-1:0] sq_window_split;
  input [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  localparam ENTRY_W = DW_W + DATA_W + DW_BYTES;
  localparam OP_RAW_W = KIND_W + 2 * LINE_W + 3 * LINE_OFF_W + 1 + DATA_W;
  localparam COUNT_W = SB_PTR_W;
  localparam [COUNT_W-1:0] ENTRIES = SB_ENTRIES;

  wire cm_ready;
  wire sb_cm_fire;
  wire l1st0_valid;
  wire [DW_W-1:0] l1st0_addr;
  wire [DATA_W-1:0] l1st0_data;
  wire [DW_BYTES-1:0] l1st0_mask;
  wire l1st1_valid;
  wire [DW_W-1:0] l1st1_addr;
  wire [DATA_W-1:0] l1st1_data;
  wire [DW_BYTES-1:0] l1st1_mask;
  wire sb_lp0_s1_hit;
  wire [SB_ENTRIES-1:0] sb_lp0_s1_hit_oh;
  wire [DATA_W-1:0] sb_lp0_s2_data;
  wire [DW_BYTES-1:0] sb_lp0_s2_mask;
  wire [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;
  wire sb_lp1_s1_hit;
  wire [SB_ENTRIES-1:0] sb_lp1_s1_hit_oh;
  wire [DATA_W-1:0] sb_lp1_s2_data;
  wire [DW_BYTES-1:0] sb_lp1_s2_mask;
  wire [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;
  wire [SB_ENTRIES-1:0] sb_valid;
  wire sb_empty;
  wire [CNT2_W-1:0] sb_ev_stores;

  // the load searches change no state and stay idle
  chl_sb #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES),
      .SB_COALESCE(SB_COALESCE)
  ) u_sb (
      .clk(clk),
      .rst_n(rst_n),
      .cm_valid(cm_valid),
      .cm_ready(cm_ready),
      .cm_ld_cnt(cm_ld_cnt),
      .cm_sq_cnt(cm_sq_cnt),
      .sb_cm_fire(sb_cm_fire),
      .l1st0_valid(l1st0_valid),
      .l1st0_ready(l1st0_ready),
      .l1st0_addr(l1st0_addr),
      .l1st0_data(l1st0_data),
      .l1st0_mask(l1st0_mask),
      .l1st1_valid(l1st1_valid),
      .l1st1_ready(l1st1_ready),
      .l1st1_addr(l1st1_addr),
      .l1st1_data(l1st1_data),
      .l1st1_mask(l1st1_mask),
      .lp0_s1_search(1'b0),
      .lp0_s1_line({LINE_W{1'b0}}),
      .lp0_s1_start({LINE_OFF_W{1'b0}}),
      .lp0_s1_end({LINE_OFF_W{1'b0}}),
      .sb_lp0_s1_hit(sb_lp0_s1_hit),
      .sb_lp0_s1_hit_oh(sb_lp0_s1_hit_oh),
      .lp0_s2_sb_sel({SB_ENTRIES{1'b0}}),
      .sb_lp0_s2_data(sb_lp0_s2_data),
      .sb_lp0_s2_mask(sb_lp0_s2_mask),
      .sb_lp0_s2_dw(sb_lp0_s2_dw),
      .lp1_s1_search(1'b0),
      .lp1_s1_line({LINE_W{1'b0}}),
      .lp1_s1_start({LINE_OFF_W{1'b0}}),
      .lp1_s1_end({LINE_OFF_W{1'b0}}),
      .sb_lp1_s1_hit(sb_lp1_s1_hit),
      .sb_lp1_s1_hit_oh(sb_lp1_s1_hit_oh),
      .lp1_s2_sb_sel({SB_ENTRIES{1'b0}}),
      .sb_lp1_s2_data(sb_lp1_s2_data),
      .sb_lp1_s2_mask(sb_lp1_s2_mask),
      .sb_lp1_s2_dw(sb_lp1_s2_dw),
      .reg_coalesce_disable(reg_coalesce_disable),
      .sb_valid(sb_valid),
      .sb_empty(sb_empty),
      .sb_ev_stores(sb_ev_stores),
      .sq_window_kind(sq_window_kind),
      .sq_window_line(sq_window_line),
      .sq_window_start(sq_window_start),
      .sq_window_end(sq_window_end),
      .sq_window_split(sq_window_split),
      .sq_window_data(sq_window_data),
      .sq_window_line2(sq_window_line2),
      .sq_window_end2(sq_window_end2)
  );

  // op fields
  function automatic [KIND_W-1:0] op_kind(input logic [OP_RAW_W-1:0] op);
    return op[OP_RAW_W-1-:KIND_W];
  endfunction

  function automatic [LINE_W-1:0] op_line(input logic [OP_RAW_W-1:0] op);
    return op[OP_RAW_W-KIND_W-1-:LINE_W];
  endfunction

  function automatic [LINE_OFF_W-1:0] op_start(input logic [OP_RAW_W-1:0] op);
    return op[OP_RAW_W-KIND_W-LINE_W-1-:LINE_OFF_W];
  endfunction

  function automatic [LINE_OFF_W-1:0] op_end(input logic [OP_RAW_W-1:0] op);
    return op[OP_RAW_W-KIND_W-LINE_W-LINE_OFF_W-1-:LINE_OFF_W];
  endfunction

  function automatic op_split(input logic [OP_RAW_W-1:0] op);
    return op[LINE_W+LINE_OFF_W+DATA_W];
  endfunction

  function automatic [DATA_W-1:0] op_data(input logic [OP_RAW_W-1:0] op);
    return op[LINE_W+LINE_OFF_W+:DATA_W];
  endfunction

  function automatic [LINE_W-1:0] op_line2(input logic [OP_RAW_W-1:0] op);
    return op[LINE_OFF_W+:LINE_W];
  endfunction

  function automatic [LINE_OFF_W-1:0] op_end2(input logic [OP_RAW_W-1:0] op);
    return op[LINE_OFF_W-1:0];
  endfunction

  // size less one, from the byte range
  function automatic [LINE_OFF_W:0] op_last(input logic [OP_RAW_W-1:0] op);
    logic [LINE_OFF_W:0] start;
    start = {1'b0, op_start(op)};
    if (op_split(op)) return {1'b1, op_end2(op)} - start;
    else return {1'b0, op_end(op)} - start;
  endfunction

  // a store of 1, 2, 4 or 8 bytes, split exactly when it leaves the line
  function automatic op_legal(input logic [OP_RAW_W-1:0] op);
    logic [LINE_OFF_W:0] last;
    logic [LINE_OFF_W:0] reach;
    last  = op_last(op);
    reach = {1'b0, op_start(op)} + last;
    return (last == 0 || last == 1 || last == 3 || last == 7) &&
        (op_split(op) ? (op_end(op) == {LINE_OFF_W{1'b1}} && reach[LINE_OFF_W]) :
         (op_end(op) >= op_start(op)));
  endfunction

  // byte position of the last byte, counted from the start of the line, past 63 in line2
  function automatic [LINE_OFF_W:0] op_reach(input logic [OP_RAW_W-1:0] op);
    return {1'b0, op_start(op)} + op_last(op);
  endfunction

  function automatic op_upper(input logic [OP_RAW_W-1:0] op);
    logic [LINE_OFF_W:0] reach;
    reach = op_reach(op);
    return reach[LINE_OFF_W:DW_OFF_W] != {1'b0, op_start(op) >> DW_OFF_W};
  endfunction

  // one doubleword of a store: its bytes placed from the start offset over two doublewords
  function automatic [ENTRY_W-1:0] op_part(input logic [OP_RAW_W-1:0] op, input logic upper);
    logic [LINE_OFF_W:0] reach;
    logic [LINE_OFF_W-1:0] start;
    logic [DW_BYTES-1:0] bytes;
    logic [2*DW_BYTES-1:0] wide_mask;
    logic [2*DATA_W-1:0] wide_data;
    logic [DW_W-1:0] addr;
    start = op_start(op);
    reach = op_reach(op);
    bytes = ~({DW_BYTES{1'b1}} << 1 << op_last(op));
    wide_mask = {{DW_BYTES{1'b0}}, bytes} << start[DW_OFF_W-1:0];
    wide_data = {{DATA_W{1'b0}}, op_data(op) & byte_bits(bytes)} << {start[DW_OFF_W-1:0], 3'b000};
    if (!upper) addr = {op_line(op), start[LINE_OFF_W-1:DW_OFF_W]};
    else if (reach[LINE_OFF_W]) addr = {op_line2(op), reach[LINE_OFF_W-1:DW_OFF_W]};
    else addr = {op_line(op), reach[LINE_OFF_W-1:DW_OFF_W]};
    return upper ? {addr, wide_data[2*DATA_W-1:DATA_W], wide_mask[2*DW_BYTES-1:DW_BYTES]} :
        {addr, wide_data[DATA_W-1:0], wide_mask[DW_BYTES-1:0]};
  endfunction

  function automatic [DATA_W-1:0] byte_bits(input logic [DW_BYTES-1:0] mask);
    for (int i = 0; i < DW_BYTES; i++) byte_bits[i*8+:8] = {8{mask[i]}};
  endfunction

  // index of a position below twice the size, around the ring
  function automatic [SB_IDX_W-1:0] ring(input int position);
    return position >= SB_ENTRIES ? position - SB_ENTRIES : position;
  endfunction

  function automatic [ENTRY_W-1:0] masked(input logic [ENTRY_W-1:0] image);
    return {
      image[ENTRY_W-1-:DW_W], image[DW_BYTES+:DATA_W] & byte_bits(image[DW_BYTES-1:0]),
      image[DW_BYTES-1:0]
    };
  endfunction

  // reset in the first cycle only, and no commit before an op can have been allocated
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  reg [1:0] awake;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake <= 2'd0;
    else if (awake != 2'd2) awake <= awake + 2'd1;
  end

  // window slots and the ops that retire from it
  wire [SQ_WINDOW*OP_RAW_W-1:0] window_op;
  genvar s;
  generate
    for (s = 0; s < SQ_WINDOW; s = s + 1) begin : g_slot
      assign window_op[s*OP_RAW_W+:OP_RAW_W] = {
        sq_window_kind[s*KIND_W+:KIND_W],
        sq_window_line[s*LINE_W+:LINE_W],
        sq_window_start[s*LINE_OFF_W+:LINE_OFF_W],
        sq_window_end[s*LINE_OFF_W+:LINE_OFF_W],
        sq_window_split[s],
        sq_window_data[s*DATA_W+:DATA_W],
        sq_window_line2[s*LINE_W+:LINE_W],
        sq_window_end2[s*LINE_OFF_W+:LINE_OFF_W]
      };
    end
  endgenerate

  // The SQ registers its window before the head moves by the commit of the same cycle, so a
  // commit in cycle N retires the ops that the window of cycle N-1 holds past the commits of
  // cycles N-2 and N-1. Their contents are those of that window, whatever the window held before.
  wire [CNT2_W-1:0] retiring = sb_cm_fire ? cm_sq_cnt : 2'd0;
  reg [CNT2_W-1:0] retired_last;
  reg [OP_RAW_W-1:0] op0;
  reg [OP_RAW_W-1:0] op1;
  wire [2:0] next_slot = {1'b0, retired_last} + {1'b0, retiring};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) retired_last <= 2'd0;
    else retired_last <= retiring;
  end

  always @(posedge clk) begin
    op0 <= window_op[next_slot*OP_RAW_W+:OP_RAW_W];
    op1 <= window_op[(next_slot+3'd1)*OP_RAW_W+:OP_RAW_W];
  end

  wire commit0 = retiring != 2'd0;
  wire commit1 = retiring == 2'd2;
  wire store0 = commit0 && op_kind(op0) == KIND_STORE;
  wire store1 = commit1 && op_kind(op1) == KIND_STORE;
  wire barrier0 = commit0 && !store0;
  wire barrier1 = commit1 && !store1;

  // port rules
  always @(*) begin
    if (rst_n) begin
      assume (!l1st1_ready || l1st0_ready);
      assume (cm_ld_cnt <= 2'd2 && cm_sq_cnt <= 2'd2);
      if (awake != 2'd2) assume (!cm_valid);
      if (commit0) assume (op_kind(op0) >= KIND_STORE && op_kind(op0) <= KIND_FENCE_TSO);
      if (commit1) assume (op_kind(op1) >= KIND_STORE && op_kind(op1) <= KIND_FENCE_TSO);
      if (store0) assume (op_legal(op0));
      if (store1) assume (op_legal(op1));
    end
  end

  // doublewords committed in this cycle, in commit order
  wire [3:0] part_valid = {store1 && op_upper(op1), store1, store0 && op_upper(op0), store0};
  wire [4*ENTRY_W-1:0] part_image = {
    op_part(op1, 1'b1), op_part(op1, 1'b0), op_part(op0, 1'b1), op_part(op0, 1'b0)
  };

  // expected entries in a circular buffer from expect_head, after the coalescing rules
  reg [SB_ENTRIES-1:0][DW_W-1:0] expect_addr;
  reg [SB_ENTRIES-1:0][DATA_W-1:0] expect_data;
  reg [SB_ENTRIES-1:0][DW_BYTES-1:0] expect_mask;
  reg [SB_ENTRIES-1:0] expect_closed;
  reg [SB_ENTRIES-1:0] expect_superseded;
  reg [SB_IDX_W-1:0] expect_head;
  reg [COUNT_W-1:0] expect_count;

  reg [SB_ENTRIES-1:0][DW_W-1:0] after_addr;
  reg [SB_ENTRIES-1:0][DATA_W-1:0] after_data;
  reg [SB_ENTRIES-1:0][DW_BYTES-1:0] after_mask;
  reg [SB_ENTRIES-1:0] after_closed;
  reg [SB_ENTRIES-1:0] after_superseded;
  reg [SB_ENTRIES-1:0] after_valid;
  reg [COUNT_W-1:0] after_count;
  reg [2:0] merges;

  wire lane0_fire = l1st0_valid & l1st0_ready;
  wire lane1_fire = l1st1_valid & l1st1_ready;
  wire [1:0] drains = {1'b0, lane0_fire} + {1'b0, lane1_fire};

  // age of each entry, 0 for the oldest
  reg [SB_ENTRIES-1:0][SB_IDX_W-1:0] age;
  reg [SB_ENTRIES-1:0] expect_valid;
  always @(*) begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      age[i] = ring(i + SB_ENTRIES - expect_head);
      expect_valid[i] = {1'b0, age[i]} < expect_count;
    end
  end

  always @(*) begin
    logic [ENTRY_W-1:0] part;
    logic merged;
    logic [SB_IDX_W-1:0] slot;
    after_addr = expect_addr;
    after_data = expect_data;
    after_mask = expect_mask;
    after_closed = expect_closed;
    after_superseded = expect_superseded;
    after_valid = expect_valid;
    after_count = expect_count;
    merges = 3'd0;
    for (int p = 0; p < 4; p++) begin
      if (p == 2 && barrier0) after_closed = {SB_ENTRIES{1'b1}};
      if (part_valid[p]) begin
        part = part_image[p*ENTRY_W+:ENTRY_W];
        // The youngest entry of the doubleword at the start of the cycle is the one that no later
        // write of the same doubleword has superseded, because entries drain in the order written.
        merged = 1'b0;
        for (int i = 0; i < SB_ENTRIES; i++) begin
          if (SB_COALESCE != 0 && !reg_coalesce_disable && expect_valid[i] &&
              !expect_superseded[i] && !after_closed[i] && age[i] >= 4 &&
              expect_addr[i] == part[ENTRY_W-1-:DW_W]) begin
            for (int b = 0; b < DW_BYTES; b++) begin
              if (part[b]) begin
                after_mask[i][b] = 1'b1;
                after_data[i][b*8+:8] = part[DW_BYTES+b*8+:8];
              end
            end
            merged = 1'b1;
          end
        end
        if (merged) begin
          merges = merges + 3'd1;
        end else begin
          for (int i = 0; i < SB_ENTRIES; i++)
          if (after_valid[i] && after_addr[i] == part[ENTRY_W-1-:DW_W]) after_superseded[i] = 1'b1;
          slot = ring(int'(expect_head) + int'(after_count));
          after_valid[slot] = 1'b1;
          after_superseded[slot] = 1'b0;
          after_addr[slot] = part[ENTRY_W-1-:DW_W];
          after_data[slot] = part[DW_BYTES+:DATA_W];
          after_mask[slot] = part[DW_BYTES-1:0];
          after_closed[slot] = 1'b0;
          after_count = after_count + 1'b1;
        end
      end
    end
    if (barrier1) after_closed = {SB_ENTRIES{1'b1}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_head  <= {SB_IDX_W{1'b0}};
      expect_count <= {COUNT_W{1'b0}};
    end else begin
      expect_head  <= ring(int'(expect_head) + int'(drains));
      expect_count <= after_count - drains;
    end
  end

  always @(posedge clk) begin
    expect_addr <= after_addr;
    expect_data <= after_data;
    expect_mask <= after_mask;
    expect_closed <= after_closed;
    expect_superseded <= after_superseded;
  end

  // entries present since the previous cycle and not drained in it
  reg [COUNT_W-1:0] settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= {COUNT_W{1'b0}};
    else settled <= expect_count - drains;
  end

  wire [SB_IDX_W-1:0] expect_second = ring(int'(expect_head) + 1);
  wire [ENTRY_W-1:0] lane0_image = masked({l1st0_addr, l1st0_data, l1st0_mask});
  wire [ENTRY_W-1:0] lane1_image = masked({l1st1_addr, l1st1_data, l1st1_mask});
  wire [ENTRY_W-1:0] expect0 = masked(
      {expect_addr[expect_head], expect_data[expect_head], expect_mask[expect_head]}
  );
  wire [ENTRY_W-1:0] expect1 = masked(
      {expect_addr[expect_second], expect_data[expect_second], expect_mask[expect_second]}
  );

  // buffer state against the expected entries
  wire [SB_ENTRIES-1:0] open_bits;
  wire [SB_ENTRIES-1:0] near_bits;
  generate
    if (SB_COALESCE != 0) begin : g_open
      assign open_bits = u_sb.g_coalesce.sb_open;
      assign near_bits = u_sb.g_coalesce.near_head;
    end else begin : g_closed
      assign open_bits = {SB_ENTRIES{1'b0}};
      assign near_bits = {SB_ENTRIES{1'b0}};
    end
  endgenerate

  reg entries_match;
  reg open_match;
  reg near_match;
  always @(*) begin
    entries_match = 1'b1;
    open_match = 1'b1;
    near_match = 1'b1;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      if (near_bits[i] != (age[i] < 4)) near_match = 1'b0;
      if (expect_valid[i]) begin
        if (masked({u_sb.sb_addr[i*DW_W+:DW_W], u_sb.sb_data[i*DATA_W+:DATA_W],
                    u_sb.sb_mask[i*DW_BYTES+:DW_BYTES]}) !=
            masked({expect_addr[i], expect_data[i], expect_mask[i]}))
          entries_match = 1'b0;
        if (open_bits[i] != (!expect_closed[i] && !expect_superseded[i])) open_match = 1'b0;
      end
    end
  end

  // staged head images against the ops they were taken from
  wire stage0_ok = u_sb.head0_kind == op_kind(op0) &&
      (op_kind(op0) != KIND_STORE || !op_legal(op0) ||
       (u_sb.head0_cross == op_upper(op0) &&
        masked(u_sb.head0_first) == op_part(op0, 1'b0) &&
        (!op_upper(op0) || masked(u_sb.head0_second) == op_part(op0, 1'b1))));
  wire stage1_ok = u_sb.head1_kind == op_kind(op1) &&
      (op_kind(op1) != KIND_STORE || !op_legal(op1) ||
       (u_sb.head1_cross == op_upper(op1) &&
        masked(u_sb.head1_first) == op_part(op1, 1'b0) &&
        (!op_upper(op1) || masked(u_sb.head1_second) == op_part(op1, 1'b1))));

  always @(*) begin
    if (rst_n) begin
      // every transfer is the oldest expected doubleword, once
      if (lane0_fire) assert (expect_count >= 1 && lane0_image == expect0);
      if (lane1_fire) assert (expect_count >= 2 && lane1_image == expect1);

      // nothing waits: lanes show what has been in the buffer for a cycle, and commits are taken
      assert (l1st0_valid == (settled >= 1));
      assert (l1st1_valid == (settled >= 2));
      if (awake != 2'd0) assert (cm_ready == (expect_count + 4 <= ENTRIES));

      // no entry written while it is valid
      assert ((u_sb.write_any & u_sb.sb_valid) == {SB_ENTRIES{1'b0}});

      // helpers
      assert (expect_count <= ENTRIES && u_sb.sb_count == expect_count);
      assert (settled <= expect_count);
      assert (u_sb.sb_head_idx == expect_head && sb_valid == expect_valid);
      assert (expect_head < ENTRIES);
      assert (u_sb.sb_tail_idx == ring(int'(expect_head) + int'(expect_count)));
      assert (entries_match);
      if (SB_COALESCE != 0) assert (open_match && near_match);
      assert (!l1st0_valid || lane0_image == expect0);
      assert (!l1st1_valid || lane1_image == expect1);
      assert (u_sb.window_base == retired_last && retired_last <= 2'd2 && awake <= 2'd2);
      if (awake != 2'd0) assert (stage0_ok && stage1_ok);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      cover (lane0_fire && lane1_fire && expect_count == ENTRIES);
      cover (store0 && store1 && part_valid[1] && part_valid[3]);
      cover (merges != 3'd0);
      cover (merges == 3'd2 && store0 && store1);
      cover (barrier0 && store1 && expect_count > 4);
    end
  end

endmodule
