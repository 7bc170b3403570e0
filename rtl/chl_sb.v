module chl_sb (
    clk,
    rst_n,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    sb_cm_fire,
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
    sb_ev_stores,
    sq_window_kind,
    sq_window_line,
    sq_window_start,
    sq_window_end,
    sq_window_split,
    sq_window_data,
    sq_window_line2,
    sq_window_end2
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

  // head window of the SQ
  input [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  input [SQ_WINDOW-1:0] sq_window_split;
  input [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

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
  localparam [SB_ENTRIES-1:0] ENTRY_ONE = 1;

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

  function [DATA_W-1:0] byte_bits;
    input [DW_BYTES-1:0] mask;
    integer i;
    begin
      for (i = 0; i < DW_BYTES; i = i + 1) byte_bits[i*8+:8] = {8{mask[i]}};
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

  reg [KIND_W-1:0] head0_kind;
  reg [KIND_W-1:0] head1_kind;
  reg head0_cross;
  reg head1_cross;
  reg [ENTRY_W-1:0] head0_first;
  reg [ENTRY_W-1:0] head0_second;
  reg [ENTRY_W-1:0] head1_first;
  reg [ENTRY_W-1:0] head1_second;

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

  // only the LQ uses the load count
  wire sb_unused_inputs = ^cm_ld_cnt;

  // window entries at this cycle's head
  // The SQ registers its window before the head moves by the previous cycle's commit, so the
  // four entries from the current head start at that commit count.
  localparam RAW_W = KIND_W + 2 * LINE_W + 3 * LINE_OFF_W + 1 + DATA_W;
  localparam integer IMAGES = 4;

  reg [CNT2_W-1:0] window_base;
  wire [SQ_WINDOW*RAW_W-1:0] window_raw;

  genvar s;
  generate
    for (s = 0; s < SQ_WINDOW; s = s + 1) begin : g_slot
      assign window_raw[s*RAW_W+:RAW_W] = {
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

  // doubleword images of the head window
  wire [IMAGES*KIND_W-1:0] window_kind;
  wire [IMAGES-1:0] window_cross;
  wire [IMAGES*ENTRY_W-1:0] window_first;
  wire [IMAGES*ENTRY_W-1:0] window_second;

  genvar w;
  generate
    for (w = 0; w < IMAGES; w = w + 1) begin : g_window
      wire [RAW_W-1:0] raw = window_base[1] ? window_raw[(w+2)*RAW_W+:RAW_W] :
          window_base[0] ? window_raw[(w+1)*RAW_W+:RAW_W] : window_raw[w*RAW_W+:RAW_W];
      wire [KIND_W-1:0] kind;
      wire [LINE_W-1:0] line;
      wire [LINE_OFF_W-1:0] start;
      wire [LINE_OFF_W-1:0] line_end;
      wire split;
      wire [DATA_W-1:0] data;
      wire [LINE_W-1:0] line2;
      wire [LINE_OFF_W-1:0] end2;

      assign {kind, line, start, line_end, split, data, line2, end2} = raw;

      // the last byte of a split store is in line2, and its doubleword follows the line's last one
      wire [LINE_W-1:0] last_line = split ? line2 : line;
      wire [LINE_OFF_W-1:0] last = split ? end2 : line_end;

      wire [DW_IN_LINE_W-1:0] first_dw = start[LINE_OFF_W-1:DW_OFF_W];
      wire [DW_IN_LINE_W-1:0] last_dw = last[LINE_OFF_W-1:DW_OFF_W];
      wire [DW_OFF_W-1:0] offset = start[DW_OFF_W-1:0];
      wire crosses = first_dw != last_dw;

      // the upper part shifts right by 8 - offset bytes, which is the negated offset
      wire [DW_OFF_W-1:0] rest = {DW_OFF_W{1'b0}} - offset;
      wire [DW_BYTES-1:0] from = bytes_from(offset);
      wire [DW_BYTES-1:0] through = bytes_through(last[DW_OFF_W-1:0]);

      assign window_kind[w*KIND_W+:KIND_W] = kind;
      assign window_cross[w] = crosses;
      assign window_first[w*ENTRY_W+:ENTRY_W] = {
        line, first_dw, data << {offset, 3'b000}, from & (crosses ? {DW_BYTES{1'b1}} : through)
      };
      assign window_second[w*ENTRY_W+:ENTRY_W] = {
        last_line, last_dw, data >> {rest, 3'b000}, through
      };
    end
  endgenerate

  // staging
  // The images of the next cycle's head entries are taken from the window, past the ops that commit
  // in this cycle. A store commits no earlier than two cycles after its data transfer and three
  // after its address transfer, so the window registered in the previous cycle holds both.
  wire [CNT2_W-1:0] next0_slot = sb_cm_fire ? cm_sq_cnt : {CNT2_W{1'b0}};
  wire [CNT2_W-1:0] next1_slot = next0_slot + 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base <= {CNT2_W{1'b0}};
      head0_kind  <= {KIND_W{1'b0}};
      head1_kind  <= {KIND_W{1'b0}};
    end else begin
      window_base <= next0_slot;
      head0_kind  <= window_kind[next0_slot*KIND_W+:KIND_W];
      head1_kind  <= window_kind[next1_slot*KIND_W+:KIND_W];
    end
  end

  always @(posedge clk) begin
    head0_cross  <= window_cross[next0_slot];
    head1_cross  <= window_cross[next1_slot];
    head0_first  <= window_first[next0_slot*ENTRY_W+:ENTRY_W];
    head0_second <= window_second[next0_slot*ENTRY_W+:ENTRY_W];
    head1_first  <= window_first[next1_slot*ENTRY_W+:ENTRY_W];
    head1_second <= window_second[next1_slot*ENTRY_W+:ENTRY_W];
  end

  // retiring ops
  // The commit count and valid arrive late. Every write, merge and count is prepared from
  // registered state for one and for two retiring ops, and the count selects at the registers.
  wire commit_one = sb_cm_fire & (cm_sq_cnt != 2'd0) & (cm_sq_cnt != 2'd2);
  wire commit_two = sb_cm_fire & (cm_sq_cnt == 2'd2);
  wire head0_store = head0_kind == KIND_STORE;
  wire head1_store = head1_kind == KIND_STORE;

  assign sb_ev_stores = {1'b0, (commit_one | commit_two) & head0_store} +
      {1'b0, commit_two & head1_store};

  // doublewords a and b of head 0, c and d of head 1, as if both commit
  wire part_a = head0_store;
  wire part_b = head0_store & head0_cross;
  wire part_c = head1_store;
  wire part_d = head1_store & head1_cross;

  wire [SB_ENTRIES-1:0] target_a;
  wire [SB_ENTRIES-1:0] target_b;
  wire [SB_ENTRIES-1:0] target_c;
  wire [SB_ENTRIES-1:0] target_d;

  wire alloc_a = part_a & ~|target_a;
  wire alloc_b = part_b & ~|target_b;
  wire alloc_c = part_c & ~|target_c;
  wire alloc_d = part_d & ~|target_d;

  wire [STEP_W-1:0] write_count_one = {2'b00, alloc_a} + {2'b00, alloc_b};
  wire [STEP_W-1:0] write_count_two = write_count_one + {2'b00, alloc_c} + {2'b00, alloc_d};
  wire [1:0] offset_b = {1'b0, alloc_a};
  wire [1:0] offset_c = offset_b + {1'b0, alloc_b};

  // new entries in consecutive slots from the tail
  // Head 0 fills the first slots, and the same images serve one retiring op or two. Head 0 is
  // tested first because a head 1 that does not retire may hold no op, and it must reach no slot
  // that is written.
  reg [4*ENTRY_W-1:0] slot_image;
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      if (alloc_a & (k == 0)) slot_image[k*ENTRY_W+:ENTRY_W] = head0_first;
      else if (alloc_b & (offset_b == k[1:0])) slot_image[k*ENTRY_W+:ENTRY_W] = head0_second;
      else if (alloc_c & (offset_c == k[1:0])) slot_image[k*ENTRY_W+:ENTRY_W] = head1_first;
      else slot_image[k*ENTRY_W+:ENTRY_W] = head1_second;
    end
  end

  // tail and the slots after it, one-hot
  wire [  SB_ENTRIES-1:0] tail_first = ENTRY_ONE << sb_tail_idx;
  wire [4*SB_ENTRIES-1:0] tail_oh;

  genvar t;
  genvar u;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_ahead
      for (u = 0; u < SB_ENTRIES; u = u + 1) begin : g_bit
        assign tail_oh[t*SB_ENTRIES+(u+t)%SB_ENTRIES] = tail_first[u];
      end
    end
  endgenerate

  wire [SB_ENTRIES-1:0] write_one = (tail_oh[0+:SB_ENTRIES] & {SB_ENTRIES{write_count_one > 3'd0}}) |
      (tail_oh[SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{write_count_one > 3'd1}});
  wire [SB_ENTRIES-1:0] write_two = (tail_oh[0+:SB_ENTRIES] & {SB_ENTRIES{write_count_two > 3'd0}}) |
      (tail_oh[SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{write_count_two > 3'd1}}) |
      (tail_oh[2*SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{write_count_two > 3'd2}}) |
      (tail_oh[3*SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{write_count_two > 3'd3}});
  wire [SB_ENTRIES-1:0] write_any = ({SB_ENTRIES{commit_one}} & write_one) |
      ({SB_ENTRIES{commit_two}} & write_two);

  wire [SB_IDX_W-1:0] tail_idx_one = index_add(sb_tail_idx, write_count_one);
  wire [SB_IDX_W-1:0] tail_idx_two = index_add(sb_tail_idx, write_count_two);

  // drain
  wire lane0_fire = l1st0_valid & l1st0_ready;
  wire lane1_fire = l1st1_valid & l1st1_ready;
  wire [STEP_W-1:0] drain_count = {2'b00, lane0_fire} + {2'b00, lane1_fire};
  wire [SB_IDX_W-1:0] head_idx1 = index_add(sb_head_idx, STEP_ONE);
  wire [SB_IDX_W-1:0] head_idx2 = index_add(sb_head_idx, STEP_TWO);
  wire [SB_IDX_W-1:0] head_idx3 = index_add(sb_head_idx, STEP_THREE);
  wire [SB_ENTRIES-1:0] drain_oh = (lane0_fire ? ENTRY_ONE << sb_head_idx : {SB_ENTRIES{1'b0}}) |
      (lane1_fire ? ENTRY_ONE << head_idx1 : {SB_ENTRIES{1'b0}});

  // count after each number of writes and drains
  // The lane ready inputs arrive late as well and only select among counts and limit compares
  // made ahead.
  wire [3*COUNT_W-1:0] count_written = {
    sb_count + {{(COUNT_W - STEP_W) {1'b0}}, write_count_two},
    sb_count + {{(COUNT_W - STEP_W) {1'b0}}, write_count_one},
    sb_count
  };
  wire [3*COUNT_W-1:0] count_drained;
  wire [2:0] ready_drained;

  genvar c;
  generate
    for (c = 0; c < 3; c = c + 1) begin : g_count
      wire [COUNT_W-1:0] count = count_written[c*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] less_one = count - {{(COUNT_W - STEP_W) {1'b0}}, STEP_ONE};
      wire [COUNT_W-1:0] less_two = count - {{(COUNT_W - STEP_W) {1'b0}}, STEP_TWO};
      wire ready = count <= READY_LIMIT;
      wire ready_one = less_one <= READY_LIMIT;
      wire ready_two = less_two <= READY_LIMIT;

      assign count_drained[c*COUNT_W+:COUNT_W] = drain_count == 3'd0 ? count :
          drain_count == 3'd1 ? less_one : less_two;
      assign ready_drained[c] = drain_count == 3'd0 ? ready : drain_count == 3'd1 ? ready_one :
          ready_two;
    end
  endgenerate

  wire [COUNT_W-1:0] count_next = commit_two ? count_drained[2*COUNT_W+:COUNT_W] :
      commit_one ? count_drained[COUNT_W+:COUNT_W] : count_drained[0+:COUNT_W];
  wire ready_next = commit_two ? ready_drained[2] : commit_one ? ready_drained[1] : ready_drained[0];

  // coalescing
  wire [SB_ENTRIES-1:0] merge_one;
  wire [SB_ENTRIES-1:0] merge_two;
  wire [SB_ENTRIES*DATA_W-1:0] merge_data_one;
  wire [SB_ENTRIES*DW_BYTES-1:0] merge_mask_one;
  wire [SB_ENTRIES*DATA_W-1:0] merge_data_two;
  wire [SB_ENTRIES*DW_BYTES-1:0] merge_mask_two;

  generate
    if (SB_COALESCE != 0) begin : g_coalesce
      reg  [SB_ENTRIES-1:0] sb_open;
      wire [SB_ENTRIES-1:0] same_a;
      wire [SB_ENTRIES-1:0] same_b;
      wire [SB_ENTRIES-1:0] same_c;
      wire [SB_ENTRIES-1:0] same_d;
      wire [SB_ENTRIES-1:0] merge_first;
      wire [SB_ENTRIES-1:0] merge_second;

      // The four oldest entries take no merge, because the lanes load from them at the end of the
      // cycle and a lane payload must not change while it waits. The mask is kept in a register
      // that rotates with the head, which keeps the head decode off the merge path.
      localparam [SB_ENTRIES-1:0] NEAR_RESET = {{(SB_ENTRIES - 4) {1'b0}}, 4'b1111};
      reg [SB_ENTRIES-1:0] near_head;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          near_head <= NEAR_RESET;
        end else begin
          case (drain_count)
            3'd0: near_head <= near_head;
            3'd1: near_head <= {near_head[SB_ENTRIES-2:0], near_head[SB_ENTRIES-1]};
            default: near_head <= {near_head[SB_ENTRIES-3:0], near_head[SB_ENTRIES-1-:2]};
          endcase
        end
      end

      wire [SB_ENTRIES-1:0] takes = sb_valid & sb_open & ~near_head &
          {SB_ENTRIES{~reg_coalesce_disable}};

      // an LR, SC, AMO or fence at the head closes every entry to merges
      wire barrier1 = ~head1_store;
      wire barrier_one = ~head0_store;
      wire barrier_two = ~head0_store | barrier1;

      // head 1 never merges past a barrier at head 0
      assign target_a = takes & same_a;
      assign target_b = takes & same_b;
      assign target_c = takes & same_c & {SB_ENTRIES{head0_store}};
      assign target_d = takes & same_d & {SB_ENTRIES{head0_store}};

      // an entry stays open until a barrier commits or a newer entry of its doubleword is written
      wire c_is_a = head1_first[ENTRY_W-1-:DW_W] == head0_first[ENTRY_W-1-:DW_W];
      wire d_is_a = head1_second[ENTRY_W-1-:DW_W] == head0_first[ENTRY_W-1-:DW_W];
      wire c_is_b = head1_first[ENTRY_W-1-:DW_W] == head0_second[ENTRY_W-1-:DW_W];
      wire d_is_b = head1_second[ENTRY_W-1-:DW_W] == head0_second[ENTRY_W-1-:DW_W];
      wire open_a = ~barrier1 & ~(alloc_c & c_is_a) & ~(alloc_d & d_is_a);
      wire open_b = ~barrier1 & ~(alloc_c & c_is_b) & ~(alloc_d & d_is_b);
      wire [1:0] offset_d = offset_c + {1'b0, alloc_c};
      wire [SB_ENTRIES-1:0] superseded_one = ({SB_ENTRIES{alloc_a}} & same_a) |
          ({SB_ENTRIES{alloc_b}} & same_b);
      wire [SB_ENTRIES-1:0] superseded_two = superseded_one | ({SB_ENTRIES{alloc_c}} & same_c) |
          ({SB_ENTRIES{alloc_d}} & same_d);

      reg [3:0] slot_open;
      integer slot;
      always @(*) begin
        for (slot = 0; slot < 4; slot = slot + 1) begin
          slot_open[slot] = (alloc_a & (slot == 0) & open_a) |
              (alloc_b & (offset_b == slot[1:0]) & open_b) | (alloc_c & (offset_c == slot[1:0])) |
              (alloc_d & (offset_d == slot[1:0]));
        end
      end

      wire [SB_ENTRIES-1:0] written_open =
          (tail_oh[0+:SB_ENTRIES] & {SB_ENTRIES{slot_open[0]}}) |
          (tail_oh[SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{slot_open[1]}}) |
          (tail_oh[2*SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{slot_open[2]}}) |
          (tail_oh[3*SB_ENTRIES+:SB_ENTRIES] & {SB_ENTRIES{slot_open[3]}});

      // with head 0 alone no barrier follows, so every new entry stays open
      wire [SB_ENTRIES-1:0] open_one = (sb_open & ~superseded_one & ~write_one &
          {SB_ENTRIES{~barrier_one}}) | write_one;
      wire [SB_ENTRIES-1:0] open_two = (sb_open & ~superseded_two & ~write_two &
          {SB_ENTRIES{~barrier_two}}) | (written_open & write_two);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sb_open <= {SB_ENTRIES{1'b0}};
        end else if (commit_two) begin
          sb_open <= open_two;
        end else if (commit_one) begin
          sb_open <= open_one;
        end
      end

      assign merge_first = ({SB_ENTRIES{part_a}} & target_a) | ({SB_ENTRIES{part_b}} & target_b);
      assign merge_second = ({SB_ENTRIES{part_c}} & target_c) | ({SB_ENTRIES{part_d}} & target_d);
      assign merge_one = merge_first;
      assign merge_two = merge_first | merge_second;

      genvar entry;
      for (entry = 0; entry < SB_ENTRIES; entry = entry + 1) begin : g_merge
        wire [DW_W-1:0] addr = sb_addr[entry*DW_W+:DW_W];

        assign same_a[entry] = addr == head0_first[ENTRY_W-1-:DW_W];
        assign same_b[entry] = addr == head0_second[ENTRY_W-1-:DW_W];
        assign same_c[entry] = addr == head1_first[ENTRY_W-1-:DW_W];
        assign same_d[entry] = addr == head1_second[ENTRY_W-1-:DW_W];

        // bytes of head 1 go in last, as it is the younger store
        wire [DATA_W-1:0] held_data = sb_data[entry*DATA_W+:DATA_W];
        wire [DW_BYTES-1:0] held_mask = sb_mask[entry*DW_BYTES+:DW_BYTES];
        wire [DATA_W-1:0] older_data = target_a[entry] ? head0_first[DW_BYTES+:DATA_W] :
            head0_second[DW_BYTES+:DATA_W];
        wire [DATA_W-1:0] younger_data = target_c[entry] ? head1_first[DW_BYTES+:DATA_W] :
            head1_second[DW_BYTES+:DATA_W];
        wire [DW_BYTES-1:0] older_mask = (target_a[entry] ? head0_first[DW_BYTES-1:0] :
            head0_second[DW_BYTES-1:0]) & {DW_BYTES{merge_first[entry]}};
        wire [DW_BYTES-1:0] younger_mask = (target_c[entry] ? head1_first[DW_BYTES-1:0] :
            head1_second[DW_BYTES-1:0]) & {DW_BYTES{merge_second[entry]}};
        wire [DATA_W-1:0] older_bits = byte_bits(older_mask);
        wire [DATA_W-1:0] younger_bits = byte_bits(younger_mask);
        wire [DATA_W-1:0] first_data = (held_data & ~older_bits) | (older_data & older_bits);

        assign merge_data_one[entry*DATA_W+:DATA_W] = first_data;
        assign merge_mask_one[entry*DW_BYTES+:DW_BYTES] = held_mask | older_mask;
        assign merge_data_two[entry*DATA_W+:DATA_W] = (first_data & ~younger_bits) |
            (younger_data & younger_bits);
        assign merge_mask_two[entry*DW_BYTES+:DW_BYTES] = held_mask | older_mask | younger_mask;
      end
    end else begin : g_plain
      wire unused_disable = reg_coalesce_disable;

      assign target_a = {SB_ENTRIES{1'b0}};
      assign target_b = {SB_ENTRIES{1'b0}};
      assign target_c = {SB_ENTRIES{1'b0}};
      assign target_d = {SB_ENTRIES{1'b0}};
      assign merge_one = {SB_ENTRIES{1'b0}};
      assign merge_two = {SB_ENTRIES{1'b0}};
      assign merge_data_one = {SB_ENTRIES * DATA_W{1'b0}};
      assign merge_mask_one = {SB_ENTRIES * DW_BYTES{1'b0}};
      assign merge_data_two = {SB_ENTRIES * DATA_W{1'b0}};
      assign merge_mask_two = {SB_ENTRIES * DW_BYTES{1'b0}};
    end
  endgenerate

  // entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid <= {SB_ENTRIES{1'b0}};
      sb_head_idx <= {SB_IDX_W{1'b0}};
      sb_tail_idx <= {SB_IDX_W{1'b0}};
      sb_count <= {COUNT_W{1'b0}};
      cm_ready <= 1'b0;
    end else begin
      sb_valid <= (sb_valid & ~drain_oh) | write_any;
      sb_head_idx <= index_add(sb_head_idx, drain_count);
      if (commit_two) sb_tail_idx <= tail_idx_two;
      else if (commit_one) sb_tail_idx <= tail_idx_one;
      sb_count <= count_next;
      cm_ready <= ready_next;
    end
  end

  // entry payload
  // A commit writes only free entries and merges only into valid ones. The valid bit picks the
  // source of each entry's data for one and for two retiring ops. The address changes only on a
  // write and takes the write enables alone, which keeps its fan-out apart from the data.
  localparam BYTES_W = DATA_W + DW_BYTES;

  wire [SB_ENTRIES*DW_W-1:0] image_addr;
  wire [SB_ENTRIES*BYTES_W-1:0] after_one;
  wire [SB_ENTRIES*BYTES_W-1:0] after_two;
  wire [SB_ENTRIES-1:0] change_one;
  wire [SB_ENTRIES-1:0] change_two;

  genvar p;
  generate
    for (p = 0; p < SB_ENTRIES; p = p + 1) begin : g_payload
      wire [ENTRY_W-1:0] image = ({ENTRY_W{tail_oh[p]}} & slot_image[0+:ENTRY_W]) |
          ({ENTRY_W{tail_oh[SB_ENTRIES+p]}} & slot_image[ENTRY_W+:ENTRY_W]) |
          ({ENTRY_W{tail_oh[2*SB_ENTRIES+p]}} & slot_image[2*ENTRY_W+:ENTRY_W]) |
          ({ENTRY_W{tail_oh[3*SB_ENTRIES+p]}} & slot_image[3*ENTRY_W+:ENTRY_W]);

      assign image_addr[p*DW_W+:DW_W] = image[ENTRY_W-1-:DW_W];
      assign after_one[p*BYTES_W+:BYTES_W] = sb_valid[p] ? {
        merge_data_one[p*DATA_W+:DATA_W], merge_mask_one[p*DW_BYTES+:DW_BYTES]
      } : image[BYTES_W-1:0];
      assign after_two[p*BYTES_W+:BYTES_W] = sb_valid[p] ? {
        merge_data_two[p*DATA_W+:DATA_W], merge_mask_two[p*DW_BYTES+:DW_BYTES]
      } : image[BYTES_W-1:0];
      assign change_one[p] = sb_valid[p] ? merge_one[p] : write_one[p];
      assign change_two[p] = sb_valid[p] ? merge_two[p] : write_two[p];
    end
  endgenerate

  integer e;
  always @(posedge clk) begin
    for (e = 0; e < SB_ENTRIES; e = e + 1) begin
      if (write_any[e]) sb_addr[e*DW_W+:DW_W] <= image_addr[e*DW_W+:DW_W];

      if (commit_two & change_two[e]) begin
        {sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= after_two[e*BYTES_W+:BYTES_W];
      end else if (commit_one & change_one[e]) begin
        {sb_data[e*DATA_W+:DATA_W], sb_mask[e*DW_BYTES+:DW_BYTES]} <= after_one[e*BYTES_W+:BYTES_W];
      end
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
  // Both lanes reload from the buffer every cycle. Merges never reach the entries they load from, so
  // a held lane shows the same payload, and after a lane 0 transfer alone the lane 1 entry moves to
  // lane 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1st0_valid <= 1'b0;
      l1st1_valid <= 1'b0;
    end else begin
      case (drain_count)
        3'd0: begin
          l1st0_valid <= sb_valid[sb_head_idx];
          l1st1_valid <= sb_valid[sb_head_idx] & sb_valid[head_idx1];
        end
        3'd1: begin
          l1st0_valid <= sb_valid[head_idx1];
          l1st1_valid <= sb_valid[head_idx1] & sb_valid[head_idx2];
        end
        default: begin
          l1st0_valid <= sb_valid[head_idx2];
          l1st1_valid <= sb_valid[head_idx2] & sb_valid[head_idx3];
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
