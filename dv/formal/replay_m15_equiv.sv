module replay_m15_equiv (
    clk,
    alloc_lq_head,
    lq_waiting,
    lq_wait_kind,
    gold_lq_wait_arg,
    mutant_lq_wait_arg,
    gold_lq_link_mask,
    mutant_lq_link_mask,
    lq_older_addr_known,
    lq_sl_cand,
    lq_ll_cand0,
    lq_ll_cand1,
    lq_rob,
    sq_addr_ready,
    sq_data_ready,
    sq_sd_fire,
    sd_idx,
    fill_valid,
    fill_tag,
    sb_valid,
    fl_valid,
    fl_rob,
    lq_kill,
    lq_sl_late,
    lq_acq_cand,
    sq_a1_idx
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 4;
  parameter MDP_ENTRIES = 64;

  `include "chl_defs.vh"

  input clk;
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] gold_lq_wait_arg;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] mutant_lq_wait_arg;
  input [LQ_ENTRIES-1:0] gold_lq_link_mask;
  input [LQ_ENTRIES-1:0] mutant_lq_link_mask;
  input [LQ_ENTRIES-1:0] lq_older_addr_known;
  input [LQ_ENTRIES-1:0] lq_sl_cand;
  input [LQ_ENTRIES-1:0] lq_ll_cand0;
  input [LQ_ENTRIES-1:0] lq_ll_cand1;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] sq_data_ready;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  input [SB_ENTRIES-1:0] sb_valid;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input [LQ_ENTRIES-1:0] lq_kill;
  input [LQ_ENTRIES-1:0] lq_sl_late;
  input [LQ_ENTRIES-1:0] lq_acq_cand;
  input [SQ_IDX_W-1:0] sq_a1_idx;

  // outputs of both copies
  wire gold_rp_lp0_pick;
  wire [LQ_IDX_W-1:0] gold_rp_lp0_pick_idx;
  wire gold_rp_lp1_pick;
  wire [LQ_IDX_W-1:0] gold_rp_lp1_pick_idx;
  wire gold_rp_lp0_s0_valid;
  wire [LQ_IDX_W-1:0] gold_rp_lp0_s0_idx;
  wire gold_rp_lp1_s0_valid;
  wire [LQ_IDX_W-1:0] gold_rp_lp1_s0_idx;
  wire gold_fr_valid;
  wire [ROB_POS_W-1:0] gold_fr_rob;
  wire [FLUSH_CAUSE_W-1:0] gold_fr_cause;
  wire gold_rp_ev_flush_store_load;
  wire gold_rp_ev_flush_order;
  wire [LQ_ENTRIES-1:0] gold_rp_lp0_pick_oh;
  wire [LQ_ENTRIES-1:0] gold_rp_lp1_pick_oh;
  wire gold_rp_train_valid;
  wire [LQ_IDX_W-1:0] gold_rp_train_lq_idx;
  wire [SQ_IDX_W-1:0] gold_rp_train_sq_idx;
  wire mutant_rp_lp0_pick;
  wire [LQ_IDX_W-1:0] mutant_rp_lp0_pick_idx;
  wire mutant_rp_lp1_pick;
  wire [LQ_IDX_W-1:0] mutant_rp_lp1_pick_idx;
  wire mutant_rp_lp0_s0_valid;
  wire [LQ_IDX_W-1:0] mutant_rp_lp0_s0_idx;
  wire mutant_rp_lp1_s0_valid;
  wire [LQ_IDX_W-1:0] mutant_rp_lp1_s0_idx;
  wire mutant_fr_valid;
  wire [ROB_POS_W-1:0] mutant_fr_rob;
  wire [FLUSH_CAUSE_W-1:0] mutant_fr_cause;
  wire mutant_rp_ev_flush_store_load;
  wire mutant_rp_ev_flush_order;
  wire [LQ_ENTRIES-1:0] mutant_rp_lp0_pick_oh;
  wire [LQ_ENTRIES-1:0] mutant_rp_lp1_pick_oh;
  wire mutant_rp_train_valid;
  wire [LQ_IDX_W-1:0] mutant_rp_train_lq_idx;
  wire [SQ_IDX_W-1:0] mutant_rp_train_sq_idx;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_replay #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) gold (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_lq_head         (alloc_lq_head),
      .lq_waiting            (lq_waiting),
      .lq_wait_kind          (lq_wait_kind),
      .lq_wait_arg           (gold_lq_wait_arg),
      .lq_link_mask          (gold_lq_link_mask),
      .lq_older_addr_known   (lq_older_addr_known),
      .lq_sl_cand            (lq_sl_cand),
      .lq_ll_cand0           (lq_ll_cand0),
      .lq_ll_cand1           (lq_ll_cand1),
      .lq_rob                (lq_rob),
      .sq_addr_ready         (sq_addr_ready),
      .sq_data_ready         (sq_data_ready),
      .sq_sd_fire            (sq_sd_fire),
      .sd_idx                (sd_idx),
      .fill_valid            (fill_valid),
      .fill_tag              (fill_tag),
      .sb_valid              (sb_valid),
      .fl_valid              (fl_valid),
      .fl_rob                (fl_rob),
      .rp_lp0_pick           (gold_rp_lp0_pick),
      .rp_lp0_pick_idx       (gold_rp_lp0_pick_idx),
      .rp_lp1_pick           (gold_rp_lp1_pick),
      .rp_lp1_pick_idx       (gold_rp_lp1_pick_idx),
      .rp_lp0_s0_valid       (gold_rp_lp0_s0_valid),
      .rp_lp0_s0_idx         (gold_rp_lp0_s0_idx),
      .rp_lp1_s0_valid       (gold_rp_lp1_s0_valid),
      .rp_lp1_s0_idx         (gold_rp_lp1_s0_idx),
      .fr_valid              (gold_fr_valid),
      .fr_rob                (gold_fr_rob),
      .fr_cause              (gold_fr_cause),
      .rp_ev_flush_store_load(gold_rp_ev_flush_store_load),
      .rp_ev_flush_order     (gold_rp_ev_flush_order),
      .rp_lp0_pick_oh        (gold_rp_lp0_pick_oh),
      .rp_lp1_pick_oh        (gold_rp_lp1_pick_oh),
      .lq_kill               (lq_kill),
      .lq_sl_late            (lq_sl_late),
      .lq_acq_cand           (lq_acq_cand),
      .sq_a1_idx             (sq_a1_idx),
      .rp_train_valid        (gold_rp_train_valid),
      .rp_train_lq_idx       (gold_rp_train_lq_idx),
      .rp_train_sq_idx       (gold_rp_train_sq_idx)
  );

  chl_replay #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_lq_head         (alloc_lq_head),
      .lq_waiting            (lq_waiting),
      .lq_wait_kind          (lq_wait_kind),
      .lq_wait_arg           (mutant_lq_wait_arg),
      .lq_link_mask          (mutant_lq_link_mask),
      .lq_older_addr_known   (lq_older_addr_known),
      .lq_sl_cand            (lq_sl_cand),
      .lq_ll_cand0           (lq_ll_cand0),
      .lq_ll_cand1           (lq_ll_cand1),
      .lq_rob                (lq_rob),
      .sq_addr_ready         (sq_addr_ready),
      .sq_data_ready         (sq_data_ready),
      .sq_sd_fire            (sq_sd_fire),
      .sd_idx                (sd_idx),
      .fill_valid            (fill_valid),
      .fill_tag              (fill_tag),
      .sb_valid              (sb_valid),
      .fl_valid              (fl_valid),
      .fl_rob                (fl_rob),
      .rp_lp0_pick           (mutant_rp_lp0_pick),
      .rp_lp0_pick_idx       (mutant_rp_lp0_pick_idx),
      .rp_lp1_pick           (mutant_rp_lp1_pick),
      .rp_lp1_pick_idx       (mutant_rp_lp1_pick_idx),
      .rp_lp0_s0_valid       (mutant_rp_lp0_s0_valid),
      .rp_lp0_s0_idx         (mutant_rp_lp0_s0_idx),
      .rp_lp1_s0_valid       (mutant_rp_lp1_s0_valid),
      .rp_lp1_s0_idx         (mutant_rp_lp1_s0_idx),
      .fr_valid              (mutant_fr_valid),
      .fr_rob                (mutant_fr_rob),
      .fr_cause              (mutant_fr_cause),
      .rp_ev_flush_store_load(mutant_rp_ev_flush_store_load),
      .rp_ev_flush_order     (mutant_rp_ev_flush_order),
      .rp_lp0_pick_oh        (mutant_rp_lp0_pick_oh),
      .rp_lp1_pick_oh        (mutant_rp_lp1_pick_oh),
      .lq_kill               (lq_kill),
      .lq_sl_late            (lq_sl_late),
      .lq_acq_cand           (lq_acq_cand),
      .sq_a1_idx             (sq_a1_idx),
      .rp_train_valid        (mutant_rp_train_valid),
      .rp_train_lq_idx       (mutant_rp_train_lq_idx),
      .rp_train_sq_idx       (mutant_rp_train_sq_idx)
  );

  // the two lq copies differ in the argument and the link bit only where no wait reads them
  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_argument
      always @(*) begin
        if (lq_waiting[e] && lq_wait_kind[e*WAIT_W+:WAIT_W] != WAIT_NONE) begin
          assume (gold_lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W] == mutant_lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W]);
          assume (gold_lq_link_mask[e] == mutant_lq_link_mask[e]);
        end
      end
    end
  endgenerate

  // both copies power up alike in the registers that have no reset
  always @(*) begin
    if (init) begin
      assume (gold.rp_store_idx_a2 == mutant.rp_store_idx_a2);
      assume (gold.rp_store_idx_a3 == mutant.rp_store_idx_a3);
    end
  end

  // every port agrees
  always @(*) begin
    if (!init) begin
      assert (gold_rp_lp0_pick == mutant_rp_lp0_pick);
      assert (gold_rp_lp0_pick_idx == mutant_rp_lp0_pick_idx);
      assert (gold_rp_lp1_pick == mutant_rp_lp1_pick);
      assert (gold_rp_lp1_pick_idx == mutant_rp_lp1_pick_idx);
      assert (gold_rp_lp0_s0_valid == mutant_rp_lp0_s0_valid);
      assert (gold_rp_lp0_s0_idx == mutant_rp_lp0_s0_idx);
      assert (gold_rp_lp1_s0_valid == mutant_rp_lp1_s0_valid);
      assert (gold_rp_lp1_s0_idx == mutant_rp_lp1_s0_idx);
      assert (gold_fr_valid == mutant_fr_valid);
      assert (gold_fr_rob == mutant_fr_rob);
      assert (gold_fr_cause == mutant_fr_cause);
      assert (gold_rp_ev_flush_store_load == mutant_rp_ev_flush_store_load);
      assert (gold_rp_ev_flush_order == mutant_rp_ev_flush_order);
      assert (gold_rp_lp0_pick_oh == mutant_rp_lp0_pick_oh);
      assert (gold_rp_lp1_pick_oh == mutant_rp_lp1_pick_oh);
      assert (gold_rp_train_valid == mutant_rp_train_valid);
      assert (gold_rp_train_lq_idx == mutant_rp_train_lq_idx);
      assert (gold_rp_train_sq_idx == mutant_rp_train_sq_idx);

      // helpers
      assert (gold.rp_filled == mutant.rp_filled);
      assert (gold.rp_lp0_s0_valid == mutant.rp_lp0_s0_valid);
      assert (gold.rp_lp0_s0_idx == mutant.rp_lp0_s0_idx);
      assert (gold.rp_lp1_s0_valid == mutant.rp_lp1_s0_valid);
      assert (gold.rp_lp1_s0_idx == mutant.rp_lp1_s0_idx);
      assert (gold.fr_valid == mutant.fr_valid);
      assert (gold.fr_rob == mutant.fr_rob);
      assert (gold.fr_cause == mutant.fr_cause);
      assert (gold.rp_ev_flush_store_load == mutant.rp_ev_flush_store_load);
      assert (gold.rp_ev_flush_order == mutant.rp_ev_flush_order);
      assert (gold.rp_train_valid == mutant.rp_train_valid);
      assert (gold.rp_train_lq_idx == mutant.rp_train_lq_idx);
      assert (gold.rp_train_sq_idx == mutant.rp_train_sq_idx);
      assert (gold.rp_store_idx_a2 == mutant.rp_store_idx_a2);
      assert (gold.rp_store_idx_a3 == mutant.rp_store_idx_a3);
    end
  end

endmodule
