module chl_sq (
    clk,
    rst_n,
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_rob0,
    alloc_sq_op0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_rob1,
    alloc_sq_op1,
    alloc_sq_head,
    alloc_sq_commit,
    sa_valid,
    sa_ready,
    sa_idx,
    sa_addr,
    sa_ppn2,
    sa_fault,
    sa_cause,
    sd_valid,
    sd_ready,
    sd_idx,
    sd_data,
    sq_sd_fire,
    fl_valid,
    fl_rob,
    sq_kill,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_mask,
    lp0_s1_mask_lo,
    sq_lp0_s1_hit,
    sq_lp0_s1_hit_oh,
    sq_lp0_s1_unknown,
    lp0_s2_sq_sel,
    sq_lp0_s2_rob,
    sq_lp0_s2_kind,
    sq_lp0_s2_start,
    sq_lp0_s2_end,
    sq_lp0_s2_split,
    sq_lp0_s2_data,
    sq_lp0_s2_data_ready,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_mask,
    lp1_s1_mask_lo,
    sq_lp1_s1_hit,
    sq_lp1_s1_hit_oh,
    sq_lp1_s1_unknown,
    lp1_s2_sq_sel,
    sq_lp1_s2_rob,
    sq_lp1_s2_kind,
    sq_lp1_s2_start,
    sq_lp1_s2_end,
    sq_lp1_s2_split,
    sq_lp1_s2_data,
    sq_lp1_s2_data_ready,
    sq_a1_valid,
    sq_a1_idx,
    sq_a1_rob,
    sq_a1_line,
    sq_a1_start,
    sq_a1_end,
    sq_a1_split,
    sq_a1_line2,
    sq_a1_end2,
    sq_addr_ready,
    sq_data_ready,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_data,
    cpl0_valid,
    cpl0_rob,
    cpl0_exc,
    cpl0_cause,
    cpl0_data,
    cpl1_valid,
    cpl1_rob,
    cpl1_exc,
    cpl1_cause,
    cpl1_data,
    sq_at_ready,
    at_cpl_valid,
    at_cpl_exc,
    at_cpl_cause,
    at_cpl_data,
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

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // allocation
  input alloc_sq_we0;
  input [SQ_IDX_W-1:0] alloc_sq_idx0;
  input [ROB_POS_W-1:0] alloc_sq_rob0;
  input [OP_W-1:0] alloc_sq_op0;
  input alloc_sq_we1;
  input [SQ_IDX_W-1:0] alloc_sq_idx1;
  input [ROB_POS_W-1:0] alloc_sq_rob1;
  input [OP_W-1:0] alloc_sq_op1;
  input [SQ_PTR_W-1:0] alloc_sq_head;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;

  // store address and data
  input sa_valid;
  output sa_ready;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input [PPN_W-1:0] sa_ppn2;
  input sa_fault;
  input [CAUSE_W-1:0] sa_cause;
  input sd_valid;
  output sd_ready;
  input [SQ_IDX_W-1:0] sd_idx;
  input [DATA_W-1:0] sd_data;
  output sq_sd_fire;

  // flush
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  output [SQ_ENTRIES-1:0] sq_kill;

  // load pipe 0 search and read
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  output sq_lp0_s1_hit;
  output [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  output sq_lp0_s1_unknown;
  input [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  output [ROB_POS_W-1:0] sq_lp0_s2_rob;
  output [KIND_W-1:0] sq_lp0_s2_kind;
  output [LINE_OFF_W-1:0] sq_lp0_s2_start;
  output [LINE_OFF_W-1:0] sq_lp0_s2_end;
  output sq_lp0_s2_split;
  output [DATA_W-1:0] sq_lp0_s2_data;
  output sq_lp0_s2_data_ready;

  // load pipe 1 search and read
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  output sq_lp1_s1_hit;
  output [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  output sq_lp1_s1_unknown;
  input [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  output [ROB_POS_W-1:0] sq_lp1_s2_rob;
  output [KIND_W-1:0] sq_lp1_s2_kind;
  output [LINE_OFF_W-1:0] sq_lp1_s2_start;
  output [LINE_OFF_W-1:0] sq_lp1_s2_end;
  output sq_lp1_s2_split;
  output [DATA_W-1:0] sq_lp1_s2_data;
  output sq_lp1_s2_data_ready;

  // store address pipe a1
  output sq_a1_valid;
  output [SQ_IDX_W-1:0] sq_a1_idx;
  output [ROB_POS_W-1:0] sq_a1_rob;
  output [LINE_W-1:0] sq_a1_line;
  output [LINE_OFF_W-1:0] sq_a1_start;
  output [LINE_OFF_W-1:0] sq_a1_end;
  output sq_a1_split;
  output [LINE_W-1:0] sq_a1_line2;
  output [LINE_OFF_W-1:0] sq_a1_end2;

  // entry state
  output [SQ_ENTRIES-1:0] sq_addr_ready;
  output [SQ_ENTRIES-1:0] sq_data_ready;

  // head entry
  output [OP_W-1:0] sq_head0_op;
  output [ROB_POS_W-1:0] sq_head0_rob;
  output [LINE_W-1:0] sq_head0_line;
  output [LINE_OFF_W-1:0] sq_head0_start;
  output [DATA_W-1:0] sq_head0_data;

  // completion 0
  output cpl0_valid;
  output [ROB_POS_W-1:0] cpl0_rob;
  output cpl0_exc;
  output [CAUSE_W-1:0] cpl0_cause;
  output [DATA_W-1:0] cpl0_data;

  // completion 1
  output cpl1_valid;
  output [ROB_POS_W-1:0] cpl1_rob;
  output cpl1_exc;
  output [CAUSE_W-1:0] cpl1_cause;
  output [DATA_W-1:0] cpl1_data;

  // atomics and fences at the head
  output sq_at_ready;
  input at_cpl_valid;
  input at_cpl_exc;
  input [CAUSE_W-1:0] at_cpl_cause;
  input [DATA_W-1:0] at_cpl_data;
  // six entries from the head, registered for commit staging
  output [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  output [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  output [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  output [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  output [SQ_WINDOW-1:0] sq_window_split;
  output [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  output [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  output [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  `include "chl_age.vh"

  localparam [SQ_ENTRIES-1:0] ENTRY_ZERO = 1;
  localparam [LINE_OFF_W:0] OFFSET_ONE = 1;
  localparam PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;
  localparam [PAGE_LINE_W-1:0] PAGE_LINE_ONE = 1;
  localparam [LINE_OFF_W-1:0] LINE_LAST_BYTE = {LINE_OFF_W{1'b1}};

  // a range that overlaps no load
  localparam [LINE_OFF_W-1:0] EMPTY_START = {LINE_OFF_W{1'b1}};
  localparam [LINE_OFF_W-1:0] EMPTY_END = {LINE_OFF_W{1'b0}};

  // entry control state
  reg [SQ_ENTRIES-1:0] sq_valid;
  reg [SQ_ENTRIES-1:0] sq_addr_ready;
  reg [SQ_ENTRIES-1:0] sq_data_ready;
  reg [SQ_ENTRIES-1:0] sq_range_valid;
  reg [SQ_ENTRIES-1:0] sq_addr_settled;
  reg [SQ_ENTRIES-1:0] sq_exc;
  reg [SQ_ENTRIES-1:0] sq_reported;

  // entry payload
  reg [SQ_ENTRIES*OP_W-1:0] sq_op;
  reg [SQ_ENTRIES*ROB_POS_W-1:0] sq_rob;
  reg [SQ_ENTRIES*LINE_W-1:0] sq_line;
  reg [SQ_ENTRIES*LINE_OFF_W-1:0] sq_start;
  reg [SQ_ENTRIES*LINE_OFF_W-1:0] sq_end;
  reg [SQ_ENTRIES-1:0] sq_split;
  reg [SQ_ENTRIES*LINE_W-1:0] sq_line2;
  reg [SQ_ENTRIES*LINE_OFF_W-1:0] sq_end2;
  reg [SQ_ENTRIES*DATA_W-1:0] sq_data;
  reg [SQ_ENTRIES*CAUSE_W-1:0] sq_cause;

  reg sa_ready;
  reg sd_ready;
  reg [SQ_ENTRIES-1:0] sq_kill;
  reg [SQ_ENTRIES-1:0] sq_store;

  reg cpl0_valid;
  reg [ROB_POS_W-1:0] cpl0_rob;
  reg cpl0_exc;
  reg [CAUSE_W-1:0] cpl0_cause;
  reg [DATA_W-1:0] cpl0_data;
  reg cpl1_valid;
  reg [ROB_POS_W-1:0] cpl1_rob;
  reg cpl1_exc;
  reg [CAUSE_W-1:0] cpl1_cause;

  reg sq_a1_valid;
  reg [SQ_IDX_W-1:0] sq_a1_idx;
  reg [ROB_POS_W-1:0] sq_a1_rob;
  reg [LINE_W-1:0] sq_a1_line;
  reg [LINE_OFF_W-1:0] sq_a1_start;
  reg [LINE_OFF_W-1:0] sq_a1_end;
  reg sq_a1_split;
  reg [LINE_W-1:0] sq_a1_line2;
  reg [LINE_OFF_W-1:0] sq_a1_end2;

  integer entry;

  // unused for now: the pc index (predictor), the head wrap bit
  wire sq_unused_inputs = alloc_sq_head[SQ_IDX_W];

  // port readies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_ready <= 1'b0;
      sd_ready <= 1'b0;
    end else begin
      sa_ready <= 1'b1;
      sd_ready <= 1'b1;
    end
  end

  wire sa_fire = sa_valid & sa_ready;
  assign sq_sd_fire = sd_valid & sd_ready;

  // flush
  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      sq_kill[entry] = fl_valid &
          sq_valid[entry] & ~rob_older(sq_rob[entry*ROB_POS_W+:ROB_POS_W], fl_rob);
    end
  end

  // allocation
  wire [KIND_W-1:0] alloc_kind0 = alloc_sq_op0[OP_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] alloc_kind1 = alloc_sq_op1[OP_KIND_LSB+:KIND_W];
  wire alloc_fence0 = (alloc_kind0 == KIND_FENCE) | (alloc_kind0 == KIND_FENCE_TSO);
  wire alloc_fence1 = (alloc_kind1 == KIND_FENCE) | (alloc_kind1 == KIND_FENCE_TSO);
  wire [SQ_ENTRIES-1:0] sq_alloc0_we = {SQ_ENTRIES{alloc_sq_we0}} & (ENTRY_ZERO << alloc_sq_idx0);
  wire [SQ_ENTRIES-1:0] sq_alloc1_we = {SQ_ENTRIES{alloc_sq_we1}} & (ENTRY_ZERO << alloc_sq_idx1);
  wire [SQ_ENTRIES-1:0] sq_alloc_we = sq_alloc0_we | sq_alloc1_we;

  // fences never receive an address and start with addr_ready set, to keep loads from waiting
  // on them
  wire [SQ_ENTRIES-1:0] sq_alloc_addr_ready = (sq_alloc0_we & {SQ_ENTRIES{alloc_fence0}}) |
      (sq_alloc1_we & {SQ_ENTRIES{alloc_fence1}});

  // store address
  wire [KIND_W-1:0] sa_kind = sq_op[sa_idx*OP_W+OP_KIND_LSB+:KIND_W];
  wire [SIZE_W-1:0] sa_size = sq_op[sa_idx*OP_W+OP_SIZE_LSB+:SIZE_W];

  // The last byte and the alignment are formed for every size from the address alone, and the size
  // read from the entry only selects among them, which keeps the entry read off the adder.
  localparam SIZE_COUNT = 1 << SIZE_W;

  wire [SIZE_COUNT*(LINE_OFF_W+1)-1:0] sa_last_by_size;
  wire [SIZE_COUNT-1:0] sa_unaligned_by_size;

  genvar size;
  generate
    for (size = 0; size < SIZE_COUNT; size = size + 1) begin : g_sa_size
      localparam [LINE_OFF_W:0] SPAN = (OFFSET_ONE << size) - OFFSET_ONE;

      assign sa_last_by_size[size*(LINE_OFF_W+1)+:LINE_OFF_W+1] = {1'b0, sa_addr[LINE_OFF_W-1:0]} +
          SPAN;
      assign sa_unaligned_by_size[size] = |(sa_addr[LINE_OFF_W-1:0] & SPAN[LINE_OFF_W-1:0]);
    end
  endgenerate

  wire [LINE_OFF_W:0] sa_last = sa_last_by_size[sa_size*(LINE_OFF_W+1)+:LINE_OFF_W+1];
  wire sa_cross = sa_last[LINE_OFF_W];

  // atomics must be naturally aligned
  wire sa_lr = sa_kind == KIND_LR;
  wire sa_atomic = sa_lr | (sa_kind == KIND_SC) | (sa_kind == KIND_AMO);
  wire sa_misaligned = sa_atomic & sa_unaligned_by_size[sa_size];
  wire sa_exc = sa_fault | sa_misaligned;
  wire [CAUSE_W-1:0] sa_misaligned_cause = sa_lr ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
  wire [CAUSE_W-1:0] sa_exc_cause = sa_fault ? sa_cause : sa_misaligned_cause;

  // a split store keeps [start, 63] of its line and [0, end2] of line2
  wire sa_split = sa_cross & ~sa_exc;
  wire [LINE_W-1:0] sa_line = sa_addr[PA_W-1:LINE_OFF_W];
  wire sa_page_cross = &sa_line[PAGE_LINE_W-1:0];
  wire [LINE_W-1:0] sa_line_next = {
    sa_line[LINE_W-1:PAGE_LINE_W], sa_line[PAGE_LINE_W-1:0] + PAGE_LINE_ONE
  };
  wire [LINE_W-1:0] sa_line2 = sa_page_cross ? {sa_ppn2, {PAGE_LINE_W{1'b0}}} : sa_line_next;
  wire [LINE_OFF_W-1:0] sa_end2 = sa_last[LINE_OFF_W-1:0];
  wire [LINE_OFF_W-1:0] sa_start = sa_exc ? EMPTY_START : sa_addr[LINE_OFF_W-1:0];
  wire [LINE_OFF_W-1:0] sa_end = sa_exc ? EMPTY_END :
      (sa_cross ? LINE_LAST_BYTE : sa_last[LINE_OFF_W-1:0]);

  // a transfer to an entry killed in the same cycle is dropped
  wire [SQ_ENTRIES-1:0] sq_live = sq_valid & ~sq_kill;
  wire [SQ_ENTRIES-1:0] sq_sa_we = {SQ_ENTRIES{sa_fire}} & (ENTRY_ZERO << sa_idx) & sq_live;
  wire [SQ_ENTRIES-1:0] sq_sd_we = {SQ_ENTRIES{sq_sd_fire}} & (ENTRY_ZERO << sd_idx) & sq_live;
  wire sa_accept = sa_fire & sq_live[sa_idx];

  // store address pipe a1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_a1_valid <= 1'b0;
    end else begin
      sq_a1_valid <= sa_accept & ~sa_exc & ~sa_lr;
    end
  end

  always @(posedge clk) begin
    if (sa_fire) begin
      sq_a1_idx   <= sa_idx;
      sq_a1_rob   <= sq_rob[sa_idx*ROB_POS_W+:ROB_POS_W];
      sq_a1_line  <= sa_line;
      sq_a1_start <= sa_start;
      sq_a1_end   <= sa_end;
      sq_a1_split <= sa_split;
      sq_a1_line2 <= sa_line2;
      sq_a1_end2  <= sa_end2;
    end
  end

  // head entry
  wire [SQ_IDX_W-1:0] head0_idx = alloc_sq_head[SQ_IDX_W-1:0];
  wire [SQ_ENTRIES-1:0] head0_oh = ENTRY_ZERO << head0_idx;

  // head mask
  // The completion pick takes the entries at or above the head from a register written with the
  // head of the next cycle, which keeps the head decode off the pick. The commits are always the
  // oldest entries, so the next mask is the present one less the committed entries. A commit of
  // the last entry wraps the head, and the mask then refills except for a committed entry 0. This
  // keeps the head decode and the commit count off the mask register.
  reg [SQ_ENTRIES-1:0] sq_from_head;
  wire head_wraps = alloc_sq_commit[SQ_ENTRIES-1];
  wire [SQ_ENTRIES-1:0] from_head_next = head_wraps ? ~(alloc_sq_commit & ~sq_from_head) :
      (sq_from_head & ~alloc_sq_commit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_from_head <= {SQ_ENTRIES{1'b1}};
    end else begin
      sq_from_head <= from_head_next;
    end
  end

  // completion pick
  wire cpl_first_valid;
  wire [SQ_ENTRIES-1:0] cpl_first_oh;
  wire [SQ_IDX_W-1:0] cpl_first_idx;
  wire cpl_second_valid;
  wire [SQ_ENTRIES-1:0] cpl_second_oh;
  wire [SQ_IDX_W-1:0] cpl_second_idx;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      sq_store[entry] = sq_op[entry*OP_W+OP_KIND_LSB+:KIND_W] == KIND_STORE;
    end
  end

  // an lr, sc or amo that faults at its address completes here like a store and never executes
  wire [SQ_ENTRIES-1:0] sq_cpl_req = sq_valid & ~sq_reported & sq_addr_settled &
      ((sq_store & sq_data_ready) | sq_exc);

  // the entries below the head are moved up by SQ_ENTRIES, so the circular search from the head
  // becomes a linear search from bit 0
  localparam PICK_W = 2 * SQ_ENTRIES;
  localparam PICK_LEVELS = $clog2(PICK_W);

  wire [PICK_W-1:0] cpl_unrolled = {sq_cpl_req & ~sq_from_head, sq_cpl_req & sq_from_head};

  // at least one (seen_one) or two (seen_two) requests below each bit
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cpl_seen_one;
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cpl_seen_two;

  assign cpl_seen_one[PICK_W-1:0] = cpl_unrolled << 1;
  assign cpl_seen_two[PICK_W-1:0] = {PICK_W{1'b0}};

  genvar level;
  generate
    for (level = 0; level < PICK_LEVELS; level = level + 1) begin : g_cpl_level
      wire [PICK_W-1:0] one_here = cpl_seen_one[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] two_here = cpl_seen_two[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] one_lower = one_here << (1 << level);
      wire [PICK_W-1:0] two_lower = two_here << (1 << level);

      assign cpl_seen_one[(level+1)*PICK_W+:PICK_W] = one_here | one_lower;
      assign cpl_seen_two[(level+1)*PICK_W+:PICK_W] = two_here | two_lower | (one_here & one_lower);
    end
  endgenerate

  wire [PICK_W-1:0] cpl_one_below = cpl_seen_one[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] cpl_two_below = cpl_seen_two[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] cpl_first_unrolled = cpl_unrolled & ~cpl_one_below;
  wire [PICK_W-1:0] cpl_second_unrolled = cpl_unrolled & cpl_one_below & ~cpl_two_below;

  // fold back to entries
  assign cpl_first_oh = cpl_first_unrolled[SQ_ENTRIES-1:0] | cpl_first_unrolled[PICK_W-1:SQ_ENTRIES];
  assign cpl_second_oh = cpl_second_unrolled[SQ_ENTRIES-1:0] |
      cpl_second_unrolled[PICK_W-1:SQ_ENTRIES];
  assign cpl_first_valid = |sq_cpl_req;
  assign cpl_second_valid = |cpl_second_oh;

  // one-hot to index
  reg [SQ_IDX_W-1:0] cpl_first_code;
  reg [SQ_IDX_W-1:0] cpl_second_code;

  always @(*) begin
    cpl_first_code  = {SQ_IDX_W{1'b0}};
    cpl_second_code = {SQ_IDX_W{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      if (cpl_first_oh[entry]) cpl_first_code = cpl_first_code | entry[SQ_IDX_W-1:0];
      if (cpl_second_oh[entry]) cpl_second_code = cpl_second_code | entry[SQ_IDX_W-1:0];
    end
  end

  assign cpl_first_idx  = cpl_first_code;
  assign cpl_second_idx = cpl_second_code;


  // atomics and fences at the head
  wire [KIND_W-1:0] head0_kind = sq_op[head0_idx*OP_W+OP_KIND_LSB+:KIND_W];
  wire head0_wants_data = (head0_kind == KIND_SC) | (head0_kind == KIND_AMO);
  assign sq_at_ready = sq_valid[head0_idx] & (head0_kind != KIND_STORE) & ~sq_reported[head0_idx] &
      ~sq_exc[head0_idx] & sq_addr_ready[head0_idx] &
      (sq_data_ready[head0_idx] | ~head0_wants_data);

  // the head op is older than every store, so an atomic result takes cpl0 and the second store
  // waits
  wire at_cpl_killed = |(head0_oh & sq_kill);
  wire [SQ_ENTRIES-1:0] at_cpl_oh = {SQ_ENTRIES{at_cpl_valid}} & head0_oh;
  wire [SQ_ENTRIES-1:0] cpl_second_report = at_cpl_valid ? {SQ_ENTRIES{1'b0}} : cpl_second_oh;

  // entry control update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= {SQ_ENTRIES{1'b0}};
      sq_addr_ready <= {SQ_ENTRIES{1'b0}};
      sq_data_ready <= {SQ_ENTRIES{1'b0}};
      sq_range_valid <= {SQ_ENTRIES{1'b0}};
      sq_addr_settled <= {SQ_ENTRIES{1'b0}};
      sq_exc <= {SQ_ENTRIES{1'b0}};
      sq_reported <= {SQ_ENTRIES{1'b0}};
    end else begin
      sq_valid <= (sq_valid & ~sq_kill & ~alloc_sq_commit) | sq_alloc_we;
      sq_addr_ready <= (sq_addr_ready & ~sq_alloc_we) | sq_alloc_addr_ready | sq_sa_we;
      sq_data_ready <= (sq_data_ready & ~sq_alloc_we) | sq_sd_we;
      sq_range_valid <= (sq_range_valid & ~sq_alloc_we) | (sq_sa_we & {SQ_ENTRIES{~sa_exc & ~sa_lr}});
      sq_addr_settled <= sq_addr_ready & ~sq_alloc_we;
      sq_exc <= (sq_exc & ~sq_alloc_we) | (sq_sa_we & {SQ_ENTRIES{sa_exc}});
      sq_reported <= (sq_reported & ~sq_alloc_we) | at_cpl_oh | cpl_first_oh | cpl_second_report;
    end
  end

  // entry payload update
  always @(posedge clk) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      if (sq_alloc0_we[entry]) begin
        sq_op[entry*OP_W+:OP_W] <= alloc_sq_op0;
        sq_rob[entry*ROB_POS_W+:ROB_POS_W] <= alloc_sq_rob0;
      end
      if (sq_alloc1_we[entry]) begin
        sq_op[entry*OP_W+:OP_W] <= alloc_sq_op1;
        sq_rob[entry*ROB_POS_W+:ROB_POS_W] <= alloc_sq_rob1;
      end
      if (sq_sa_we[entry]) begin
        sq_line[entry*LINE_W+:LINE_W] <= sa_line;
        sq_start[entry*LINE_OFF_W+:LINE_OFF_W] <= sa_start;
        sq_end[entry*LINE_OFF_W+:LINE_OFF_W] <= sa_end;
        sq_split[entry] <= sa_split;
        sq_line2[entry*LINE_W+:LINE_W] <= sa_line2;
        sq_end2[entry*LINE_OFF_W+:LINE_OFF_W] <= sa_end2;
        sq_cause[entry*CAUSE_W+:CAUSE_W] <= sa_exc_cause;
      end
      if (sq_sd_we[entry]) begin
        sq_data[entry*DATA_W+:DATA_W] <= sd_data;
      end
    end
  end

  // load pipe searches
  chl_sq_search #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_search0 (
      .lp_s1_search    (lp0_s1_search),
      .lp_s1_line      (lp0_s1_line),
      .lp_s1_start     (lp0_s1_start),
      .lp_s1_end       (lp0_s1_end),
      .lp_s1_mask      (lp0_s1_mask),
      .lp_s1_mask_lo   (lp0_s1_mask_lo),
      .sq_s1_hit       (sq_lp0_s1_hit),
      .sq_s1_hit_oh    (sq_lp0_s1_hit_oh),
      .sq_s1_unknown   (sq_lp0_s1_unknown),
      .lp_s2_sq_sel    (lp0_s2_sq_sel),
      .sq_s2_rob       (sq_lp0_s2_rob),
      .sq_s2_kind      (sq_lp0_s2_kind),
      .sq_s2_start     (sq_lp0_s2_start),
      .sq_s2_end       (sq_lp0_s2_end),
      .sq_s2_split     (sq_lp0_s2_split),
      .sq_s2_data      (sq_lp0_s2_data),
      .sq_s2_data_ready(sq_lp0_s2_data_ready),
      .sq_line         (sq_line),
      .sq_start        (sq_start),
      .sq_end          (sq_end),
      .sq_range_valid  (sq_range_valid),
      .sq_addr_ready   (sq_addr_ready),
      .sq_rob          (sq_rob),
      .sq_op           (sq_op),
      .sq_split        (sq_split),
      .sq_line2        (sq_line2),
      .sq_end2         (sq_end2),
      .sq_data         (sq_data),
      .sq_data_ready   (sq_data_ready)
  );

  chl_sq_search #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_search1 (
      .lp_s1_search    (lp1_s1_search),
      .lp_s1_line      (lp1_s1_line),
      .lp_s1_start     (lp1_s1_start),
      .lp_s1_end       (lp1_s1_end),
      .lp_s1_mask      (lp1_s1_mask),
      .lp_s1_mask_lo   (lp1_s1_mask_lo),
      .sq_s1_hit       (sq_lp1_s1_hit),
      .sq_s1_hit_oh    (sq_lp1_s1_hit_oh),
      .sq_s1_unknown   (sq_lp1_s1_unknown),
      .lp_s2_sq_sel    (lp1_s2_sq_sel),
      .sq_s2_rob       (sq_lp1_s2_rob),
      .sq_s2_kind      (sq_lp1_s2_kind),
      .sq_s2_start     (sq_lp1_s2_start),
      .sq_s2_end       (sq_lp1_s2_end),
      .sq_s2_split     (sq_lp1_s2_split),
      .sq_s2_data      (sq_lp1_s2_data),
      .sq_s2_data_ready(sq_lp1_s2_data_ready),
      .sq_line         (sq_line),
      .sq_start        (sq_start),
      .sq_end          (sq_end),
      .sq_range_valid  (sq_range_valid),
      .sq_addr_ready   (sq_addr_ready),
      .sq_rob          (sq_rob),
      .sq_op           (sq_op),
      .sq_split        (sq_split),
      .sq_line2        (sq_line2),
      .sq_end2         (sq_end2),
      .sq_data         (sq_data),
      .sq_data_ready   (sq_data_ready)
  );

  // head entry for the atomic unit
  assign sq_head0_op = sq_op[head0_idx*OP_W+:OP_W];
  assign sq_head0_rob = sq_rob[head0_idx*ROB_POS_W+:ROB_POS_W];
  assign sq_head0_line = sq_line[head0_idx*LINE_W+:LINE_W];
  assign sq_head0_start = sq_start[head0_idx*LINE_OFF_W+:LINE_OFF_W];
  assign sq_head0_data = sq_data[head0_idx*DATA_W+:DATA_W];

  // head window
  // The window is registered a cycle ahead of the staging in the store buffer, so it holds the
  // six entries that can be at the head after up to two commits. Store data transferred in this
  // cycle needs no bypass, because its store completes two cycles later at the earliest and
  // commits after that, when the window already reads the written entry.
  localparam [SQ_IDX_W:0] QUEUE_WRAP = SQ_ENTRIES[SQ_IDX_W:0];
  localparam [SQ_IDX_W-1:0] WRAP_STEP = SQ_ENTRIES[SQ_IDX_W-1:0];

  wire [SQ_WINDOW*SQ_IDX_W-1:0] window_idx;

  genvar window;
  generate
    for (window = 0; window < SQ_WINDOW; window = window + 1) begin : g_window
      localparam [SQ_IDX_W:0] STEP = window;
      wire [SQ_IDX_W:0] sum = {1'b0, head0_idx} + STEP;
      wire [SQ_IDX_W-1:0] idx = (sum >= QUEUE_WRAP) ? sum[SQ_IDX_W-1:0] - WRAP_STEP :
          sum[SQ_IDX_W-1:0];

      assign window_idx[window*SQ_IDX_W+:SQ_IDX_W] = idx;
    end
  endgenerate

  reg [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  reg [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  reg [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  reg [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  reg [SQ_WINDOW-1:0] sq_window_split;
  reg [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  reg [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  reg [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_window_kind <= {SQ_WINDOW * KIND_W{1'b0}};
    end else begin
      for (slot = 0; slot < SQ_WINDOW; slot = slot + 1) begin
        sq_window_kind[slot*KIND_W+:KIND_W] <=
            sq_op[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*OP_W+OP_KIND_LSB+:KIND_W];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SQ_WINDOW; slot = slot + 1) begin
      sq_window_line[slot*LINE_W+:LINE_W] <= sq_line[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*LINE_W+:LINE_W];
      sq_window_start[slot*LINE_OFF_W+:LINE_OFF_W] <=
          sq_start[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*LINE_OFF_W+:LINE_OFF_W];
      sq_window_end[slot*LINE_OFF_W+:LINE_OFF_W] <=
          sq_end[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*LINE_OFF_W+:LINE_OFF_W];
      sq_window_split[slot] <= sq_split[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]];
      sq_window_data[slot*DATA_W+:DATA_W] <=
          sq_data[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*DATA_W+:DATA_W];
      sq_window_line2[slot*LINE_W+:LINE_W] <=
          sq_line2[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*LINE_W+:LINE_W];
      sq_window_end2[slot*LINE_OFF_W+:LINE_OFF_W] <=
          sq_end2[window_idx[slot*SQ_IDX_W+:SQ_IDX_W]*LINE_OFF_W+:LINE_OFF_W];
    end
  end

  // completion outputs
  wire cpl_first_killed = |(cpl_first_oh & sq_kill);
  wire cpl_second_killed = |(cpl_second_oh & sq_kill);

  // a store picked in the cycle it is killed is dropped here rather than kept out of the pick,
  // which keeps the flush compare off the pick path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl0_valid <= 1'b0;
      cpl0_rob   <= {ROB_POS_W{1'b0}};
      cpl0_exc   <= 1'b0;
      cpl0_cause <= {CAUSE_W{1'b0}};
      cpl0_data  <= {DATA_W{1'b0}};
      cpl1_valid <= 1'b0;
      cpl1_rob   <= {ROB_POS_W{1'b0}};
      cpl1_exc   <= 1'b0;
      cpl1_cause <= {CAUSE_W{1'b0}};
    end else if (at_cpl_valid) begin
      cpl0_valid <= ~at_cpl_killed;
      cpl0_rob   <= sq_head0_rob;
      cpl0_exc   <= at_cpl_exc;
      cpl0_cause <= at_cpl_cause;
      cpl0_data  <= at_cpl_data;
      cpl1_valid <= cpl_first_valid & ~cpl_first_killed;
      if (cpl_first_valid) begin
        cpl1_rob   <= sq_rob[cpl_first_idx*ROB_POS_W+:ROB_POS_W];
        cpl1_exc   <= sq_exc[cpl_first_idx];
        cpl1_cause <= sq_cause[cpl_first_idx*CAUSE_W+:CAUSE_W];
      end
    end else begin
      cpl0_valid <= cpl_first_valid & ~cpl_first_killed;
      cpl0_data  <= {DATA_W{1'b0}};
      cpl1_valid <= cpl_second_valid & ~cpl_second_killed;
      if (cpl_first_valid) begin
        cpl0_rob   <= sq_rob[cpl_first_idx*ROB_POS_W+:ROB_POS_W];
        cpl0_exc   <= sq_exc[cpl_first_idx];
        cpl0_cause <= sq_cause[cpl_first_idx*CAUSE_W+:CAUSE_W];
      end
      if (cpl_second_valid) begin
        cpl1_rob   <= sq_rob[cpl_second_idx*ROB_POS_W+:ROB_POS_W];
        cpl1_exc   <= sq_exc[cpl_second_idx];
        cpl1_cause <= sq_cause[cpl_second_idx*CAUSE_W+:CAUSE_W];
      end
    end
  end

  // only an lr, sc or amo has a result, and it always leaves on cpl0
  assign cpl1_data = {DATA_W{1'b0}};

endmodule
