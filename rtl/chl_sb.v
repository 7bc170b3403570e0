module chl_sb (
    clk,
    rst_n,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    sb_cm_fire,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_end,
    sq_head0_split,
    sq_head0_data,
    sq_head0_line2,
    sq_head0_end2,
    sq_head1_op,
    sq_head1_rob,
    sq_head1_line,
    sq_head1_start,
    sq_head1_end,
    sq_head1_split,
    sq_head1_data,
    sq_head1_line2,
    sq_head1_end2,
    l1st0_valid,
    l1st0_ready,
    l1st0_addr,
    l1st0_data,
    l1st0_mask,
    l1st1_valid,
    l1st1_ready,
    l1st1_addr,
    l1st1_data,
    l1st1_mask,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    sb_lp0_s1_hit,
    sb_lp0_s1_hit_oh,
    lp0_s2_sb_sel,
    sb_lp0_s2_data,
    sb_lp0_s2_mask,
    sb_lp0_s2_dw,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    sb_lp1_s1_hit,
    sb_lp1_s1_hit_oh,
    lp1_s2_sb_sel,
    sb_lp1_s2_data,
    sb_lp1_s2_mask,
    sb_lp1_s2_dw,
    reg_coalesce_disable,
    sb_valid,
    sb_empty,
    sb_ev_stores
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // commit
  input cm_valid;
  output cm_ready;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  output sb_cm_fire;

  // head entry 0
  input [OP_W-1:0] sq_head0_op;
  input [ROB_POS_W-1:0] sq_head0_rob;
  input [LINE_W-1:0] sq_head0_line;
  input [LINE_OFF_W-1:0] sq_head0_start;
  input [LINE_OFF_W-1:0] sq_head0_end;
  input sq_head0_split;
  input [DATA_W-1:0] sq_head0_data;
  input [LINE_W-1:0] sq_head0_line2;
  input [LINE_OFF_W-1:0] sq_head0_end2;

  // head entry 1
  input [OP_W-1:0] sq_head1_op;
  input [ROB_POS_W-1:0] sq_head1_rob;
  input [LINE_W-1:0] sq_head1_line;
  input [LINE_OFF_W-1:0] sq_head1_start;
  input [LINE_OFF_W-1:0] sq_head1_end;
  input sq_head1_split;
  input [DATA_W-1:0] sq_head1_data;
  input [LINE_W-1:0] sq_head1_line2;
  input [LINE_OFF_W-1:0] sq_head1_end2;

  // store lane 0
  output l1st0_valid;
  input l1st0_ready;
  output [DW_W-1:0] l1st0_addr;
  output [DATA_W-1:0] l1st0_data;
  output [DW_BYTES-1:0] l1st0_mask;

  // store lane 1
  output l1st1_valid;
  input l1st1_ready;
  output [DW_W-1:0] l1st1_addr;
  output [DATA_W-1:0] l1st1_data;
  output [DW_BYTES-1:0] l1st1_mask;

  // load pipe 0 search and read
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  output sb_lp0_s1_hit;
  output [SB_ENTRIES-1:0] sb_lp0_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp0_s2_sb_sel;
  output [DATA_W-1:0] sb_lp0_s2_data;
  output [DW_BYTES-1:0] sb_lp0_s2_mask;
  output [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;

  // load pipe 1 search and read
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  output sb_lp1_s1_hit;
  output [SB_ENTRIES-1:0] sb_lp1_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp1_s2_sb_sel;
  output [DATA_W-1:0] sb_lp1_s2_data;
  output [DW_BYTES-1:0] sb_lp1_s2_mask;
  output [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;

  // control and state
  input reg_coalesce_disable;
  output [SB_ENTRIES-1:0] sb_valid;
  output sb_empty;
  output [CNT2_W-1:0] sb_ev_stores;

  localparam COUNT_W = SB_PTR_W;
  localparam STEP_W = 3;
  localparam SUM_W = SB_IDX_W + STEP_W;
  localparam ENTRY_W = DW_W + DATA_W + DW_BYTES;

  // entries a commit may need
  localparam integer COMMIT_ROOM = 4;
  localparam integer FREE_LIMIT = SB_ENTRIES - COMMIT_ROOM;
  localparam integer ENTRIES = SB_ENTRIES;
  localparam [COUNT_W-1:0] READY_LIMIT = FREE_LIMIT[COUNT_W-1:0];
  localparam [SUM_W-1:0] WRAP = ENTRIES[SUM_W-1:0];

  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam [STEP_W-1:0] STEP_TWO = 2;
  localparam [STEP_W-1:0] STEP_THREE = 3;

  function [SB_IDX_W-1:0] index_add;
    input [SB_IDX_W-1:0] index;
    input [STEP_W-1:0] step;
    reg [SUM_W-1:0] sum;
    begin
      sum = {{STEP_W{1'b0}}, index} + {{SB_IDX_W{1'b0}}, step};
      if (sum >= WRAP) sum = sum - WRAP;
      index_add = sum[SB_IDX_W-1:0];
    end
  endfunction

  function [DW_BYTES-1:0] bytes_from;
    input [DW_OFF_W-1:0] offset;
    begin
      bytes_from = {DW_BYTES{1'b1}} << offset;
    end
  endfunction

  function [DW_BYTES-1:0] bytes_through;
    input [DW_OFF_W-1:0] offset;
    begin
      bytes_through = ~({{(DW_BYTES - 1) {1'b1}}, 1'b0} << offset);
    end
  endfunction

  function [SB_ENTRIES-1:0] highest_oh;
    input [SB_ENTRIES-1:0] request;
    reg above;
    integer i;
    begin
      above = 1'b0;
      for (i = SB_ENTRIES - 1; i >= 0; i = i - 1) begin
        highest_oh[i] = request[i] & ~above;
        above = above | request[i];
      end
    end
  endfunction

  reg cm_ready;
  reg [SB_ENTRIES-1:0] sb_valid;
  reg [SB_IDX_W-1:0] sb_head_idx;
  reg [SB_IDX_W-1:0] sb_tail_idx;
  reg [COUNT_W-1:0] sb_count;
  reg [SB_ENTRIES*DW_W-1:0] sb_addr;
  reg [SB_ENTRIES*DATA_W-1:0] sb_data;
  reg [SB_ENTRIES*DW_BYTES-1:0] sb_mask;

  reg l1st0_valid;
  reg [DW_W-1:0] l1st0_addr;
  reg [DATA_W-1:0] l1st0_data;
  reg [DW_BYTES-1:0] l1st0_mask;
  reg l1st1_valid;
  reg [DW_W-1:0] l1st1_addr;
  reg [DATA_W-1:0] l1st1_data;
  reg [DW_BYTES-1:0] l1st1_mask;

  assign sb_cm_fire = cm_valid & cm_ready;
  assign sb_empty   = ~|sb_valid;

  // inputs not used yet
  wire sb_unused_inputs = ^{
    cm_ld_cnt,
    sq_head0_op[OP_W-1:OP_KIND_LSB+KIND_W],
    sq_head0_rob,
    sq_head1_op[OP_W-1:OP_KIND_LSB+KIND_W],
    sq_head1_rob,
    reg_coalesce_disable
  };

  // retiring stores
  wire [KIND_W-1:0] head0_kind = sq_head0_op[OP_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] head1_kind = sq_head1_op[OP_KIND_LSB+:KIND_W];
  wire store0 = sb_cm_fire & (cm_sq_cnt != 2'd0) & (head0_kind == KIND_STORE);
  wire store1 = sb_cm_fire & (cm_sq_cnt == 2'd2) & (head1_kind == KIND_STORE);

  // the last byte of a split store is in line2, and its doubleword follows the line's last one
  wire [LINE_W-1:0] store0_last_line = sq_head0_split ? sq_head0_line2 : sq_head0_line;
  wire [LINE_W-1:0] store1_last_line = sq_head1_split ? sq_head1_line2 : sq_head1_line;
  wire [LINE_OFF_W-1:0] store0_last = sq_head0_split ? sq_head0_end2 : sq_head0_end;
  wire [LINE_OFF_W-1:0] store1_last = sq_head1_split ? sq_head1_end2 : sq_head1_end;

  wire [DW_IN_LINE_W-1:0] store0_first_dw = sq_head0_start[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_IN_LINE_W-1:0] store0_last_dw = store0_last[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_IN_LINE_W-1:0] store1_first_dw = sq_head1_start[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_IN_LINE_W-1:0] store1_last_dw = store1_last[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_OFF_W-1:0] store0_offset = sq_head0_start[DW_OFF_W-1:0];
  wire [DW_OFF_W-1:0] store1_offset = sq_head1_start[DW_OFF_W-1:0];
  wire store0_cross = store0 & (store0_first_dw != store0_last_dw);
  wire store1_cross = store1 & (store1_first_dw != store1_last_dw);

  // the upper part shifts right by 8 - offset bytes, which is the negated offset
  wire [DW_OFF_W-1:0] store0_rest = {DW_OFF_W{1'b0}} - store0_offset;
  wire [DW_OFF_W-1:0] store1_rest = {DW_OFF_W{1'b0}} - store1_offset;

  // byte masks
  wire [DW_BYTES-1:0] store0_from = bytes_from(store0_offset);
  wire [DW_BYTES-1:0] store0_through = bytes_through(store0_last[DW_OFF_W-1:0]);
  wire [DW_BYTES-1:0] store1_from = bytes_from(store1_offset);
  wire [DW_BYTES-1:0] store1_through = bytes_through(store1_last[DW_OFF_W-1:0]);

  // doubleword images
  wire [ENTRY_W-1:0] image_a = {
    sq_head0_line,
    store0_first_dw,
    sq_head0_data << {store0_offset, 3'b000},
    store0_from & (store0_cross ? {DW_BYTES{1'b1}} : store0_through)
  };
  wire [ENTRY_W-1:0] image_b = {
    store0_last_line, store0_last_dw, sq_head0_data >> {store0_rest, 3'b000}, store0_through
  };
  wire [ENTRY_W-1:0] image_c = {
    sq_head1_line,
    store1_first_dw,
    sq_head1_data << {store1_offset, 3'b000},
    store1_from & (store1_cross ? {DW_BYTES{1'b1}} : store1_through)
  };
  wire [ENTRY_W-1:0] image_d = {
    store1_last_line, store1_last_dw, sq_head1_data >> {store1_rest, 3'b000}, store1_through
  };

  // pack into consecutive slots from the tail
  wire [ENTRY_W-1:0] slot0 = store0 ? image_a : image_c;
  wire [ENTRY_W-1:0] slot1 = store0 ? (store0_cross ? image_b : image_c) : image_d;
  wire [ENTRY_W-1:0] slot2 = store0_cross ? image_c : image_d;
  wire [ENTRY_W-1:0] slot3 = image_d;
  wire [STEP_W-1:0] write_count = {2'b00, store0} + {2'b00, store0_cross} +
      {2'b00, store1} + {2'b00, store1_cross};

  assign sb_ev_stores = {1'b0, store0} + {1'b0, store1};

  wire [SB_IDX_W-1:0] write_idx0 = sb_tail_idx;
  wire [SB_IDX_W-1:0] write_idx1 = index_add(sb_tail_idx, STEP_ONE);
  wire [SB_IDX_W-1:0] write_idx2 = index_add(sb_tail_idx, STEP_TWO);
  wire [SB_IDX_W-1:0] write_idx3 = index_add(sb_tail_idx, STEP_THREE);

  // drain
  wire lane0_fire = l1st0_valid & l1st0_ready;
  wire lane1_fire = lane0_fire & l1st1_valid & l1st1_ready;
  wire [STEP_W-1:0] drain_count = {2'b00, lane0_fire} + {2'b00, lane1_fire};
  wire [SB_IDX_W-1:0] head_idx1 = index_add(sb_head_idx, STEP_ONE);
  wire [SB_IDX_W-1:0] head_idx2 = index_add(sb_head_idx, STEP_TWO);
  wire [SB_IDX_W-1:0] head_idx3 = index_add(sb_head_idx, STEP_THREE);

  wire [COUNT_W-1:0] count_next = sb_count + {{(COUNT_W - STEP_W) {1'b0}}, write_count} -
      {{(COUNT_W - STEP_W) {1'b0}}, drain_count};

  // one-hot entry selects
  localparam [SB_ENTRIES-1:0] ENTRY_ONE = 1;
  wire [SB_ENTRIES-1:0] write_oh0 = (write_count > 3'd0) ? ENTRY_ONE << write_idx0 : {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] write_oh1 = (write_count > 3'd1) ? ENTRY_ONE << write_idx1 : {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] write_oh2 = (write_count > 3'd2) ? ENTRY_ONE << write_idx2 : {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] write_oh3 = (write_count > 3'd3) ? ENTRY_ONE << write_idx3 : {SB_ENTRIES{1'b0}};
  wire [SB_ENTRIES-1:0] drain_oh = (lane0_fire ? ENTRY_ONE << sb_head_idx : {SB_ENTRIES{1'b0}}) |
      (lane1_fire ? ENTRY_ONE << head_idx1 : {SB_ENTRIES{1'b0}});

  // entry state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid <= {SB_ENTRIES{1'b0}};
      sb_head_idx <= {SB_IDX_W{1'b0}};
      sb_tail_idx <= {SB_IDX_W{1'b0}};
      sb_count <= {COUNT_W{1'b0}};
      cm_ready <= 1'b0;
    end else begin
      sb_valid <= (sb_valid & ~drain_oh) | write_oh0 | write_oh1 | write_oh2 | write_oh3;
      sb_head_idx <= index_add(sb_head_idx, drain_count);
      sb_tail_idx <= index_add(sb_tail_idx, write_count);
      sb_count <= count_next;
      cm_ready <= count_next <= READY_LIMIT;
    end
  end

  // entry payload
  always @(posedge clk) begin
    for (e = 0; e < SB_ENTRIES; e = e + 1) begin
      if (write_oh0[e])
        {sb_addr[e*DW_W+:DW_W], sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= slot0;
      if (write_oh1[e])
        {sb_addr[e*DW_W+:DW_W], sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= slot1;
      if (write_oh2[e])
        {sb_addr[e*DW_W+:DW_W], sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= slot2;
      if (write_oh3[e])
        {sb_addr[e*DW_W+:DW_W], sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= slot3;
    end
  end

  // next entries for the lanes
  wire [ENTRY_W-1:0] peek0 = {
    sb_addr[sb_head_idx*DW_W+:DW_W],
    sb_data[sb_head_idx*DATA_W+:DATA_W],
    sb_mask[sb_head_idx*DW_BYTES+:DW_BYTES]
  };
  wire [ENTRY_W-1:0] peek1 = {
    sb_addr[head_idx1*DW_W+:DW_W],
    sb_data[head_idx1*DATA_W+:DATA_W],
    sb_mask[head_idx1*DW_BYTES+:DW_BYTES]
  };
  wire [ENTRY_W-1:0] peek2 = {
    sb_addr[head_idx2*DW_W+:DW_W],
    sb_data[head_idx2*DATA_W+:DATA_W],
    sb_mask[head_idx2*DW_BYTES+:DW_BYTES]
  };
  wire [ENTRY_W-1:0] peek3 = {
    sb_addr[head_idx3*DW_W+:DW_W],
    sb_data[head_idx3*DATA_W+:DATA_W],
    sb_mask[head_idx3*DW_BYTES+:DW_BYTES]
  };

  // store lanes
  // Both lanes reload from the buffer every cycle. An entry never changes while it is valid, so a held
  // lane shows the same payload, and after a lane 0 transfer alone the lane 1 entry moves to lane 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1st0_valid <= 1'b0;
      l1st1_valid <= 1'b0;
    end else begin
      case (drain_count)
        3'd0: begin
          l1st0_valid <= sb_valid[sb_head_idx];
          l1st1_valid <= sb_valid[head_idx1];
        end
        3'd1: begin
          l1st0_valid <= sb_valid[head_idx1];
          l1st1_valid <= sb_valid[head_idx2];
        end
        default: begin
          l1st0_valid <= sb_valid[head_idx2];
          l1st1_valid <= sb_valid[head_idx3];
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (drain_count)
      3'd0: begin
        {l1st0_addr, l1st0_data, l1st0_mask} <= peek0;
        {l1st1_addr, l1st1_data, l1st1_mask} <= peek1;
      end
      3'd1: begin
        {l1st0_addr, l1st0_data, l1st0_mask} <= peek1;
        {l1st1_addr, l1st1_data, l1st1_mask} <= peek2;
      end
      default: begin
        {l1st0_addr, l1st0_data, l1st0_mask} <= peek2;
        {l1st1_addr, l1st1_data, l1st1_mask} <= peek3;
      end
    endcase
  end

  // load search
  wire [DW_IN_LINE_W-1:0] lp0_first_dw = lp0_s1_start[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_IN_LINE_W-1:0] lp0_last_dw = lp0_s1_end[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_BYTES-1:0] lp0_from = bytes_from(lp0_s1_start[DW_OFF_W-1:0]);
  wire [DW_BYTES-1:0] lp0_through = bytes_through(lp0_s1_end[DW_OFF_W-1:0]);
  wire lp0_one_dw = lp0_first_dw == lp0_last_dw;
  wire [DW_BYTES-1:0] lp0_first_bytes = lp0_from & (lp0_one_dw ? lp0_through : {DW_BYTES{1'b1}});
  wire [DW_BYTES-1:0] lp0_last_bytes = lp0_through & (lp0_one_dw ? lp0_from : {DW_BYTES{1'b1}});

  wire [DW_IN_LINE_W-1:0] lp1_first_dw = lp1_s1_start[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_IN_LINE_W-1:0] lp1_last_dw = lp1_s1_end[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_BYTES-1:0] lp1_from = bytes_from(lp1_s1_start[DW_OFF_W-1:0]);
  wire [DW_BYTES-1:0] lp1_through = bytes_through(lp1_s1_end[DW_OFF_W-1:0]);
  wire lp1_one_dw = lp1_first_dw == lp1_last_dw;
  wire [DW_BYTES-1:0] lp1_first_bytes = lp1_from & (lp1_one_dw ? lp1_through : {DW_BYTES{1'b1}});
  wire [DW_BYTES-1:0] lp1_last_bytes = lp1_through & (lp1_one_dw ? lp1_from : {DW_BYTES{1'b1}});

  wire [SB_ENTRIES-1:0] lp0_match;
  wire [SB_ENTRIES-1:0] lp1_match;
  wire [SB_ENTRIES-1:0] below_tail;

  genvar g;
  generate
    for (g = 0; g < SB_ENTRIES; g = g + 1) begin : g_entry
      wire [LINE_W-1:0] line = sb_addr[g*DW_W+DW_IN_LINE_W+:LINE_W];
      wire [DW_IN_LINE_W-1:0] dw = sb_addr[g*DW_W+:DW_IN_LINE_W];
      wire [DW_BYTES-1:0] mask = sb_mask[g*DW_BYTES+:DW_BYTES];
      wire [DW_BYTES-1:0] lp0_bytes = (dw == lp0_first_dw ? lp0_first_bytes : {DW_BYTES{1'b0}}) |
          (dw == lp0_last_dw ? lp0_last_bytes : {DW_BYTES{1'b0}});
      wire [DW_BYTES-1:0] lp1_bytes = (dw == lp1_first_dw ? lp1_first_bytes : {DW_BYTES{1'b0}}) |
          (dw == lp1_last_dw ? lp1_last_bytes : {DW_BYTES{1'b0}});

      assign lp0_match[g] = lp0_s1_search & sb_valid[g] & (line == lp0_s1_line) & |(lp0_bytes & mask);
      assign lp1_match[g] = lp1_s1_search & sb_valid[g] & (line == lp1_s1_line) & |(lp1_bytes & mask);
      assign below_tail[g] = g < sb_tail_idx;
    end
  endgenerate

  // youngest match: highest index below the tail, else highest index from before the wrap
  wire [SB_ENTRIES-1:0] lp0_match_lo = lp0_match & below_tail;
  wire [SB_ENTRIES-1:0] lp1_match_lo = lp1_match & below_tail;

  assign sb_lp0_s1_hit = |lp0_match;
  assign sb_lp0_s1_hit_oh = highest_oh(|lp0_match_lo ? lp0_match_lo : lp0_match);
  assign sb_lp1_s1_hit = |lp1_match;
  assign sb_lp1_s1_hit_oh = highest_oh(|lp1_match_lo ? lp1_match_lo : lp1_match);

  // s2 read
  reg [DATA_W-1:0] sb_lp0_s2_data;
  reg [DW_BYTES-1:0] sb_lp0_s2_mask;
  reg [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;
  reg [DATA_W-1:0] sb_lp1_s2_data;
  reg [DW_BYTES-1:0] sb_lp1_s2_mask;
  reg [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;

  integer r;
  always @(*) begin
    sb_lp0_s2_data = {DATA_W{1'b0}};
    sb_lp0_s2_mask = {DW_BYTES{1'b0}};
    sb_lp0_s2_dw   = {DW_IN_LINE_W{1'b0}};
    sb_lp1_s2_data = {DATA_W{1'b0}};
    sb_lp1_s2_mask = {DW_BYTES{1'b0}};
    sb_lp1_s2_dw   = {DW_IN_LINE_W{1'b0}};
    for (r = 0; r < SB_ENTRIES; r = r + 1) begin
      sb_lp0_s2_data = sb_lp0_s2_data | ({DATA_W{lp0_s2_sb_sel[r]}} & sb_data[r*DATA_W+:DATA_W]);
      sb_lp0_s2_mask = sb_lp0_s2_mask | ({DW_BYTES{lp0_s2_sb_sel[r]}} & sb_mask[r*DW_BYTES+:DW_BYTES]);
      sb_lp0_s2_dw   = sb_lp0_s2_dw | ({DW_IN_LINE_W{lp0_s2_sb_sel[r]}} & sb_addr[r*DW_W+:DW_IN_LINE_W]);
      sb_lp1_s2_data = sb_lp1_s2_data | ({DATA_W{lp1_s2_sb_sel[r]}} & sb_data[r*DATA_W+:DATA_W]);
      sb_lp1_s2_mask = sb_lp1_s2_mask | ({DW_BYTES{lp1_s2_sb_sel[r]}} & sb_mask[r*DW_BYTES+:DW_BYTES]);
      sb_lp1_s2_dw   = sb_lp1_s2_dw | ({DW_IN_LINE_W{lp1_s2_sb_sel[r]}} & sb_addr[r*DW_W+:DW_IN_LINE_W]);
    end
  end

endmodule
