module lq_m15_equiv (
    clk,
    alloc_lq_we0,
    alloc_lq_idx0,
    alloc_lq_rob0,
    alloc_lq_op0,
    alloc_lq_sqpos0,
    alloc_lq_mask0,
    alloc_lq_we1,
    alloc_lq_idx1,
    alloc_lq_rob1,
    alloc_lq_op1,
    alloc_lq_sqpos1,
    alloc_lq_mask1,
    alloc_lq_commit,
    alloc_sq_commit,
    fl_valid,
    fl_rob,
    coh_valid,
    coh_line,
    coh_kind,
    lp0_s0_idx,
    lp0_s0_bounce,
    lp0_s1_valid,
    lp0_s1_search,
    lp0_s1_idx,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_split,
    lp0_s1_line2,
    lp0_s1_end2,
    lp0_s1_half,
    lp0_s2_wr,
    lp0_s2_idx,
    lp0_s2_fwd_valid,
    lp0_s2_fwd_sb,
    lp0_s2_fwd_rob,
    lp0_s2_line,
    lp0_s3_valid,
    lp0_s3_idx,
    lp0_s3_done,
    lp0_s3_wait,
    lp0_s3_wait_arg,
    lp1_s0_idx,
    lp1_s0_bounce,
    lp1_s1_valid,
    lp1_s1_search,
    lp1_s1_idx,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_split,
    lp1_s1_line2,
    lp1_s1_end2,
    lp1_s1_half,
    lp1_s2_wr,
    lp1_s2_idx,
    lp1_s2_fwd_valid,
    lp1_s2_fwd_sb,
    lp1_s2_fwd_rob,
    lp1_s2_line,
    lp1_s3_valid,
    lp1_s3_idx,
    lp1_s3_done,
    lp1_s3_wait,
    lp1_s3_wait_arg,
    rp_lp0_pick,
    rp_lp0_pick_idx,
    rp_lp1_pick,
    rp_lp1_pick_idx,
    sq_addr_ready,
    sq_a1_valid,
    sq_a1_idx,
    sq_a1_rob,
    sq_a1_line,
    sq_a1_start,
    sq_a1_end,
    sq_a1_split,
    sq_a1_line2,
    sq_a1_end2,
    rp_lp0_pick_oh,
    rp_lp1_pick_oh,
    at_acq_valid,
    at_acq_rob,
    lp0_s3_wait_known,
    lp1_s3_wait_known
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 4;
  parameter MDP_ENTRIES = 64;

  `include "chl_defs.vh"

  `include "lq_inputs.vh"

  // outputs of both copies
  wire [LQ_ENTRIES-1:0] gold_lq_kill;
  wire gold_coh_ready;
  wire [ROB_POS_W-1:0] gold_lq_lp0_rd_rob;
  wire [OP_W-1:0] gold_lq_lp0_rd_op;
  wire [SQ_ENTRIES-1:0] gold_lq_lp0_rd_mask;
  wire [SQ_PTR_W-1:0] gold_lq_lp0_rd_sqpos;
  wire [LINE_W-1:0] gold_lq_lp0_rd_line;
  wire [LINE_OFF_W-1:0] gold_lq_lp0_rd_start;
  wire [LINE_OFF_W-1:0] gold_lq_lp0_rd_end;
  wire gold_lq_lp0_rd_split;
  wire [LINE_W-1:0] gold_lq_lp0_rd_line2;
  wire [LINE_OFF_W-1:0] gold_lq_lp0_rd_end2;
  wire [ROB_POS_W-1:0] gold_lq_lp1_rd_rob;
  wire [OP_W-1:0] gold_lq_lp1_rd_op;
  wire [SQ_ENTRIES-1:0] gold_lq_lp1_rd_mask;
  wire [SQ_PTR_W-1:0] gold_lq_lp1_rd_sqpos;
  wire [LINE_W-1:0] gold_lq_lp1_rd_line;
  wire [LINE_OFF_W-1:0] gold_lq_lp1_rd_start;
  wire [LINE_OFF_W-1:0] gold_lq_lp1_rd_end;
  wire gold_lq_lp1_rd_split;
  wire [LINE_W-1:0] gold_lq_lp1_rd_line2;
  wire [LINE_OFF_W-1:0] gold_lq_lp1_rd_end2;
  wire [LQ_ENTRIES-1:0] gold_lq_waiting;
  wire [LQ_ENTRIES*WAIT_W-1:0] gold_lq_wait_kind;
  wire [LQ_ENTRIES*WAIT_ARG_W-1:0] gold_lq_wait_arg;
  wire [LQ_ENTRIES-1:0] gold_lq_link_mask;
  wire [LQ_ENTRIES-1:0] gold_lq_older_addr_known;
  wire [LQ_ENTRIES-1:0] gold_lq_sl_cand;
  wire [LQ_ENTRIES-1:0] gold_lq_ll_cand0;
  wire [LQ_ENTRIES-1:0] gold_lq_ll_cand1;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] gold_lq_rob;
  wire [LQ_ENTRIES-1:0] gold_lq_sl_late;
  wire [LQ_ENTRIES-1:0] gold_lq_acq_cand;
  wire [LQ_ENTRIES-1:0] mutant_lq_kill;
  wire mutant_coh_ready;
  wire [ROB_POS_W-1:0] mutant_lq_lp0_rd_rob;
  wire [OP_W-1:0] mutant_lq_lp0_rd_op;
  wire [SQ_ENTRIES-1:0] mutant_lq_lp0_rd_mask;
  wire [SQ_PTR_W-1:0] mutant_lq_lp0_rd_sqpos;
  wire [LINE_W-1:0] mutant_lq_lp0_rd_line;
  wire [LINE_OFF_W-1:0] mutant_lq_lp0_rd_start;
  wire [LINE_OFF_W-1:0] mutant_lq_lp0_rd_end;
  wire mutant_lq_lp0_rd_split;
  wire [LINE_W-1:0] mutant_lq_lp0_rd_line2;
  wire [LINE_OFF_W-1:0] mutant_lq_lp0_rd_end2;
  wire [ROB_POS_W-1:0] mutant_lq_lp1_rd_rob;
  wire [OP_W-1:0] mutant_lq_lp1_rd_op;
  wire [SQ_ENTRIES-1:0] mutant_lq_lp1_rd_mask;
  wire [SQ_PTR_W-1:0] mutant_lq_lp1_rd_sqpos;
  wire [LINE_W-1:0] mutant_lq_lp1_rd_line;
  wire [LINE_OFF_W-1:0] mutant_lq_lp1_rd_start;
  wire [LINE_OFF_W-1:0] mutant_lq_lp1_rd_end;
  wire mutant_lq_lp1_rd_split;
  wire [LINE_W-1:0] mutant_lq_lp1_rd_line2;
  wire [LINE_OFF_W-1:0] mutant_lq_lp1_rd_end2;
  wire [LQ_ENTRIES-1:0] mutant_lq_waiting;
  wire [LQ_ENTRIES*WAIT_W-1:0] mutant_lq_wait_kind;
  wire [LQ_ENTRIES*WAIT_ARG_W-1:0] mutant_lq_wait_arg;
  wire [LQ_ENTRIES-1:0] mutant_lq_link_mask;
  wire [LQ_ENTRIES-1:0] mutant_lq_older_addr_known;
  wire [LQ_ENTRIES-1:0] mutant_lq_sl_cand;
  wire [LQ_ENTRIES-1:0] mutant_lq_ll_cand0;
  wire [LQ_ENTRIES-1:0] mutant_lq_ll_cand1;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] mutant_lq_rob;
  wire [LQ_ENTRIES-1:0] mutant_lq_sl_late;
  wire [LQ_ENTRIES-1:0] mutant_lq_acq_cand;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_lq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_lq_we0       (alloc_lq_we0),
      .alloc_lq_idx0      (alloc_lq_idx0),
      .alloc_lq_rob0      (alloc_lq_rob0),
      .alloc_lq_op0       (alloc_lq_op0),
      .alloc_lq_sqpos0    (alloc_lq_sqpos0),
      .alloc_lq_mask0     (alloc_lq_mask0),
      .alloc_lq_we1       (alloc_lq_we1),
      .alloc_lq_idx1      (alloc_lq_idx1),
      .alloc_lq_rob1      (alloc_lq_rob1),
      .alloc_lq_op1       (alloc_lq_op1),
      .alloc_lq_sqpos1    (alloc_lq_sqpos1),
      .alloc_lq_mask1     (alloc_lq_mask1),
      .alloc_lq_commit    (alloc_lq_commit),
      .alloc_sq_commit    (alloc_sq_commit),
      .fl_valid           (fl_valid),
      .fl_rob             (fl_rob),
      .lq_kill            (gold_lq_kill),
      .coh_valid          (coh_valid),
      .coh_ready          (gold_coh_ready),
      .coh_line           (coh_line),
      .coh_kind           (coh_kind),
      .lp0_s0_idx         (lp0_s0_idx),
      .lq_lp0_rd_rob      (gold_lq_lp0_rd_rob),
      .lq_lp0_rd_op       (gold_lq_lp0_rd_op),
      .lq_lp0_rd_mask     (gold_lq_lp0_rd_mask),
      .lq_lp0_rd_sqpos    (gold_lq_lp0_rd_sqpos),
      .lq_lp0_rd_line     (gold_lq_lp0_rd_line),
      .lq_lp0_rd_start    (gold_lq_lp0_rd_start),
      .lq_lp0_rd_end      (gold_lq_lp0_rd_end),
      .lq_lp0_rd_split    (gold_lq_lp0_rd_split),
      .lq_lp0_rd_line2    (gold_lq_lp0_rd_line2),
      .lq_lp0_rd_end2     (gold_lq_lp0_rd_end2),
      .lp0_s0_bounce      (lp0_s0_bounce),
      .lp0_s1_valid       (lp0_s1_valid),
      .lp0_s1_search      (lp0_s1_search),
      .lp0_s1_idx         (lp0_s1_idx),
      .lp0_s1_line        (lp0_s1_line),
      .lp0_s1_start       (lp0_s1_start),
      .lp0_s1_end         (lp0_s1_end),
      .lp0_s1_split       (lp0_s1_split),
      .lp0_s1_line2       (lp0_s1_line2),
      .lp0_s1_end2        (lp0_s1_end2),
      .lp0_s1_half        (lp0_s1_half),
      .lp0_s2_wr          (lp0_s2_wr),
      .lp0_s2_idx         (lp0_s2_idx),
      .lp0_s2_fwd_valid   (lp0_s2_fwd_valid),
      .lp0_s2_fwd_sb      (lp0_s2_fwd_sb),
      .lp0_s2_fwd_rob     (lp0_s2_fwd_rob),
      .lp0_s2_line        (lp0_s2_line),
      .lp0_s3_valid       (lp0_s3_valid),
      .lp0_s3_idx         (lp0_s3_idx),
      .lp0_s3_done        (lp0_s3_done),
      .lp0_s3_wait        (lp0_s3_wait),
      .lp0_s3_wait_arg    (lp0_s3_wait_arg),
      .lp1_s0_idx         (lp1_s0_idx),
      .lq_lp1_rd_rob      (gold_lq_lp1_rd_rob),
      .lq_lp1_rd_op       (gold_lq_lp1_rd_op),
      .lq_lp1_rd_mask     (gold_lq_lp1_rd_mask),
      .lq_lp1_rd_sqpos    (gold_lq_lp1_rd_sqpos),
      .lq_lp1_rd_line     (gold_lq_lp1_rd_line),
      .lq_lp1_rd_start    (gold_lq_lp1_rd_start),
      .lq_lp1_rd_end      (gold_lq_lp1_rd_end),
      .lq_lp1_rd_split    (gold_lq_lp1_rd_split),
      .lq_lp1_rd_line2    (gold_lq_lp1_rd_line2),
      .lq_lp1_rd_end2     (gold_lq_lp1_rd_end2),
      .lp1_s0_bounce      (lp1_s0_bounce),
      .lp1_s1_valid       (lp1_s1_valid),
      .lp1_s1_search      (lp1_s1_search),
      .lp1_s1_idx         (lp1_s1_idx),
      .lp1_s1_line        (lp1_s1_line),
      .lp1_s1_start       (lp1_s1_start),
      .lp1_s1_end         (lp1_s1_end),
      .lp1_s1_split       (lp1_s1_split),
      .lp1_s1_line2       (lp1_s1_line2),
      .lp1_s1_end2        (lp1_s1_end2),
      .lp1_s1_half        (lp1_s1_half),
      .lp1_s2_wr          (lp1_s2_wr),
      .lp1_s2_idx         (lp1_s2_idx),
      .lp1_s2_fwd_valid   (lp1_s2_fwd_valid),
      .lp1_s2_fwd_sb      (lp1_s2_fwd_sb),
      .lp1_s2_fwd_rob     (lp1_s2_fwd_rob),
      .lp1_s2_line        (lp1_s2_line),
      .lp1_s3_valid       (lp1_s3_valid),
      .lp1_s3_idx         (lp1_s3_idx),
      .lp1_s3_done        (lp1_s3_done),
      .lp1_s3_wait        (lp1_s3_wait),
      .lp1_s3_wait_arg    (lp1_s3_wait_arg),
      .rp_lp0_pick        (rp_lp0_pick),
      .rp_lp0_pick_idx    (rp_lp0_pick_idx),
      .rp_lp1_pick        (rp_lp1_pick),
      .rp_lp1_pick_idx    (rp_lp1_pick_idx),
      .sq_addr_ready      (sq_addr_ready),
      .lq_waiting         (gold_lq_waiting),
      .lq_wait_kind       (gold_lq_wait_kind),
      .lq_wait_arg        (gold_lq_wait_arg),
      .lq_link_mask       (gold_lq_link_mask),
      .lq_older_addr_known(gold_lq_older_addr_known),
      .sq_a1_valid        (sq_a1_valid),
      .sq_a1_idx          (sq_a1_idx),
      .sq_a1_rob          (sq_a1_rob),
      .sq_a1_line         (sq_a1_line),
      .sq_a1_start        (sq_a1_start),
      .sq_a1_end          (sq_a1_end),
      .sq_a1_split        (sq_a1_split),
      .sq_a1_line2        (sq_a1_line2),
      .sq_a1_end2         (sq_a1_end2),
      .lq_sl_cand         (gold_lq_sl_cand),
      .lq_ll_cand0        (gold_lq_ll_cand0),
      .lq_ll_cand1        (gold_lq_ll_cand1),
      .lq_rob             (gold_lq_rob),
      .rp_lp0_pick_oh     (rp_lp0_pick_oh),
      .rp_lp1_pick_oh     (rp_lp1_pick_oh),
      .lq_sl_late         (gold_lq_sl_late),
      .at_acq_valid       (at_acq_valid),
      .at_acq_rob         (at_acq_rob),
      .lq_acq_cand        (gold_lq_acq_cand),
      .lp0_s3_wait_known  (lp0_s3_wait_known),
      .lp1_s3_wait_known  (lp1_s3_wait_known)
  );

  chl_lq_mutant #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_lq_we0       (alloc_lq_we0),
      .alloc_lq_idx0      (alloc_lq_idx0),
      .alloc_lq_rob0      (alloc_lq_rob0),
      .alloc_lq_op0       (alloc_lq_op0),
      .alloc_lq_sqpos0    (alloc_lq_sqpos0),
      .alloc_lq_mask0     (alloc_lq_mask0),
      .alloc_lq_we1       (alloc_lq_we1),
      .alloc_lq_idx1      (alloc_lq_idx1),
      .alloc_lq_rob1      (alloc_lq_rob1),
      .alloc_lq_op1       (alloc_lq_op1),
      .alloc_lq_sqpos1    (alloc_lq_sqpos1),
      .alloc_lq_mask1     (alloc_lq_mask1),
      .alloc_lq_commit    (alloc_lq_commit),
      .alloc_sq_commit    (alloc_sq_commit),
      .fl_valid           (fl_valid),
      .fl_rob             (fl_rob),
      .lq_kill            (mutant_lq_kill),
      .coh_valid          (coh_valid),
      .coh_ready          (mutant_coh_ready),
      .coh_line           (coh_line),
      .coh_kind           (coh_kind),
      .lp0_s0_idx         (lp0_s0_idx),
      .lq_lp0_rd_rob      (mutant_lq_lp0_rd_rob),
      .lq_lp0_rd_op       (mutant_lq_lp0_rd_op),
      .lq_lp0_rd_mask     (mutant_lq_lp0_rd_mask),
      .lq_lp0_rd_sqpos    (mutant_lq_lp0_rd_sqpos),
      .lq_lp0_rd_line     (mutant_lq_lp0_rd_line),
      .lq_lp0_rd_start    (mutant_lq_lp0_rd_start),
      .lq_lp0_rd_end      (mutant_lq_lp0_rd_end),
      .lq_lp0_rd_split    (mutant_lq_lp0_rd_split),
      .lq_lp0_rd_line2    (mutant_lq_lp0_rd_line2),
      .lq_lp0_rd_end2     (mutant_lq_lp0_rd_end2),
      .lp0_s0_bounce      (lp0_s0_bounce),
      .lp0_s1_valid       (lp0_s1_valid),
      .lp0_s1_search      (lp0_s1_search),
      .lp0_s1_idx         (lp0_s1_idx),
      .lp0_s1_line        (lp0_s1_line),
      .lp0_s1_start       (lp0_s1_start),
      .lp0_s1_end         (lp0_s1_end),
      .lp0_s1_split       (lp0_s1_split),
      .lp0_s1_line2       (lp0_s1_line2),
      .lp0_s1_end2        (lp0_s1_end2),
      .lp0_s1_half        (lp0_s1_half),
      .lp0_s2_wr          (lp0_s2_wr),
      .lp0_s2_idx         (lp0_s2_idx),
      .lp0_s2_fwd_valid   (lp0_s2_fwd_valid),
      .lp0_s2_fwd_sb      (lp0_s2_fwd_sb),
      .lp0_s2_fwd_rob     (lp0_s2_fwd_rob),
      .lp0_s2_line        (lp0_s2_line),
      .lp0_s3_valid       (lp0_s3_valid),
      .lp0_s3_idx         (lp0_s3_idx),
      .lp0_s3_done        (lp0_s3_done),
      .lp0_s3_wait        (lp0_s3_wait),
      .lp0_s3_wait_arg    (lp0_s3_wait_arg),
      .lp1_s0_idx         (lp1_s0_idx),
      .lq_lp1_rd_rob      (mutant_lq_lp1_rd_rob),
      .lq_lp1_rd_op       (mutant_lq_lp1_rd_op),
      .lq_lp1_rd_mask     (mutant_lq_lp1_rd_mask),
      .lq_lp1_rd_sqpos    (mutant_lq_lp1_rd_sqpos),
      .lq_lp1_rd_line     (mutant_lq_lp1_rd_line),
      .lq_lp1_rd_start    (mutant_lq_lp1_rd_start),
      .lq_lp1_rd_end      (mutant_lq_lp1_rd_end),
      .lq_lp1_rd_split    (mutant_lq_lp1_rd_split),
      .lq_lp1_rd_line2    (mutant_lq_lp1_rd_line2),
      .lq_lp1_rd_end2     (mutant_lq_lp1_rd_end2),
      .lp1_s0_bounce      (lp1_s0_bounce),
      .lp1_s1_valid       (lp1_s1_valid),
      .lp1_s1_search      (lp1_s1_search),
      .lp1_s1_idx         (lp1_s1_idx),
      .lp1_s1_line        (lp1_s1_line),
      .lp1_s1_start       (lp1_s1_start),
      .lp1_s1_end         (lp1_s1_end),
      .lp1_s1_split       (lp1_s1_split),
      .lp1_s1_line2       (lp1_s1_line2),
      .lp1_s1_end2        (lp1_s1_end2),
      .lp1_s1_half        (lp1_s1_half),
      .lp1_s2_wr          (lp1_s2_wr),
      .lp1_s2_idx         (lp1_s2_idx),
      .lp1_s2_fwd_valid   (lp1_s2_fwd_valid),
      .lp1_s2_fwd_sb      (lp1_s2_fwd_sb),
      .lp1_s2_fwd_rob     (lp1_s2_fwd_rob),
      .lp1_s2_line        (lp1_s2_line),
      .lp1_s3_valid       (lp1_s3_valid),
      .lp1_s3_idx         (lp1_s3_idx),
      .lp1_s3_done        (lp1_s3_done),
      .lp1_s3_wait        (lp1_s3_wait),
      .lp1_s3_wait_arg    (lp1_s3_wait_arg),
      .rp_lp0_pick        (rp_lp0_pick),
      .rp_lp0_pick_idx    (rp_lp0_pick_idx),
      .rp_lp1_pick        (rp_lp1_pick),
      .rp_lp1_pick_idx    (rp_lp1_pick_idx),
      .sq_addr_ready      (sq_addr_ready),
      .lq_waiting         (mutant_lq_waiting),
      .lq_wait_kind       (mutant_lq_wait_kind),
      .lq_wait_arg        (mutant_lq_wait_arg),
      .lq_link_mask       (mutant_lq_link_mask),
      .lq_older_addr_known(mutant_lq_older_addr_known),
      .sq_a1_valid        (sq_a1_valid),
      .sq_a1_idx          (sq_a1_idx),
      .sq_a1_rob          (sq_a1_rob),
      .sq_a1_line         (sq_a1_line),
      .sq_a1_start        (sq_a1_start),
      .sq_a1_end          (sq_a1_end),
      .sq_a1_split        (sq_a1_split),
      .sq_a1_line2        (sq_a1_line2),
      .sq_a1_end2         (sq_a1_end2),
      .lq_sl_cand         (mutant_lq_sl_cand),
      .lq_ll_cand0        (mutant_lq_ll_cand0),
      .lq_ll_cand1        (mutant_lq_ll_cand1),
      .lq_rob             (mutant_lq_rob),
      .rp_lp0_pick_oh     (rp_lp0_pick_oh),
      .rp_lp1_pick_oh     (rp_lp1_pick_oh),
      .lq_sl_late         (mutant_lq_sl_late),
      .at_acq_valid       (at_acq_valid),
      .at_acq_rob         (at_acq_rob),
      .lq_acq_cand        (mutant_lq_acq_cand),
      .lp0_s3_wait_known  (lp0_s3_wait_known),
      .lp1_s3_wait_known  (lp1_s3_wait_known)
  );

  // both copies power up alike in the registers that have no reset
  always @(*) begin
    if (init) begin
      assume (gold.lq_store_rob_a2 == mutant.lq_store_rob_a2);
      assume (gold.lq_store_rob_a3 == mutant.lq_store_rob_a3);
      assume (gold.lq_acq_rob == mutant.lq_acq_rob);
      assume (gold.lq_coh_line == mutant.lq_coh_line);
      assume (gold.lq_lp0_s2_rob == mutant.lq_lp0_s2_rob);
      assume (gold.lq_lp1_s2_rob == mutant.lq_lp1_s2_rob);
    end
  end

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_power_up
      always @(*) begin
        if (init) begin
          assume (gold.g_entry[e].rob == mutant.g_entry[e].rob);
          assume (gold.g_entry[e].op == mutant.g_entry[e].op);
          assume (gold.g_entry[e].sqpos == mutant.g_entry[e].sqpos);
          assume (gold.g_entry[e].line == mutant.g_entry[e].line);
          assume (gold.g_entry[e].start == mutant.g_entry[e].start);
          assume (gold.g_entry[e].last == mutant.g_entry[e].last);
          assume (gold.g_entry[e].line2 == mutant.g_entry[e].line2);
          assume (gold.g_entry[e].last2 == mutant.g_entry[e].last2);
          assume (gold.g_entry[e].fwd_sb == mutant.g_entry[e].fwd_sb);
          assume (gold.g_entry[e].fwd_rob == mutant.g_entry[e].fwd_rob);
        end
      end
    end
  endgenerate

  // every port but the argument and the link bit agrees
  always @(*) begin
    if (!init) begin
      assert (gold_lq_kill == mutant_lq_kill);
      assert (gold_coh_ready == mutant_coh_ready);
      assert (gold_lq_lp0_rd_rob == mutant_lq_lp0_rd_rob);
      assert (gold_lq_lp0_rd_op == mutant_lq_lp0_rd_op);
      assert (gold_lq_lp0_rd_mask == mutant_lq_lp0_rd_mask);
      assert (gold_lq_lp0_rd_sqpos == mutant_lq_lp0_rd_sqpos);
      assert (gold_lq_lp0_rd_line == mutant_lq_lp0_rd_line);
      assert (gold_lq_lp0_rd_start == mutant_lq_lp0_rd_start);
      assert (gold_lq_lp0_rd_end == mutant_lq_lp0_rd_end);
      assert (gold_lq_lp0_rd_split == mutant_lq_lp0_rd_split);
      assert (gold_lq_lp0_rd_line2 == mutant_lq_lp0_rd_line2);
      assert (gold_lq_lp0_rd_end2 == mutant_lq_lp0_rd_end2);
      assert (gold_lq_lp1_rd_rob == mutant_lq_lp1_rd_rob);
      assert (gold_lq_lp1_rd_op == mutant_lq_lp1_rd_op);
      assert (gold_lq_lp1_rd_mask == mutant_lq_lp1_rd_mask);
      assert (gold_lq_lp1_rd_sqpos == mutant_lq_lp1_rd_sqpos);
      assert (gold_lq_lp1_rd_line == mutant_lq_lp1_rd_line);
      assert (gold_lq_lp1_rd_start == mutant_lq_lp1_rd_start);
      assert (gold_lq_lp1_rd_end == mutant_lq_lp1_rd_end);
      assert (gold_lq_lp1_rd_split == mutant_lq_lp1_rd_split);
      assert (gold_lq_lp1_rd_line2 == mutant_lq_lp1_rd_line2);
      assert (gold_lq_lp1_rd_end2 == mutant_lq_lp1_rd_end2);
      assert (gold_lq_waiting == mutant_lq_waiting);
      assert (gold_lq_wait_kind == mutant_lq_wait_kind);
      assert (gold_lq_older_addr_known == mutant_lq_older_addr_known);
      assert (gold_lq_sl_cand == mutant_lq_sl_cand);
      assert (gold_lq_ll_cand0 == mutant_lq_ll_cand0);
      assert (gold_lq_ll_cand1 == mutant_lq_ll_cand1);
      assert (gold_lq_rob == mutant_lq_rob);
      assert (gold_lq_sl_late == mutant_lq_sl_late);
      assert (gold_lq_acq_cand == mutant_lq_acq_cand);
    end
  end

  // the argument and the link bit agree while the entry waits on a condition that reads them
  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_argument
      wire [WAIT_W-1:0] kind = gold_lq_wait_kind[e*WAIT_W+:WAIT_W];
      wire [WAIT_ARG_W-1:0] gold_arg = gold_lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W];
      wire [WAIT_ARG_W-1:0] mutant_arg = mutant_lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W];
      wire gold_link = gold_lq_link_mask[e];
      wire mutant_link = mutant_lq_link_mask[e];

      always @(*) begin
        if (!init) begin
          if (gold_lq_waiting[e] && kind != WAIT_NONE) begin
            assert (gold_arg == mutant_arg);
            assert (gold_link == mutant_link);
          end

          // helpers
          assert (gold.g_entry[e].valid == mutant.g_entry[e].valid);
          assert (gold.g_entry[e].state == mutant.g_entry[e].state);
          assert (gold.g_entry[e].passed_s1 == mutant.g_entry[e].passed_s1);
          assert (gold.g_entry[e].searched == mutant.g_entry[e].searched);
          assert (gold.g_entry[e].split_recent == mutant.g_entry[e].split_recent);
          assert (gold.g_entry[e].marked == mutant.g_entry[e].marked);
          assert (gold.g_entry[e].split == mutant.g_entry[e].split);
          assert (gold.g_entry[e].fwd_valid == mutant.g_entry[e].fwd_valid);
          assert (gold.g_entry[e].wait_kind == mutant.g_entry[e].wait_kind);
          assert (gold.g_entry[e].mask == mutant.g_entry[e].mask);
          assert (gold.g_entry[e].rob == mutant.g_entry[e].rob);
          assert (gold.g_entry[e].op == mutant.g_entry[e].op);
          assert (gold.g_entry[e].sqpos == mutant.g_entry[e].sqpos);
          assert (gold.g_entry[e].line == mutant.g_entry[e].line);
          assert (gold.g_entry[e].start == mutant.g_entry[e].start);
          assert (gold.g_entry[e].last == mutant.g_entry[e].last);
          assert (gold.g_entry[e].line2 == mutant.g_entry[e].line2);
          assert (gold.g_entry[e].last2 == mutant.g_entry[e].last2);
          assert (gold.g_entry[e].fwd_sb == mutant.g_entry[e].fwd_sb);
          assert (gold.g_entry[e].fwd_rob == mutant.g_entry[e].fwd_rob);
          if (gold_arg == mutant_arg) assert (gold_link == mutant_link);

          cover (gold_lq_waiting[e] && kind == WAIT_DATA && gold_link);
          cover (gold_lq_waiting[e] && kind == WAIT_NONE && gold_arg != mutant_arg);
        end
      end
    end
  endgenerate

  // helpers
  always @(*) begin
    if (!init) begin
      assert (gold.lq_hit_a2 == mutant.lq_hit_a2);
      assert (gold.lq_late_a2 == mutant.lq_late_a2);
      assert (gold.lq_late_a3 == mutant.lq_late_a3);
      assert (gold.lq_ll_cand0 == mutant.lq_ll_cand0);
      assert (gold.lq_ll_cand1 == mutant.lq_ll_cand1);
      assert (gold.lq_coh_seen == mutant.lq_coh_seen);
      assert (gold.lq_acq_seen == mutant.lq_acq_seen);
      assert (gold.lq_pick0_s0 == mutant.lq_pick0_s0);
      assert (gold.lq_pick0_idx_s0 == mutant.lq_pick0_idx_s0);
      assert (gold.lq_pick1_s0 == mutant.lq_pick1_s0);
      assert (gold.lq_pick1_idx_s0 == mutant.lq_pick1_idx_s0);
      assert (gold.coh_ready == mutant.coh_ready);
      assert (gold.lq_store_rob_a2 == mutant.lq_store_rob_a2);
      assert (gold.lq_store_rob_a3 == mutant.lq_store_rob_a3);
      assert (gold.lq_acq_rob == mutant.lq_acq_rob);
      assert (gold.lq_coh_line == mutant.lq_coh_line);
      assert (gold.lq_lp0_s2_rob == mutant.lq_lp0_s2_rob);
      assert (gold.lq_lp1_s2_rob == mutant.lq_lp1_s2_rob);
    end
  end

  // the copies differ at these two ports
  always @(*) begin
    if (!init) begin
      cover (gold_lq_wait_arg != mutant_lq_wait_arg);
      cover (gold_lq_link_mask != mutant_lq_link_mask);
    end
  end

endmodule
