  `include "lq_inputs.vh"

  wire [LQ_ENTRIES-1:0] lq_kill;
  wire coh_ready;
  wire [ROB_POS_W-1:0] lq_lp0_rd_rob;
  wire [OP_W-1:0] lq_lp0_rd_op;
  wire [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  wire [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  wire [LINE_W-1:0] lq_lp0_rd_line;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_start;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_end;
  wire lq_lp0_rd_split;
  wire [LINE_W-1:0] lq_lp0_rd_line2;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_end2;
  wire [ROB_POS_W-1:0] lq_lp1_rd_rob;
  wire [OP_W-1:0] lq_lp1_rd_op;
  wire [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  wire [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  wire [LINE_W-1:0] lq_lp1_rd_line;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_start;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_end;
  wire lq_lp1_rd_split;
  wire [LINE_W-1:0] lq_lp1_rd_line2;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_end2;
  wire [LQ_ENTRIES-1:0] lq_waiting;
  wire [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  wire [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  wire [LQ_ENTRIES-1:0] lq_link_mask;
  wire [LQ_ENTRIES-1:0] lq_older_addr_known;
  wire [LQ_ENTRIES-1:0] lq_sl_cand;
  wire [LQ_ENTRIES-1:0] lq_ll_cand0;
  wire [LQ_ENTRIES-1:0] lq_ll_cand1;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  wire [LQ_ENTRIES-1:0] lq_sl_late;
  wire [LQ_ENTRIES-1:0] lq_acq_cand;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_lq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) dut (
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
      .lq_kill            (lq_kill),
      .coh_valid          (coh_valid),
      .coh_ready          (coh_ready),
      .coh_line           (coh_line),
      .coh_kind           (coh_kind),
      .lp0_s0_idx         (lp0_s0_idx),
      .lq_lp0_rd_rob      (lq_lp0_rd_rob),
      .lq_lp0_rd_op       (lq_lp0_rd_op),
      .lq_lp0_rd_mask     (lq_lp0_rd_mask),
      .lq_lp0_rd_sqpos    (lq_lp0_rd_sqpos),
      .lq_lp0_rd_line     (lq_lp0_rd_line),
      .lq_lp0_rd_start    (lq_lp0_rd_start),
      .lq_lp0_rd_end      (lq_lp0_rd_end),
      .lq_lp0_rd_split    (lq_lp0_rd_split),
      .lq_lp0_rd_line2    (lq_lp0_rd_line2),
      .lq_lp0_rd_end2     (lq_lp0_rd_end2),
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
      .lq_lp1_rd_rob      (lq_lp1_rd_rob),
      .lq_lp1_rd_op       (lq_lp1_rd_op),
      .lq_lp1_rd_mask     (lq_lp1_rd_mask),
      .lq_lp1_rd_sqpos    (lq_lp1_rd_sqpos),
      .lq_lp1_rd_line     (lq_lp1_rd_line),
      .lq_lp1_rd_start    (lq_lp1_rd_start),
      .lq_lp1_rd_end      (lq_lp1_rd_end),
      .lq_lp1_rd_split    (lq_lp1_rd_split),
      .lq_lp1_rd_line2    (lq_lp1_rd_line2),
      .lq_lp1_rd_end2     (lq_lp1_rd_end2),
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
      .lq_waiting         (lq_waiting),
      .lq_wait_kind       (lq_wait_kind),
      .lq_wait_arg        (lq_wait_arg),
      .lq_link_mask       (lq_link_mask),
      .lq_older_addr_known(lq_older_addr_known),
      .sq_a1_valid        (sq_a1_valid),
      .sq_a1_idx          (sq_a1_idx),
      .sq_a1_rob          (sq_a1_rob),
      .sq_a1_line         (sq_a1_line),
      .sq_a1_start        (sq_a1_start),
      .sq_a1_end          (sq_a1_end),
      .sq_a1_split        (sq_a1_split),
      .sq_a1_line2        (sq_a1_line2),
      .sq_a1_end2         (sq_a1_end2),
      .lq_sl_cand         (lq_sl_cand),
      .lq_ll_cand0        (lq_ll_cand0),
      .lq_ll_cand1        (lq_ll_cand1),
      .lq_rob             (lq_rob),
      .rp_lp0_pick_oh     (rp_lp0_pick_oh),
      .rp_lp1_pick_oh     (rp_lp1_pick_oh),
      .lq_sl_late         (lq_sl_late),
      .at_acq_valid       (at_acq_valid),
      .at_acq_rob         (at_acq_rob),
      .lq_acq_cand        (lq_acq_cand),
      .lp0_s3_wait_known  (lp0_s3_wait_known),
      .lp1_s3_wait_known  (lp1_s3_wait_known)
  );
