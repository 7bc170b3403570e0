module chl_alloc_chk (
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
  input dp_valid;
  input dp_ready;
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
  input [LQ_IDX_W-1:0] dp_ld0_idx;
  input [LQ_IDX_W-1:0] dp_ld1_idx;
  input [SQ_IDX_W-1:0] dp_sq0_idx;
  input [SQ_IDX_W-1:0] dp_sq1_idx;
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input fl_valid;
  input [LQ_ENTRIES-1:0] lq_kill;
  input [SQ_ENTRIES-1:0] sq_kill;
  input alloc_lq_we0;
  input [LQ_IDX_W-1:0] alloc_lq_idx0;
  input [ROB_POS_W-1:0] alloc_lq_rob0;
  input [OP_W-1:0] alloc_lq_op0;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  input [SQ_ENTRIES-1:0] alloc_lq_mask0;
  input alloc_lq_we1;
  input [LQ_IDX_W-1:0] alloc_lq_idx1;
  input [ROB_POS_W-1:0] alloc_lq_rob1;
  input [OP_W-1:0] alloc_lq_op1;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  input [SQ_ENTRIES-1:0] alloc_lq_mask1;
  input alloc_sq_we0;
  input [SQ_IDX_W-1:0] alloc_sq_idx0;
  input [ROB_POS_W-1:0] alloc_sq_rob0;
  input [OP_W-1:0] alloc_sq_op0;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  input alloc_sq_we1;
  input [SQ_IDX_W-1:0] alloc_sq_idx1;
  input [ROB_POS_W-1:0] alloc_sq_rob1;
  input [OP_W-1:0] alloc_sq_op1;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx1;
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [LQ_PTR_W-1:0] alloc_lq_tail;
  input [SQ_PTR_W-1:0] alloc_sq_head;
  input [SQ_PTR_W-1:0] alloc_sq_tail;
  input [LQ_ENTRIES-1:0] alloc_lq_commit;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;

  // pointers as positions 0 .. 2N-1 in the order of allocation
  function automatic int position(input int index, input bit wrap, input int entries);
    return wrap ? index + entries : index;
  endfunction

  function automatic int distance(input int from, input int to, input int entries);
    return (to - from + 2 * entries) % (2 * entries);
  endfunction

  function automatic bit older(input logic [ROB_POS_W-1:0] a, input logic [ROB_POS_W-1:0] b);
    return (a[ROB_IDX_W] == b[ROB_IDX_W]) ? (a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0]) :
        (a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0]);
  endfunction

  int lq_head_pos, lq_tail_pos, sq_head_pos, sq_tail_pos;
  int lq_used, sq_used;

  always_comb begin
    lq_head_pos = position(int'(alloc_lq_head[LQ_IDX_W-1:0]), alloc_lq_head[LQ_IDX_W], LQ_ENTRIES);
    lq_tail_pos = position(int'(alloc_lq_tail[LQ_IDX_W-1:0]), alloc_lq_tail[LQ_IDX_W], LQ_ENTRIES);
    sq_head_pos = position(int'(alloc_sq_head[SQ_IDX_W-1:0]), alloc_sq_head[SQ_IDX_W], SQ_ENTRIES);
    sq_tail_pos = position(int'(alloc_sq_tail[SQ_IDX_W-1:0]), alloc_sq_tail[SQ_IDX_W], SQ_ENTRIES);
    lq_used = distance(lq_head_pos, lq_tail_pos, LQ_ENTRIES);
    sq_used = distance(sq_head_pos, sq_tail_pos, SQ_ENTRIES);
  end

  // group counts
  logic alloc_fire;
  int ld_taken, sq_taken, lq_retire, sq_retire;

  always_comb begin
    alloc_fire = dp_valid && dp_ready && !fl_valid;
    ld_taken   = int'(alloc_lq_we0) + int'(alloc_lq_we1);
    sq_taken   = int'(alloc_sq_we0) + int'(alloc_sq_we1);
    lq_retire  = sb_cm_fire ? int'(cm_ld_cnt) : 0;
    sq_retire  = sb_cm_fire ? int'(cm_sq_cnt) : 0;
  end

  // own sq position and snapshot range of each load
  int ld0_sqpos_expected, ld1_sqpos_expected;
  int ld0_sqpos_pos, ld1_sqpos_pos;
  logic [SQ_ENTRIES-1:0] ld0_window, ld1_window;

  function automatic logic [SQ_ENTRIES-1:0] window(input int from_pos, input int to_pos);
    logic [SQ_ENTRIES-1:0] result = '0;
    int count = distance(from_pos, to_pos, SQ_ENTRIES);
    for (int step = 0; step < count && step < SQ_ENTRIES; step++) begin
      result[(from_pos+step)%SQ_ENTRIES] = 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    ld0_sqpos_expected = (sq_tail_pos + int'(dp_sq0_valid && older(dp_sq0_rob, dp_ld0_rob)) +
                          int'(dp_sq1_valid && older(dp_sq1_rob, dp_ld0_rob))) % (2 * SQ_ENTRIES);
    ld1_sqpos_expected = (sq_tail_pos + int'(dp_sq0_valid && older(dp_sq0_rob, dp_ld1_rob)) +
                          int'(dp_sq1_valid && older(dp_sq1_rob, dp_ld1_rob))) % (2 * SQ_ENTRIES);
    ld0_sqpos_pos =
        position(int'(alloc_lq_sqpos0[SQ_IDX_W-1:0]), alloc_lq_sqpos0[SQ_IDX_W], SQ_ENTRIES);
    ld1_sqpos_pos =
        position(int'(alloc_lq_sqpos1[SQ_IDX_W-1:0]), alloc_lq_sqpos1[SQ_IDX_W], SQ_ENTRIES);
    ld0_window = window(sq_head_pos, ld0_sqpos_pos);
    ld1_window = window(sq_head_pos, ld1_sqpos_pos);
  end

  // expected tails after a flush and the shape of the kill vectors
  int lq_flush_tail_pos, sq_flush_tail_pos;
  logic lq_kill_suffix, sq_kill_suffix;

  always_comb begin
    logic seen;
    int   entry;

    lq_flush_tail_pos = lq_tail_pos;
    lq_kill_suffix = 1'b1;
    seen = 1'b0;
    for (int step = LQ_ENTRIES - 1; step >= 0; step--) begin
      entry = (lq_head_pos + step) % LQ_ENTRIES;
      if (step >= lq_used) begin
        if (lq_kill[entry]) lq_kill_suffix = 1'b0;
      end else if (lq_kill[entry]) begin
        if (seen) lq_kill_suffix = 1'b0;
        lq_flush_tail_pos = (lq_head_pos + step) % (2 * LQ_ENTRIES);
      end else begin
        seen = 1'b1;
      end
    end

    sq_flush_tail_pos = sq_tail_pos;
    sq_kill_suffix = 1'b1;
    seen = 1'b0;
    for (int step = SQ_ENTRIES - 1; step >= 0; step--) begin
      entry = (sq_head_pos + step) % SQ_ENTRIES;
      if (step >= sq_used) begin
        if (sq_kill[entry]) sq_kill_suffix = 1'b0;
      end else if (sq_kill[entry]) begin
        if (seen) sq_kill_suffix = 1'b0;
        sq_flush_tail_pos = (sq_head_pos + step) % (2 * SQ_ENTRIES);
      end else begin
        seen = 1'b1;
      end
    end
  end

  // sq entries retired in the previous cycle are not free yet
  int sq_retired_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sq_retired_last <= 0;
    else sq_retired_last <= $countones(alloc_sq_commit);
  end

  // reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dp_ready)
  else $error("alloc: dp_ready high in reset");

  // pointer ranges
  a_lq_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_head[LQ_IDX_W-1:0] < LQ_ENTRIES)
  else $error("alloc: LQ head index %0d out of range", $sampled(alloc_lq_head[LQ_IDX_W-1:0]));

  a_lq_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_tail[LQ_IDX_W-1:0] < LQ_ENTRIES)
  else $error("alloc: LQ tail index %0d out of range", $sampled(alloc_lq_tail[LQ_IDX_W-1:0]));

  a_sq_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_sq_head[SQ_IDX_W-1:0] < SQ_ENTRIES)
  else $error("alloc: SQ head index %0d out of range", $sampled(alloc_sq_head[SQ_IDX_W-1:0]));

  a_sq_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_sq_tail[SQ_IDX_W-1:0] < SQ_ENTRIES)
  else $error("alloc: SQ tail index %0d out of range", $sampled(alloc_sq_tail[SQ_IDX_W-1:0]));

  a_dp_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ld0_idx < LQ_ENTRIES && dp_ld1_idx < LQ_ENTRIES &&
      dp_sq0_idx < SQ_ENTRIES && dp_sq1_idx < SQ_ENTRIES)
  else $error("alloc: dispatch index out of range");

  a_dp_idx_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ld0_idx == alloc_lq_tail[LQ_IDX_W-1:0] &&
      int'(dp_ld1_idx) == (lq_tail_pos + 1) % LQ_ENTRIES &&
      dp_sq0_idx == alloc_sq_tail[SQ_IDX_W-1:0] &&
      int'(dp_sq1_idx) == (sq_tail_pos + 1) % SQ_ENTRIES)
  else $error("alloc: dispatch indices do not follow the tails");

  // occupancy
  a_lq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) lq_used <= LQ_ENTRIES)
  else
    $error(
        "alloc: LQ head %0d and tail %0d imply more than %0d entries",
        $sampled(
            lq_head_pos
        ),
        $sampled(
            lq_tail_pos
        ),
        LQ_ENTRIES
    );

  a_sq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) sq_used <= SQ_ENTRIES)
  else
    $error(
        "alloc: SQ head %0d and tail %0d imply more than %0d entries",
        $sampled(
            sq_head_pos
        ),
        $sampled(
            sq_tail_pos
        ),
        SQ_ENTRIES
    );

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ready |-> lq_used <= LQ_ENTRIES - 2 && sq_used + sq_retired_last <= SQ_ENTRIES - 2)
  else
    $error(
        "alloc: dp_ready with LQ %0d used, SQ %0d used and %0d retiring",
        $sampled(
            lq_used
        ),
        $sampled(
            sq_used
        ),
        $sampled(
            sq_retired_last
        )
    );

  // dispatch rules
  a_no_dispatch_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(dp_valid && fl_valid))
  else $error("alloc: dp_valid high in a flush cycle");

  a_ld1_with_ld0 :
  assert property (@(posedge clk) disable iff (!rst_n) dp_valid && dp_ld1_valid |-> dp_ld0_valid)
  else $error("alloc: load slot 1 offered without slot 0");

  a_sq1_with_sq0 :
  assert property (@(posedge clk) disable iff (!rst_n) dp_valid && dp_sq1_valid |-> dp_sq0_valid)
  else $error("alloc: SQ slot 1 offered without slot 0");

  // allocation
  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we0 || alloc_lq_we1 || alloc_sq_we0 || alloc_sq_we1 |-> alloc_fire)
  else $error("alloc: entry written without dp_valid, dp_ready and no flush");

  a_write_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> alloc_lq_we0 == dp_ld0_valid && alloc_lq_we1 == dp_ld1_valid &&
      alloc_sq_we0 == dp_sq0_valid && alloc_sq_we1 == dp_sq1_valid)
  else $error("alloc: slot write enables do not match the dispatch group");

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_idx0 == dp_ld0_idx && alloc_lq_idx1 == dp_ld1_idx &&
      alloc_sq_idx0 == dp_sq0_idx && alloc_sq_idx1 == dp_sq1_idx)
  else $error("alloc: write index differs from the dispatch index");

  a_lq0_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we0 |-> alloc_lq_rob0 == dp_ld0_rob && alloc_lq_op0 == dp_ld0_op &&
      alloc_lq_pcidx0 == (dp_ld0_pc[1+:MDP_IDX_W] ^ dp_ld0_pc[1+MDP_IDX_W+:MDP_IDX_W]))
  else $error("alloc: load slot 0 write payload differs from the dispatch slot");

  a_lq1_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we1 |-> alloc_lq_rob1 == dp_ld1_rob && alloc_lq_op1 == dp_ld1_op &&
      alloc_lq_pcidx1 == (dp_ld1_pc[1+:MDP_IDX_W] ^ dp_ld1_pc[1+MDP_IDX_W+:MDP_IDX_W]))
  else $error("alloc: load slot 1 write payload differs from the dispatch slot");

  a_sq0_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we0 |-> alloc_sq_rob0 == dp_sq0_rob && alloc_sq_op0 == dp_sq0_op &&
      alloc_sq_pcidx0 == (dp_sq0_pc[1+:MDP_IDX_W] ^ dp_sq0_pc[1+MDP_IDX_W+:MDP_IDX_W]))
  else $error("alloc: SQ slot 0 write payload differs from the dispatch slot");

  a_sq1_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we1 |-> alloc_sq_rob1 == dp_sq1_rob && alloc_sq_op1 == dp_sq1_op &&
      alloc_sq_pcidx1 == (dp_sq1_pc[1+:MDP_IDX_W] ^ dp_sq1_pc[1+MDP_IDX_W+:MDP_IDX_W]))
  else $error("alloc: SQ slot 1 write payload differs from the dispatch slot");

  a_lq_tail_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_valid |=> lq_tail_pos == ($past(
      lq_tail_pos
  ) + $past(
      ld_taken
  )) % (2 * LQ_ENTRIES))
  else $error("alloc: LQ tail did not advance by the loads written");

  a_sq_tail_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_valid |=> sq_tail_pos == ($past(
      sq_tail_pos
  ) + $past(
      sq_taken
  )) % (2 * SQ_ENTRIES))
  else $error("alloc: SQ tail did not advance by the SQ ops written");

  // load snapshot
  a_ld0_sqpos :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we0 |-> ld0_sqpos_pos == ld0_sqpos_expected)
  else
    $error(
        "alloc: load 0 SQ position %0d, expected %0d",
        $sampled(
            ld0_sqpos_pos
        ),
        $sampled(
            ld0_sqpos_expected
        )
    );

  a_ld1_sqpos :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we1 |-> ld1_sqpos_pos == ld1_sqpos_expected)
  else
    $error(
        "alloc: load 1 SQ position %0d, expected %0d",
        $sampled(
            ld1_sqpos_pos
        ),
        $sampled(
            ld1_sqpos_expected
        )
    );

  a_ld0_mask_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we0 |-> (alloc_lq_mask0 & ~ld0_window) == '0)
  else
    $error(
        "alloc: load 0 mask %h names entries outside [SQ head, own position)",
        $sampled(
            alloc_lq_mask0
        )
    );

  a_ld1_mask_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we1 |-> (alloc_lq_mask1 & ~ld1_window) == '0)
  else
    $error(
        "alloc: load 1 mask %h names entries outside [SQ head, own position)",
        $sampled(
            alloc_lq_mask1
        )
    );

  a_ld0_mask_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we0 |-> alloc_lq_mask0 == ld0_window)
  else
    $error(
        "alloc: load 0 mask %h, expected %h",
        $sampled(
            alloc_lq_mask0
        ),
        $sampled(
            ld0_window
        )
    );

  a_ld1_mask_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we1 |-> alloc_lq_mask1 == ld1_window)
  else
    $error(
        "alloc: load 1 mask %h, expected %h",
        $sampled(
            alloc_lq_mask1
        ),
        $sampled(
            ld1_window
        )
    );

  // commit
  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_cm_fire |-> cm_ld_cnt <= 2 && cm_sq_cnt <= 2 &&
      int'(cm_ld_cnt) <= lq_used && int'(cm_sq_cnt) <= sq_used)
  else
    $error(
        "alloc: commit of %0d loads and %0d SQ ops with %0d and %0d in the queues",
        $sampled(
            cm_ld_cnt
        ),
        $sampled(
            cm_sq_cnt
        ),
        $sampled(
            lq_used
        ),
        $sampled(
            sq_used
        )
    );

  a_lq_commit_vector :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_lq_commit
  ) == lq_retire && (lq_retire == 0 || alloc_lq_commit[lq_head_pos%LQ_ENTRIES]) &&
      (lq_retire < 2 || alloc_lq_commit[(lq_head_pos+1)%LQ_ENTRIES]))
  else
    $error(
        "alloc: LQ commit vector %h does not name the %0d head entries",
        $sampled(
            alloc_lq_commit
        ),
        $sampled(
            lq_retire
        )
    );

  a_sq_commit_vector :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_sq_commit
  ) == sq_retire && (sq_retire == 0 || alloc_sq_commit[sq_head_pos%SQ_ENTRIES]) &&
      (sq_retire < 2 || alloc_sq_commit[(sq_head_pos+1)%SQ_ENTRIES]))
  else
    $error(
        "alloc: SQ commit vector %h does not name the %0d head entries",
        $sampled(
            alloc_sq_commit
        ),
        $sampled(
            sq_retire
        )
    );

  a_lq_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> lq_head_pos == ($past(
      lq_head_pos
  ) + $past(
      lq_retire
  )) % (2 * LQ_ENTRIES))
  else $error("alloc: LQ head did not advance by the loads committed");

  a_sq_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> sq_head_pos == ($past(
      sq_head_pos
  ) + $past(
      sq_retire
  )) % (2 * SQ_ENTRIES))
  else $error("alloc: SQ head did not advance by the SQ ops committed");

  // flush
  a_lq_kill_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> lq_kill_suffix)
  else $error("alloc: LQ kill vector %h is not the young end of the queue", $sampled(lq_kill));

  a_sq_kill_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> sq_kill_suffix)
  else $error("alloc: SQ kill vector %h is not the young end of the queue", $sampled(sq_kill));

  a_no_commit_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid |-> (alloc_lq_commit & lq_kill) == '0 && (alloc_sq_commit & sq_kill) == '0)
  else $error("alloc: an entry is committed and killed in one cycle");

  a_lq_flush_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |=> lq_tail_pos == $past(
      lq_flush_tail_pos
  ))
  else
    $error(
        "alloc: LQ tail %0d after flush, expected %0d",
        $sampled(
            lq_tail_pos
        ),
        $past(
            lq_flush_tail_pos
        )
    );

  a_sq_flush_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |=> sq_tail_pos == $past(
      sq_flush_tail_pos
  ))
  else
    $error(
        "alloc: SQ tail %0d after flush, expected %0d",
        $sampled(
            sq_tail_pos
        ),
        $past(
            sq_flush_tail_pos
        )
    );


  // queue state and snapshot masks, as the LQ and SQ keep them
  logic [LQ_ENTRIES-1:0] live_lq;
  logic [SQ_ENTRIES-1:0] live_sq;
  logic [SQ_ENTRIES-1:0] retired_sq;
  logic [ROB_POS_W-1:0] live_lq_rob[LQ_ENTRIES];
  logic [ROB_POS_W-1:0] live_sq_rob[SQ_ENTRIES];
  logic [SQ_ENTRIES-1:0] live_mask[LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] lq_kill_now;
  logic [SQ_ENTRIES-1:0] sq_kill_now;

  assign lq_kill_now = fl_valid ? lq_kill : '0;
  assign sq_kill_now = fl_valid ? sq_kill : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_lq <= '0;
      live_sq <= '0;
      retired_sq <= '0;
    end else begin
      live_lq <= (live_lq & ~alloc_lq_commit & ~lq_kill_now) |
          (alloc_lq_we0 ? LQ_ENTRIES'(1) << alloc_lq_idx0 : '0) |
          (alloc_lq_we1 ? LQ_ENTRIES'(1) << alloc_lq_idx1 : '0);
      live_sq <= (live_sq & ~alloc_sq_commit & ~sq_kill_now) |
          (alloc_sq_we0 ? SQ_ENTRIES'(1) << alloc_sq_idx0 : '0) |
          (alloc_sq_we1 ? SQ_ENTRIES'(1) << alloc_sq_idx1 : '0);
      retired_sq <= alloc_sq_commit;
    end
  end

  // a commit clears its column, also in a row written in the same cycle
  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (alloc_lq_we0 && int'(alloc_lq_idx0) == i) begin
        live_lq_rob[i] <= dp_ld0_rob;
        live_mask[i]   <= alloc_lq_mask0 & ~alloc_sq_commit;
      end else if (alloc_lq_we1 && int'(alloc_lq_idx1) == i) begin
        live_lq_rob[i] <= dp_ld1_rob;
        live_mask[i]   <= alloc_lq_mask1 & ~alloc_sq_commit;
      end else begin
        live_mask[i] <= live_mask[i] & ~alloc_sq_commit;
      end
    end
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      if (alloc_sq_we0 && int'(alloc_sq_idx0) == i) live_sq_rob[i] <= dp_sq0_rob;
      else if (alloc_sq_we1 && int'(alloc_sq_idx1) == i) live_sq_rob[i] <= dp_sq1_rob;
    end
  end

  function automatic logic [LQ_ENTRIES-1:0] lq_window(input int from_pos, input int to_pos);
    logic [LQ_ENTRIES-1:0] result = '0;
    int count = distance(from_pos, to_pos, LQ_ENTRIES);
    for (int step = 0; step < count && step < LQ_ENTRIES; step++) begin
      result[(from_pos+step)%LQ_ENTRIES] = 1'b1;
    end
    return result;
  endfunction

  // mask rows of live loads against the live SQ ops older than each load
  logic mask_names_younger;
  logic mask_misses_older;
  always_comb begin
    logic [SQ_ENTRIES-1:0] older_ops;
    older_ops = '0;
    mask_names_younger = 1'b0;
    mask_misses_older  = 1'b0;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (live_lq[i]) begin
        for (int k = 0; k < SQ_ENTRIES; k++)
        older_ops[k] = live_sq[k] && older(live_sq_rob[k], live_lq_rob[i]);
        if ((live_mask[i] & ~older_ops) != '0) mask_names_younger = 1'b1;
        if ((older_ops & ~live_mask[i]) != '0) mask_misses_older = 1'b1;
      end
    end
  end

  wire flush_all = fl_valid && (live_lq & ~alloc_lq_commit & ~lq_kill_now) == '0 &&
      (live_sq & ~alloc_sq_commit & ~sq_kill_now) == '0;

  a_lq0_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_we0 |-> !live_lq[alloc_lq_idx0])
  else $error("alloc: load slot 0 writes LQ entry %0d while it is valid", $sampled(alloc_lq_idx0));

  a_lq1_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_lq_we1 |-> !live_lq[alloc_lq_idx1] && alloc_lq_idx1 != alloc_lq_idx0)
  else $error("alloc: load slot 1 writes LQ entry %0d while it is valid", $sampled(alloc_lq_idx1));

  a_sq0_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we0 |-> !live_sq[alloc_sq_idx0] && !retired_sq[alloc_sq_idx0])
  else $error("alloc: SQ slot 0 writes entry %0d while it is valid or just retired",
              $sampled(alloc_sq_idx0));

  a_sq1_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we1 |-> !live_sq[alloc_sq_idx1] && !retired_sq[alloc_sq_idx1] &&
      alloc_sq_idx1 != alloc_sq_idx0)
  else $error("alloc: SQ slot 1 writes entry %0d while it is valid or just retired",
              $sampled(alloc_sq_idx1));

  a_lq_valid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_lq == lq_window(lq_head_pos, lq_tail_pos))
  else $error("alloc: valid LQ entries %h differ from head %0d to tail %0d", $sampled(live_lq),
              $sampled(lq_head_pos), $sampled(lq_tail_pos));

  a_sq_valid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_sq == window(sq_head_pos, sq_tail_pos))
  else $error("alloc: valid SQ entries %h differ from head %0d to tail %0d", $sampled(live_sq),
              $sampled(sq_head_pos), $sampled(sq_tail_pos));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_all |=> alloc_lq_head == alloc_lq_tail && alloc_sq_head == alloc_sq_tail)
  else $error("alloc: a queue is not empty after a flush of every entry");

  a_mask_older :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_names_younger)
  else $error("alloc: a live load's mask names an SQ entry that is not a live older op");

  a_mask_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_misses_older)
  else $error("alloc: a live load's mask misses a live older SQ op");

  c_flush_all :
  cover property (@(posedge clk) disable iff (!rst_n) flush_all && live_lq != '0 && live_sq != '0);

  c_alloc_in_commit :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_lq_we0 && alloc_sq_commit != '0);

endmodule

bind chl_alloc chl_alloc_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_alloc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_valid       (dp_valid),
    .dp_ready       (dp_ready),
    .dp_ld0_valid   (dp_ld0_valid),
    .dp_ld0_rob     (dp_ld0_rob),
    .dp_ld0_pc      (dp_ld0_pc),
    .dp_ld0_op      (dp_ld0_op),
    .dp_ld1_valid   (dp_ld1_valid),
    .dp_ld1_rob     (dp_ld1_rob),
    .dp_ld1_pc      (dp_ld1_pc),
    .dp_ld1_op      (dp_ld1_op),
    .dp_sq0_valid   (dp_sq0_valid),
    .dp_sq0_rob     (dp_sq0_rob),
    .dp_sq0_pc      (dp_sq0_pc),
    .dp_sq0_op      (dp_sq0_op),
    .dp_sq1_valid   (dp_sq1_valid),
    .dp_sq1_rob     (dp_sq1_rob),
    .dp_sq1_pc      (dp_sq1_pc),
    .dp_sq1_op      (dp_sq1_op),
    .dp_ld0_idx     (dp_ld0_idx),
    .dp_ld1_idx     (dp_ld1_idx),
    .dp_sq0_idx     (dp_sq0_idx),
    .dp_sq1_idx     (dp_sq1_idx),
    .sb_cm_fire     (sb_cm_fire),
    .cm_ld_cnt      (cm_ld_cnt),
    .cm_sq_cnt      (cm_sq_cnt),
    .fl_valid       (fl_valid),
    .lq_kill        (lq_kill),
    .sq_kill        (sq_kill),
    .alloc_lq_we0   (alloc_lq_we0),
    .alloc_lq_idx0  (alloc_lq_idx0),
    .alloc_lq_rob0  (alloc_lq_rob0),
    .alloc_lq_op0   (alloc_lq_op0),
    .alloc_lq_pcidx0(alloc_lq_pcidx0),
    .alloc_lq_sqpos0(alloc_lq_sqpos0),
    .alloc_lq_mask0 (alloc_lq_mask0),
    .alloc_lq_we1   (alloc_lq_we1),
    .alloc_lq_idx1  (alloc_lq_idx1),
    .alloc_lq_rob1  (alloc_lq_rob1),
    .alloc_lq_op1   (alloc_lq_op1),
    .alloc_lq_pcidx1(alloc_lq_pcidx1),
    .alloc_lq_sqpos1(alloc_lq_sqpos1),
    .alloc_lq_mask1 (alloc_lq_mask1),
    .alloc_sq_we0   (alloc_sq_we0),
    .alloc_sq_idx0  (alloc_sq_idx0),
    .alloc_sq_rob0  (alloc_sq_rob0),
    .alloc_sq_op0   (alloc_sq_op0),
    .alloc_sq_pcidx0(alloc_sq_pcidx0),
    .alloc_sq_we1   (alloc_sq_we1),
    .alloc_sq_idx1  (alloc_sq_idx1),
    .alloc_sq_rob1  (alloc_sq_rob1),
    .alloc_sq_op1   (alloc_sq_op1),
    .alloc_sq_pcidx1(alloc_sq_pcidx1),
    .alloc_lq_head  (alloc_lq_head),
    .alloc_lq_tail  (alloc_lq_tail),
    .alloc_sq_head  (alloc_sq_head),
    .alloc_sq_tail  (alloc_sq_tail),
    .alloc_lq_commit(alloc_lq_commit),
    .alloc_sq_commit(alloc_sq_commit)
);
