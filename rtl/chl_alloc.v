module chl_alloc (
    clk,
    rst_n,
    dp_valid,
    dp_ready,
    dp_ld0_valid,
    dp_ld0_rob,
    dp_ld0_pc,
    dp_ld0_op,
    dp_ld1_valid,
    dp_ld1_rob,
    dp_ld1_pc,
    dp_ld1_op,
    dp_sq0_valid,
    dp_sq0_rob,
    dp_sq0_pc,
    dp_sq0_op,
    dp_sq1_valid,
    dp_sq1_rob,
    dp_sq1_pc,
    dp_sq1_op,
    dp_ld0_idx,
    dp_ld1_idx,
    dp_sq0_idx,
    dp_sq1_idx,
    sb_cm_fire,
    cm_ld_cnt,
    cm_sq_cnt,
    fl_valid,
    lq_kill,
    sq_kill,
    alloc_lq_we0,
    alloc_lq_idx0,
    alloc_lq_rob0,
    alloc_lq_op0,
    alloc_lq_pcidx0,
    alloc_lq_sqpos0,
    alloc_lq_mask0,
    alloc_lq_we1,
    alloc_lq_idx1,
    alloc_lq_rob1,
    alloc_lq_op1,
    alloc_lq_pcidx1,
    alloc_lq_sqpos1,
    alloc_lq_mask1,
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_rob0,
    alloc_sq_op0,
    alloc_sq_pcidx0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_rob1,
    alloc_sq_op1,
    alloc_sq_pcidx1,
    alloc_lq_head,
    alloc_lq_tail,
    alloc_sq_head,
    alloc_sq_tail,
    alloc_lq_commit,
    alloc_sq_commit
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // dispatch
  input dp_valid;
  output dp_ready;
  input dp_ld0_valid;
  input [ROB_POS_W-1:0] dp_ld0_rob;
  input [PC_W-1:0] dp_ld0_pc;
  input [OP_W-1:0] dp_ld0_op;
  input dp_ld1_valid;
  input [ROB_POS_W-1:0] dp_ld1_rob;
  input [PC_W-1:0] dp_ld1_pc;
  input [OP_W-1:0] dp_ld1_op;
  input dp_sq0_valid;
  input [ROB_POS_W-1:0] dp_sq0_rob;
  input [PC_W-1:0] dp_sq0_pc;
  input [OP_W-1:0] dp_sq0_op;
  input dp_sq1_valid;
  input [ROB_POS_W-1:0] dp_sq1_rob;
  input [PC_W-1:0] dp_sq1_pc;
  input [OP_W-1:0] dp_sq1_op;
  output [LQ_IDX_W-1:0] dp_ld0_idx;
  output [LQ_IDX_W-1:0] dp_ld1_idx;
  output [SQ_IDX_W-1:0] dp_sq0_idx;
  output [SQ_IDX_W-1:0] dp_sq1_idx;

  // commit and flush
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input fl_valid;
  input [LQ_ENTRIES-1:0] lq_kill;
  input [SQ_ENTRIES-1:0] sq_kill;

  // entry writes
  output alloc_lq_we0;
  output [LQ_IDX_W-1:0] alloc_lq_idx0;
  output [ROB_POS_W-1:0] alloc_lq_rob0;
  output [OP_W-1:0] alloc_lq_op0;
  output [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  output [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  output [SQ_ENTRIES-1:0] alloc_lq_mask0;
  output alloc_lq_we1;
  output [LQ_IDX_W-1:0] alloc_lq_idx1;
  output [ROB_POS_W-1:0] alloc_lq_rob1;
  output [OP_W-1:0] alloc_lq_op1;
  output [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  output [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  output [SQ_ENTRIES-1:0] alloc_lq_mask1;
  output alloc_sq_we0;
  output [SQ_IDX_W-1:0] alloc_sq_idx0;
  output [ROB_POS_W-1:0] alloc_sq_rob0;
  output [OP_W-1:0] alloc_sq_op0;
  output [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  output alloc_sq_we1;
  output [SQ_IDX_W-1:0] alloc_sq_idx1;
  output [ROB_POS_W-1:0] alloc_sq_rob1;
  output [OP_W-1:0] alloc_sq_op1;
  output [MDP_IDX_W-1:0] alloc_sq_pcidx1;

  // pointers
  output [LQ_PTR_W-1:0] alloc_lq_head;
  output [LQ_PTR_W-1:0] alloc_lq_tail;
  output [SQ_PTR_W-1:0] alloc_sq_head;
  output [SQ_PTR_W-1:0] alloc_sq_tail;
  output [LQ_ENTRIES-1:0] alloc_lq_commit;
  output [SQ_ENTRIES-1:0] alloc_sq_commit;

  `include "chl_age.vh"

  localparam [LQ_PTR_W-1:0] LQ_SIZE = LQ_ENTRIES[LQ_PTR_W-1:0];
  localparam [SQ_PTR_W-1:0] SQ_SIZE = SQ_ENTRIES[SQ_PTR_W-1:0];
  localparam [LQ_PTR_W-1:0] LQ_READY_LIMIT = LQ_SIZE - 2;
  localparam [SQ_PTR_W-1:0] SQ_READY_LIMIT = SQ_SIZE - 2;
  localparam PC_HASH_LSB = 1;

  // pointer arithmetic
  function [LQ_PTR_W-1:0] lq_advance;
    input [LQ_PTR_W-1:0] ptr;
    input [1:0] amount;
    reg [LQ_PTR_W-1:0] sum;
    begin
      sum = {1'b0, ptr[LQ_IDX_W-1:0]} + {{(LQ_PTR_W - 2) {1'b0}}, amount};
      if (sum >= LQ_SIZE) begin
        sum = sum - LQ_SIZE;
        lq_advance = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
      end else begin
        lq_advance = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
      end
    end
  endfunction

  function [SQ_PTR_W-1:0] sq_advance;
    input [SQ_PTR_W-1:0] ptr;
    input [1:0] amount;
    reg [SQ_PTR_W-1:0] sum;
    begin
      sum = {1'b0, ptr[SQ_IDX_W-1:0]} + {{(SQ_PTR_W - 2) {1'b0}}, amount};
      if (sum >= SQ_SIZE) begin
        sum = sum - SQ_SIZE;
        sq_advance = {~ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
      end else begin
        sq_advance = {ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
      end
    end
  endfunction

  function [LQ_PTR_W-1:0] lq_distance;
    input [LQ_PTR_W-1:0] from;
    input [LQ_PTR_W-1:0] to;
    begin
      if (from[LQ_IDX_W] == to[LQ_IDX_W]) begin
        lq_distance = {1'b0, to[LQ_IDX_W-1:0]} - {1'b0, from[LQ_IDX_W-1:0]};
      end else begin
        lq_distance = {1'b0, to[LQ_IDX_W-1:0]} + LQ_SIZE - {1'b0, from[LQ_IDX_W-1:0]};
      end
    end
  endfunction

  function [SQ_PTR_W-1:0] sq_distance;
    input [SQ_PTR_W-1:0] from;
    input [SQ_PTR_W-1:0] to;
    begin
      if (from[SQ_IDX_W] == to[SQ_IDX_W]) begin
        sq_distance = {1'b0, to[SQ_IDX_W-1:0]} - {1'b0, from[SQ_IDX_W-1:0]};
      end else begin
        sq_distance = {1'b0, to[SQ_IDX_W-1:0]} + SQ_SIZE - {1'b0, from[SQ_IDX_W-1:0]};
      end
    end
  endfunction

  function [LQ_IDX_W-1:0] lq_encode;
    input [LQ_ENTRIES-1:0] onehot;
    integer bit_index;
    begin
      lq_encode = {LQ_IDX_W{1'b0}};
      for (bit_index = 0; bit_index < LQ_ENTRIES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) lq_encode = lq_encode | bit_index[LQ_IDX_W-1:0];
      end
    end
  endfunction

  function [SQ_IDX_W-1:0] sq_encode;
    input [SQ_ENTRIES-1:0] onehot;
    integer bit_index;
    begin
      sq_encode = {SQ_IDX_W{1'b0}};
      for (bit_index = 0; bit_index < SQ_ENTRIES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) sq_encode = sq_encode | bit_index[SQ_IDX_W-1:0];
      end
    end
  endfunction

  // pointer state
  reg [LQ_PTR_W-1:0] lq_head;
  reg [LQ_PTR_W-1:0] lq_tail;
  reg [LQ_IDX_W-1:0] lq_tail_plus_one;
  reg [SQ_PTR_W-1:0] sq_head;
  reg [SQ_PTR_W-1:0] sq_tail;
  reg [SQ_IDX_W-1:0] sq_tail_plus_one;
  reg dp_ready_q;

  reg [LQ_PTR_W-1:0] lq_head_next;
  reg [LQ_PTR_W-1:0] lq_tail_next;
  reg [LQ_IDX_W-1:0] lq_tail_plus_one_next;
  reg [SQ_PTR_W-1:0] sq_head_next;
  reg [SQ_PTR_W-1:0] sq_tail_next;
  reg [SQ_IDX_W-1:0] sq_tail_plus_one_next;

  wire [LQ_IDX_W-1:0] lq_head_idx = lq_head[LQ_IDX_W-1:0];
  wire [LQ_IDX_W-1:0] lq_tail_idx = lq_tail[LQ_IDX_W-1:0];
  wire [SQ_IDX_W-1:0] sq_head_idx = sq_head[SQ_IDX_W-1:0];
  wire [SQ_IDX_W-1:0] sq_tail_idx = sq_tail[SQ_IDX_W-1:0];

  // steps from the registers
  wire [LQ_PTR_W-1:0] lq_head_step1 = lq_advance(lq_head, 2'd1);
  wire [LQ_PTR_W-1:0] lq_head_step2 = lq_advance(lq_head, 2'd2);
  wire [LQ_PTR_W-1:0] lq_tail_step1 = lq_advance(lq_tail, 2'd1);
  wire [LQ_PTR_W-1:0] lq_tail_step2 = lq_advance(lq_tail, 2'd2);
  wire [LQ_PTR_W-1:0] lq_tail_step3 = lq_advance(lq_tail, 2'd3);
  wire [SQ_PTR_W-1:0] sq_head_step1 = sq_advance(sq_head, 2'd1);
  wire [SQ_PTR_W-1:0] sq_head_step2 = sq_advance(sq_head, 2'd2);
  wire [SQ_PTR_W-1:0] sq_tail_step1 = sq_advance(sq_tail, 2'd1);
  wire [SQ_PTR_W-1:0] sq_tail_step2 = sq_advance(sq_tail, 2'd2);
  wire [SQ_PTR_W-1:0] sq_tail_step3 = sq_advance(sq_tail, 2'd3);
  wire unused_lq_tail_step3_wrap = lq_tail_step3[LQ_IDX_W];
  wire unused_sq_tail_step3_wrap = sq_tail_step3[SQ_IDX_W];

  // group size
  wire alloc_fire = dp_valid & dp_ready_q & ~fl_valid;
  wire ld0_take = alloc_fire & dp_ld0_valid;
  wire ld1_take = ld0_take & dp_ld1_valid;
  wire sq0_take = alloc_fire & dp_sq0_valid;
  wire sq1_take = sq0_take & dp_sq1_valid;
  wire [1:0] lq_grow = {ld1_take, ld0_take & ~ld1_take};
  wire [1:0] sq_grow = {sq1_take, sq0_take & ~sq1_take};

  wire [1:0] lq_retire = sb_cm_fire ? cm_ld_cnt : 2'd0;
  wire [1:0] sq_retire = sb_cm_fire ? cm_sq_cnt : 2'd0;

  // entry decodes
  wire [LQ_ENTRIES-1:0] lq_at_or_above_head;
  wire [LQ_ENTRIES-1:0] lq_head_oh;
  wire [LQ_ENTRIES-1:0] lq_tail_oh;
  wire [SQ_ENTRIES-1:0] sq_at_or_above_head;
  wire [SQ_ENTRIES-1:0] sq_head_oh;
  wire [SQ_ENTRIES-1:0] sq_tail_oh;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_lq_decode
      assign lq_at_or_above_head[entry] = (lq_head_idx <= entry);
      assign lq_head_oh[entry] = (lq_head_idx == entry);
      assign lq_tail_oh[entry] = (lq_tail_idx == entry);
    end
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin : g_sq_decode
      assign sq_at_or_above_head[entry] = (sq_head_idx <= entry);
      assign sq_head_oh[entry] = (sq_head_idx == entry);
      assign sq_tail_oh[entry] = (sq_tail_idx == entry);
    end
  endgenerate

  // retiring entries
  wire [LQ_ENTRIES-1:0] lq_head_second_oh = {lq_head_oh[LQ_ENTRIES-2:0], lq_head_oh[LQ_ENTRIES-1]};
  wire [SQ_ENTRIES-1:0] sq_head_second_oh = {sq_head_oh[SQ_ENTRIES-2:0], sq_head_oh[SQ_ENTRIES-1]};

  assign alloc_lq_commit = (lq_head_oh & {LQ_ENTRIES{|lq_retire}}) |
      (lq_head_second_oh & {LQ_ENTRIES{lq_retire[1]}});
  assign alloc_sq_commit = (sq_head_oh & {SQ_ENTRIES{|sq_retire}}) |
      (sq_head_second_oh & {SQ_ENTRIES{sq_retire[1]}});

  always @* begin
    case (lq_retire)
      2'd1: lq_head_next = lq_head_step1;
      2'd2: lq_head_next = lq_head_step2;
      default: lq_head_next = lq_head;
    endcase
    case (sq_retire)
      2'd1: sq_head_next = sq_head_step1;
      2'd2: sq_head_next = sq_head_step2;
      default: sq_head_next = sq_head;
    endcase
  end

  // first killed entry of each queue
  // The killed entries are always the young end of a queue, so the first one is where the kill
  // vector rises, or the head when a full queue dies whole. This keeps the search from the head
  // off the flush path of both tails.
  wire [LQ_ENTRIES-1:0] lq_kill_now = lq_kill & {LQ_ENTRIES{fl_valid}};
  wire [LQ_ENTRIES-1:0] lq_kill_before = {lq_kill_now[LQ_ENTRIES-2:0], lq_kill_now[LQ_ENTRIES-1]};
  wire lq_kill_any = |lq_kill_now;
  wire [LQ_ENTRIES-1:0] lq_kill_first_oh = lq_kill_now & (~lq_kill_before | lq_head_oh);
  wire [LQ_IDX_W-1:0] lq_kill_first_idx = lq_encode(lq_kill_first_oh);

  wire [SQ_ENTRIES-1:0] sq_kill_now = sq_kill & {SQ_ENTRIES{fl_valid}};
  wire [SQ_ENTRIES-1:0] sq_kill_before = {sq_kill_now[SQ_ENTRIES-2:0], sq_kill_now[SQ_ENTRIES-1]};
  wire sq_kill_any = |sq_kill_now;
  wire [SQ_ENTRIES-1:0] sq_kill_first_oh = sq_kill_now & (~sq_kill_before | sq_head_oh);
  wire [SQ_IDX_W-1:0] sq_kill_first_idx = sq_encode(sq_kill_first_oh);

  // The index after the first killed entry is encoded from the rotated
  // one-hot rather than incremented, to keep an adder off the flush path.
  wire lq_kill_below_head = ~|(lq_kill_now & lq_at_or_above_head);
  wire [LQ_PTR_W-1:0] lq_flush_tail = {lq_head[LQ_IDX_W] ^ lq_kill_below_head, lq_kill_first_idx};
  wire [LQ_IDX_W-1:0] lq_flush_tail_plus_one = lq_encode(
      {lq_kill_first_oh[LQ_ENTRIES-2:0], lq_kill_first_oh[LQ_ENTRIES-1]}
  );

  wire sq_kill_below_head = ~|(sq_kill_now & sq_at_or_above_head);
  wire [SQ_PTR_W-1:0] sq_flush_tail = {sq_head[SQ_IDX_W] ^ sq_kill_below_head, sq_kill_first_idx};
  wire [SQ_IDX_W-1:0] sq_flush_tail_plus_one = sq_encode(
      {sq_kill_first_oh[SQ_ENTRIES-2:0], sq_kill_first_oh[SQ_ENTRIES-1]}
  );

  // tails
  always @* begin
    lq_tail_next = lq_tail;
    lq_tail_plus_one_next = lq_tail_plus_one;
    if (lq_kill_any) begin
      lq_tail_next = lq_flush_tail;
      lq_tail_plus_one_next = lq_flush_tail_plus_one;
    end else if (lq_grow == 2'd1) begin
      lq_tail_next = lq_tail_step1;
      lq_tail_plus_one_next = lq_tail_step2[LQ_IDX_W-1:0];
    end else if (lq_grow == 2'd2) begin
      lq_tail_next = lq_tail_step2;
      lq_tail_plus_one_next = lq_tail_step3[LQ_IDX_W-1:0];
    end

    sq_tail_next = sq_tail;
    sq_tail_plus_one_next = sq_tail_plus_one;
    if (sq_kill_any) begin
      sq_tail_next = sq_flush_tail;
      sq_tail_plus_one_next = sq_flush_tail_plus_one;
    end else if (sq_grow == 2'd1) begin
      sq_tail_next = sq_tail_step1;
      sq_tail_plus_one_next = sq_tail_step2[SQ_IDX_W-1:0];
    end else if (sq_grow == 2'd2) begin
      sq_tail_next = sq_tail_step2;
      sq_tail_plus_one_next = sq_tail_step3[SQ_IDX_W-1:0];
    end
  end

  // Room for the next group. A flush kills the young end of a queue, so the
  // entries just below the tail tell how many die without waiting for the
  // encoded flush tail. SQ entries retired this cycle stay counted, because
  // they are not free for another two cycles.
  wire [LQ_PTR_W-1:0] lq_used = lq_distance(lq_head, lq_tail);
  wire [SQ_PTR_W-1:0] sq_used = sq_distance(sq_head, sq_tail);

  wire [LQ_ENTRIES-1:0] lq_tail_minus_two_oh = {lq_tail_oh[1:0], lq_tail_oh[LQ_ENTRIES-1:2]};
  wire [SQ_ENTRIES-1:0] sq_tail_minus_two_oh = {sq_tail_oh[1:0], sq_tail_oh[SQ_ENTRIES-1:2]};
  wire lq_kill_two = fl_valid & |(lq_kill & lq_tail_minus_two_oh);
  wire sq_kill_two = fl_valid & |(sq_kill & sq_tail_minus_two_oh);

  wire [LQ_PTR_W:0] lq_demand = {1'b0, lq_used} + {{(LQ_PTR_W - 1) {1'b0}}, lq_grow};
  wire [LQ_PTR_W:0] lq_limit = {1'b0, LQ_READY_LIMIT} + {{(LQ_PTR_W - 1) {1'b0}}, lq_retire} +
      {{LQ_PTR_W{1'b0}}, fl_valid & |lq_kill} + {{LQ_PTR_W{1'b0}}, lq_kill_two};
  wire [SQ_PTR_W:0] sq_demand = {1'b0, sq_used} + {{(SQ_PTR_W - 1) {1'b0}}, sq_grow};
  wire [SQ_PTR_W:0] sq_limit = {1'b0, SQ_READY_LIMIT} + {{SQ_PTR_W{1'b0}}, fl_valid & |sq_kill} +
      {{SQ_PTR_W{1'b0}}, sq_kill_two};

  wire room_next = (lq_demand <= lq_limit) & (sq_demand <= sq_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_head <= {LQ_PTR_W{1'b0}};
      lq_tail <= {LQ_PTR_W{1'b0}};
      lq_tail_plus_one <= {{(LQ_IDX_W - 1) {1'b0}}, 1'b1};
      sq_head <= {SQ_PTR_W{1'b0}};
      sq_tail <= {SQ_PTR_W{1'b0}};
      sq_tail_plus_one <= {{(SQ_IDX_W - 1) {1'b0}}, 1'b1};
      dp_ready_q <= 1'b0;
    end else begin
      lq_head <= lq_head_next;
      lq_tail <= lq_tail_next;
      lq_tail_plus_one <= lq_tail_plus_one_next;
      sq_head <= sq_head_next;
      sq_tail <= sq_tail_next;
      sq_tail_plus_one <= sq_tail_plus_one_next;
      dp_ready_q <= room_next;
    end
  end

  // own sq position of each load
  wire ld0_after_sq0 = dp_sq0_valid & rob_older(dp_sq0_rob, dp_ld0_rob);
  wire ld0_after_sq1 = dp_sq0_valid & dp_sq1_valid & rob_older(dp_sq1_rob, dp_ld0_rob);
  wire ld1_after_sq0 = dp_sq0_valid & rob_older(dp_sq0_rob, dp_ld1_rob);
  wire ld1_after_sq1 = dp_sq0_valid & dp_sq1_valid & rob_older(dp_sq1_rob, dp_ld1_rob);

  wire [SQ_PTR_W-1:0] ld0_sqpos = ld0_after_sq1 ? sq_tail_step2 :
      ld0_after_sq0 ? sq_tail_step1 : sq_tail;
  wire [SQ_PTR_W-1:0] ld1_sqpos = ld1_after_sq1 ? sq_tail_step2 :
      ld1_after_sq0 ? sq_tail_step1 : sq_tail;

  // Snapshot masks from the SQ head of this cycle. The LQ clears the SQ ops that commit in the
  // same cycle from its rows, which keeps the commit off the snapshot.
  wire [SQ_ENTRIES-1:0] ld0_below_sqpos;
  wire [SQ_ENTRIES-1:0] ld1_below_sqpos;

  generate
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin : g_snapshot
      assign ld0_below_sqpos[entry] = (ld0_sqpos[SQ_IDX_W-1:0] > entry);
      assign ld1_below_sqpos[entry] = (ld1_sqpos[SQ_IDX_W-1:0] > entry);
    end
  endgenerate

  assign alloc_lq_mask0 = (sq_head[SQ_IDX_W] == ld0_sqpos[SQ_IDX_W]) ?
      (sq_at_or_above_head & ld0_below_sqpos) : (sq_at_or_above_head | ld0_below_sqpos);
  assign alloc_lq_mask1 = (sq_head[SQ_IDX_W] == ld1_sqpos[SQ_IDX_W]) ?
      (sq_at_or_above_head & ld1_below_sqpos) : (sq_at_or_above_head | ld1_below_sqpos);

  // dispatch outputs
  assign dp_ready = dp_ready_q;
  assign dp_ld0_idx = lq_tail_idx;
  assign dp_ld1_idx = lq_tail_plus_one;
  assign dp_sq0_idx = sq_tail_idx;
  assign dp_sq1_idx = sq_tail_plus_one;

  // entry writes
  assign alloc_lq_we0 = ld0_take;
  assign alloc_lq_idx0 = lq_tail_idx;
  assign alloc_lq_rob0 = dp_ld0_rob;
  assign alloc_lq_op0 = dp_ld0_op;
  assign alloc_lq_pcidx0 = dp_ld0_pc[PC_HASH_LSB+:MDP_IDX_W] ^
      dp_ld0_pc[PC_HASH_LSB+MDP_IDX_W+:MDP_IDX_W];
  assign alloc_lq_sqpos0 = ld0_sqpos;

  assign alloc_lq_we1 = ld1_take;
  assign alloc_lq_idx1 = lq_tail_plus_one;
  assign alloc_lq_rob1 = dp_ld1_rob;
  assign alloc_lq_op1 = dp_ld1_op;
  assign alloc_lq_pcidx1 = dp_ld1_pc[PC_HASH_LSB+:MDP_IDX_W] ^
      dp_ld1_pc[PC_HASH_LSB+MDP_IDX_W+:MDP_IDX_W];
  assign alloc_lq_sqpos1 = ld1_sqpos;

  assign alloc_sq_we0 = sq0_take;
  assign alloc_sq_idx0 = sq_tail_idx;
  assign alloc_sq_rob0 = dp_sq0_rob;
  assign alloc_sq_op0 = dp_sq0_op;
  assign alloc_sq_pcidx0 = dp_sq0_pc[PC_HASH_LSB+:MDP_IDX_W] ^
      dp_sq0_pc[PC_HASH_LSB+MDP_IDX_W+:MDP_IDX_W];

  assign alloc_sq_we1 = sq1_take;
  assign alloc_sq_idx1 = sq_tail_plus_one;
  assign alloc_sq_rob1 = dp_sq1_rob;
  assign alloc_sq_op1 = dp_sq1_op;
  assign alloc_sq_pcidx1 = dp_sq1_pc[PC_HASH_LSB+:MDP_IDX_W] ^
      dp_sq1_pc[PC_HASH_LSB+MDP_IDX_W+:MDP_IDX_W];

  // only the hashed pc bits are used
  wire [4*(PC_W-2*MDP_IDX_W)-1:0] unused_pc_bits = {
    dp_ld0_pc[PC_W-1:PC_HASH_LSB+2*MDP_IDX_W],
    dp_ld0_pc[PC_HASH_LSB-1:0],
    dp_ld1_pc[PC_W-1:PC_HASH_LSB+2*MDP_IDX_W],
    dp_ld1_pc[PC_HASH_LSB-1:0],
    dp_sq0_pc[PC_W-1:PC_HASH_LSB+2*MDP_IDX_W],
    dp_sq0_pc[PC_HASH_LSB-1:0],
    dp_sq1_pc[PC_W-1:PC_HASH_LSB+2*MDP_IDX_W],
    dp_sq1_pc[PC_HASH_LSB-1:0]
  };

  // pointers
  assign alloc_lq_head = lq_head;
  assign alloc_lq_tail = lq_tail;
  assign alloc_sq_head = sq_head;
  assign alloc_sq_tail = sq_tail;

endmodule
