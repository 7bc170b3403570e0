module replay_flush (
    input clk,
    input [3:0] alloc_lq_head,
    input [7:0] lq_waiting,
    input [23:0] lq_wait_kind,
    input [31:0] lq_wait_arg,
    input [7:0] lq_link_mask,
    input [7:0] lq_older_addr_known,
    input [7:0] lq_sl_cand,
    input [7:0] lq_ll_cand0,
    input [7:0] lq_ll_cand1,
    input [71:0] lq_rob,
    input [3:0] sq_addr_ready,
    input [3:0] sq_data_ready,
    input sq_sd_fire,
    input [1:0] sd_idx,
    input fill_valid,
    input [3:0] fill_tag,
    input [3:0] sb_valid,
    input fl_valid,
    input [8:0] fl_rob,
    input [7:0] lq_kill,
    input [7:0] lq_sl_late,
    input [7:0] lq_acq_cand,
    input [1:0] sq_a1_idx,
    input [8:0] rob_head
);
  localparam LQ_ENTRIES = 8;
  localparam SQ_ENTRIES = 4;
  localparam SB_ENTRIES = 4;
  localparam MDP_ENTRIES = 64;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  wire rp_lp0_pick;
  wire [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  wire rp_lp1_pick;
  wire [LQ_IDX_W-1:0] rp_lp1_pick_idx;
  wire rp_lp0_s0_valid;
  wire [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  wire rp_lp1_s0_valid;
  wire [LQ_IDX_W-1:0] rp_lp1_s0_idx;
  wire fr_valid;
  wire [ROB_POS_W-1:0] fr_rob;
  wire [FLUSH_CAUSE_W-1:0] fr_cause;
  wire rp_ev_flush_store_load;
  wire rp_ev_flush_order;
  wire [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  wire [LQ_ENTRIES-1:0] rp_lp1_pick_oh;
  wire rp_train_valid;
  wire [LQ_IDX_W-1:0] rp_train_lq_idx;
  wire [SQ_IDX_W-1:0] rp_train_sq_idx;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_replay #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_lq_head         (alloc_lq_head),
      .lq_waiting            (lq_waiting),
      .lq_wait_kind          (lq_wait_kind),
      .lq_wait_arg           (lq_wait_arg),
      .lq_link_mask          (lq_link_mask),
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
      .rp_lp0_pick           (rp_lp0_pick),
      .rp_lp0_pick_idx       (rp_lp0_pick_idx),
      .rp_lp1_pick           (rp_lp1_pick),
      .rp_lp1_pick_idx       (rp_lp1_pick_idx),
      .rp_lp0_s0_valid       (rp_lp0_s0_valid),
      .rp_lp0_s0_idx         (rp_lp0_s0_idx),
      .rp_lp1_s0_valid       (rp_lp1_s0_valid),
      .rp_lp1_s0_idx         (rp_lp1_s0_idx),
      .fr_valid              (fr_valid),
      .fr_rob                (fr_rob),
      .fr_cause              (fr_cause),
      .rp_ev_flush_store_load(rp_ev_flush_store_load),
      .rp_ev_flush_order     (rp_ev_flush_order),
      .rp_lp0_pick_oh        (rp_lp0_pick_oh),
      .rp_lp1_pick_oh        (rp_lp1_pick_oh),
      .lq_kill               (lq_kill),
      .lq_sl_late            (lq_sl_late),
      .lq_acq_cand           (lq_acq_cand),
      .sq_a1_idx             (sq_a1_idx),
      .rp_train_valid        (rp_train_valid),
      .rp_train_lq_idx       (rp_train_lq_idx),
      .rp_train_sq_idx       (rp_train_sq_idx)
  );

  // distance from the oldest unretired instruction
  function [ROB_POS_W-1:0] distance;
    input [ROB_POS_W-1:0] position;
    begin
      distance = position - rob_head;
    end
  endfunction

  function in_flight;
    input [ROB_POS_W-1:0] position;
    begin
      in_flight = distance(position) < 9'd256;
    end
  endfunction

  // place counting from the lq head
  function [LQ_IDX_W-1:0] place;
    input [LQ_IDX_W-1:0] index;
    begin
      place = index - alloc_lq_head[LQ_IDX_W-1:0];
    end
  endfunction

  wire [LQ_ENTRIES-1:0] candidate = lq_sl_cand | lq_ll_cand0 | lq_ll_cand1 | lq_acq_cand;

  // positions in flight, loads in program order from the lq head, kills from fl_rob
  genvar e;
  genvar f;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_rules
      wire [ROB_POS_W-1:0] rob = lq_rob[e*ROB_POS_W+:ROB_POS_W];

      always @(*) begin
        if (candidate[e]) begin
          assume (in_flight(rob));
          assume (lq_kill[e] == (fl_valid && !rob_older(rob, fl_rob)));
        end
      end

      for (f = 0; f < LQ_ENTRIES; f = f + 1) begin : g_pair
        always @(*) begin
          if (candidate[e] && candidate[f] && place(e) < place(f)) begin
            assume (rob_older(rob, lq_rob[f*ROB_POS_W+:ROB_POS_W]));
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (fl_valid) assume (in_flight(fl_rob));
    if (!init && fr_valid) assume (in_flight(fr_rob));
  end

  // candidates of the cycle before
  reg [LQ_ENTRIES-1:0] pending;
  reg [LQ_ENTRIES-1:0] pending_store;
  reg [LQ_ENTRIES*ROB_POS_W-1:0] pending_rob;
  reg held;
  reg [ROB_POS_W-1:0] held_rob;

  always @(posedge clk) begin
    pending <= init ? {LQ_ENTRIES{1'b0}} : candidate & ~lq_kill;
    pending_store <= init ? {LQ_ENTRIES{1'b0}} : lq_sl_cand & ~lq_kill;
    pending_rob <= lq_rob;
    held <= ~init & fr_valid & ~(fl_valid & ~rob_older(fr_rob, fl_rob));
    held_rob <= fr_rob;
  end

  function at_or_older;
    input [ROB_POS_W-1:0] a;
    input [ROB_POS_W-1:0] b;
    begin
      at_or_older = (a == b) | rob_older(a, b);
    end
  endfunction

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_check
      wire [ROB_POS_W-1:0] rob_before = pending_rob[e*ROB_POS_W+:ROB_POS_W];

      always @(*) begin
        if (!init) begin
          // a store-load candidate that survives the cycle is requested at a3
          if (pending_store[e]) assert (fr_valid && at_or_older(fr_rob, rob_before));

          // the held request is never younger than a pending candidate
          if (pending[e]) assert (fr_valid && at_or_older(fr_rob, rob_before));
        end
      end

      always @(*) begin
        if (!init) begin
          cover (pending_store[e] && held && rob_older(rob_before, held_rob));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init) begin
      // a request not cancelled by a flush stays, at the same or an older position
      if (held) assert (fr_valid && at_or_older(fr_rob, held_rob));

      cover (held && |pending && fr_rob == held_rob);
      cover (|pending && fl_valid);
    end
  end

endmodule
