module chl_replay (
    clk,
    rst_n,
    alloc_lq_head,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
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
    rp_lp0_pick,
    rp_lp0_pick_idx,
    rp_lp1_pick,
    rp_lp1_pick_idx,
    rp_lp0_s0_valid,
    rp_lp0_s0_idx,
    rp_lp1_s0_valid,
    rp_lp1_s0_idx,
    fr_valid,
    fr_rob,
    fr_cause,
    rp_ev_flush_store_load,
    rp_ev_flush_order,
    rp_lp0_pick_oh,
    rp_lp1_pick_oh,
    lq_kill,
    lq_sl_late,
    lq_acq_cand,
    sq_a1_idx,
    rp_train_valid,
    rp_train_lq_idx,
    rp_train_sq_idx
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // wait state
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_link_mask;
  input [LQ_ENTRIES-1:0] lq_older_addr_known;

  // ordering candidates
  input [LQ_ENTRIES-1:0] lq_sl_cand;
  input [LQ_ENTRIES-1:0] lq_ll_cand0;
  input [LQ_ENTRIES-1:0] lq_ll_cand1;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;

  // wake-up sources
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] sq_data_ready;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  input [SB_ENTRIES-1:0] sb_valid;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;

  // reissue
  output rp_lp0_pick;
  output [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  output rp_lp1_pick;
  output [LQ_IDX_W-1:0] rp_lp1_pick_idx;
  output rp_lp0_s0_valid;
  output [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  output rp_lp1_s0_valid;
  output [LQ_IDX_W-1:0] rp_lp1_s0_idx;

  // flush request
  output fr_valid;
  output [ROB_POS_W-1:0] fr_rob;
  output [FLUSH_CAUSE_W-1:0] fr_cause;
  output rp_ev_flush_store_load;
  output rp_ev_flush_order;

  // one-hot picks for the lq state
  output [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  output [LQ_ENTRIES-1:0] rp_lp1_pick_oh;

  // late and acquire candidates, kill vector
  input [LQ_ENTRIES-1:0] lq_kill;
  input [LQ_ENTRIES-1:0] lq_sl_late;
  input [LQ_ENTRIES-1:0] lq_acq_cand;

  // predictor training
  input [SQ_IDX_W-1:0] sq_a1_idx;
  output rp_train_valid;
  output [LQ_IDX_W-1:0] rp_train_lq_idx;
  output [SQ_IDX_W-1:0] rp_train_sq_idx;

  `include "chl_age.vh"

  reg rp_lp0_s0_valid;
  reg [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  reg rp_lp1_s0_valid;
  reg [LQ_IDX_W-1:0] rp_lp1_s0_idx;
  reg fr_valid;
  reg [ROB_POS_W-1:0] fr_rob;
  reg [FLUSH_CAUSE_W-1:0] fr_cause;
  reg rp_ev_flush_store_load;
  reg rp_ev_flush_order;
  reg rp_train_valid;
  reg [LQ_IDX_W-1:0] rp_train_lq_idx;
  reg [SQ_IDX_W-1:0] rp_train_sq_idx;

  // readiness per entry
  wire [LQ_ENTRIES-1:0] rp_ready;
  wire [LQ_ENTRIES-1:0] rp_fill_match;

  // a fill is an event and at most two loads are picked a cycle, so a fill wake-up is held
  // until the entry leaves the wait state, or a third load woken by the same fill would hang
  reg [LQ_ENTRIES-1:0] rp_filled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_filled <= {LQ_ENTRIES{1'b0}};
    end else begin
      rp_filled <= lq_waiting & (rp_filled | rp_fill_match);
    end
  end

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      wire [WAIT_W-1:0] kind = lq_wait_kind[e*WAIT_W+:WAIT_W];
      wire [WAIT_ARG_W-1:0] arg = lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W];
      wire [SQ_IDX_W-1:0] store = arg[SQ_IDX_W-1:0];
      wire [SB_IDX_W-1:0] buffer = arg[SB_IDX_W-1:0];
      wire [MSHR_TAG_W-1:0] tag = arg[MSHR_TAG_W-1:0];
      wire unlinked = ~lq_link_mask[e];
      reg met;

      // store data and fills arriving this cycle are compared per entry, which keeps the index
      // decode and its wide mux off the pick path
      wire data_ready = sq_data_ready[store] | (sq_sd_fire & (sd_idx == store));
      wire fill_arrival = fill_valid & (fill_tag == tag);

      assign rp_fill_match[e] = ((kind == WAIT_FILL) & fill_arrival) |
                                ((kind == WAIT_ANY_FILL) & fill_valid);

      always @(*) begin
        case (kind)
          WAIT_DATA: met = data_ready | unlinked;
          WAIT_COMMIT: met = unlinked;
          WAIT_DRAIN: met = ~sb_valid[buffer];
          WAIT_ADDR: met = lq_older_addr_known[e];
          WAIT_FILL: met = rp_fill_match[e] | rp_filled[e];
          WAIT_ANY_FILL: met = rp_fill_match[e] | rp_filled[e];
          WAIT_PRED: met = sq_addr_ready[store] | unlinked;
          default: met = 1'b1;
        endcase
      end

      assign rp_ready[e] = lq_waiting[e] & met;
    end
  endgenerate

  // two oldest ready loads from the lq head
  wire [LQ_ENTRIES-1:0] rp_request = rp_ready & {LQ_ENTRIES{~fl_valid}};
  wire unused_head_wrap = alloc_lq_head[LQ_IDX_W];

  chl_pick_oldest #(
      .N    (LQ_ENTRIES),
      .IDX_W(LQ_IDX_W)
  ) u_pick (
      .req         (rp_request),
      .head        (alloc_lq_head[LQ_IDX_W-1:0]),
      .first_valid (rp_lp0_pick),
      .first_oh    (rp_lp0_pick_oh),
      .first_idx   (rp_lp0_pick_idx),
      .second_valid(rp_lp1_pick),
      .second_oh   (rp_lp1_pick_oh),
      .second_idx  (rp_lp1_pick_idx)
  );

  // s0 of the reissue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_lp0_s0_valid <= 1'b0;
      rp_lp0_s0_idx   <= {LQ_IDX_W{1'b0}};
      rp_lp1_s0_valid <= 1'b0;
      rp_lp1_s0_idx   <= {LQ_IDX_W{1'b0}};
    end else begin
      rp_lp0_s0_valid <= rp_lp0_pick;
      rp_lp0_s0_idx   <= rp_lp0_pick_idx;
      rp_lp1_s0_valid <= rp_lp1_pick;
      rp_lp1_s0_idx   <= rp_lp1_pick_idx;
    end
  end

  // oldest ordering violation
  wire [LQ_ENTRIES-1:0] rp_ll_cand = lq_ll_cand0 | lq_ll_cand1;
  wire [LQ_ENTRIES-1:0] rp_order_req = lq_sl_cand | rp_ll_cand | lq_acq_cand;
  wire unused_order_valid;
  wire [LQ_ENTRIES-1:0] rp_order_oh;
  wire [LQ_IDX_W-1:0] rp_order_idx;
  wire unused_order_second_valid;
  wire [LQ_ENTRIES-1:0] unused_order_second_oh;
  wire [LQ_IDX_W-1:0] unused_order_second_idx;
  reg [ROB_POS_W-1:0] rp_order_rob;

  chl_pick_oldest #(
      .N    (LQ_ENTRIES),
      .IDX_W(LQ_IDX_W)
  ) u_order_pick (
      .req         (rp_order_req),
      .head        (alloc_lq_head[LQ_IDX_W-1:0]),
      .first_valid (unused_order_valid),
      .first_oh    (rp_order_oh),
      .first_idx   (rp_order_idx),
      .second_valid(unused_order_second_valid),
      .second_oh   (unused_order_second_oh),
      .second_idx  (unused_order_second_idx)
  );

  integer entry;

  always @(*) begin
    rp_order_rob = {ROB_POS_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rp_order_rob = rp_order_rob | ({ROB_POS_W{rp_order_oh[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
    end
  end

  // the age compares against the held request are made for every entry beside the pick, so that
  // the picked position only feeds the fr_rob data and never a compare on the way to fr_valid
  wire rp_held = fr_valid & ~(fl_valid & ~rob_older(fr_rob, fl_rob));
  wire [LQ_ENTRIES-1:0] rp_older_than_held;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_held
      assign rp_older_than_held[e] = rob_older(lq_rob[e*ROB_POS_W+:ROB_POS_W], fr_rob);
    end
  endgenerate

  // a candidate killed by this cycle's flush is dropped, and every younger one dies with it
  wire [LQ_ENTRIES-1:0] rp_takes_over = ~lq_kill & ({LQ_ENTRIES{~rp_held}} | rp_older_than_held);
  wire rp_raise = |(rp_order_oh & rp_takes_over);
  wire rp_order_store = |(rp_order_oh & lq_sl_cand);
  wire rp_order_ll = |(rp_order_oh & rp_ll_cand);
  wire rp_order_late = |(rp_order_oh & lq_sl_late);
  wire [FLUSH_CAUSE_W-1:0] rp_order_cause = rp_order_store ? FLUSH_STORE_LOAD :
      rp_order_ll ? FLUSH_LOAD_LOAD : FLUSH_ACQUIRE;

  // flush request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid <= 1'b0;
      fr_rob <= {ROB_POS_W{1'b0}};
      fr_cause <= FLUSH_STORE_LOAD;
      rp_ev_flush_store_load <= 1'b0;
      rp_ev_flush_order <= 1'b0;
    end else begin
      fr_valid <= rp_held | rp_raise;
      if (rp_raise) begin
        fr_rob   <= rp_order_rob;
        fr_cause <= rp_order_cause;
      end
      rp_ev_flush_store_load <= rp_raise & rp_order_store;
      rp_ev_flush_order <= rp_raise & ~rp_order_store;
    end
  end

  // store of the a2 and a3 candidates
  reg [SQ_IDX_W-1:0] rp_store_idx_a2;
  reg [SQ_IDX_W-1:0] rp_store_idx_a3;

  always @(posedge clk) begin
    rp_store_idx_a2 <= sq_a1_idx;
    rp_store_idx_a3 <= rp_store_idx_a2;
  end

  // predictor training, with the flush request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_train_valid  <= 1'b0;
      rp_train_lq_idx <= {LQ_IDX_W{1'b0}};
      rp_train_sq_idx <= {SQ_IDX_W{1'b0}};
    end else begin
      rp_train_valid <= rp_raise & rp_order_store;
      if (rp_raise & rp_order_store) begin
        rp_train_lq_idx <= rp_order_idx;
        rp_train_sq_idx <= rp_order_late ? rp_store_idx_a3 : rp_store_idx_a2;
      end
    end
  end

endmodule
