module replay_progress (
    input clk,
    input [3:0] alloc_lq_head,
    input [7:0] lq_waiting,
    input fl_valid,
    input [8:0] fl_rob,
    input bounce0,
    input bounce1
);
  localparam LQ_ENTRIES = 8;
  localparam SQ_ENTRIES = 4;
  localparam SB_ENTRIES = 4;
  localparam MDP_ENTRIES = 64;

  `include "chl_defs.vh"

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

  // Every waiting load is given a condition that holds, so that lq_waiting alone sets the ready
  // vector. Only that vector reaches the pick, and a free waiting vector gives every ready vector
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
      .lq_wait_kind          ({LQ_ENTRIES * WAIT_W{1'b0}}),
      .lq_wait_arg           ({LQ_ENTRIES * WAIT_ARG_W{1'b0}}),
      .lq_link_mask          ({LQ_ENTRIES{1'b0}}),
      .lq_older_addr_known   ({LQ_ENTRIES{1'b0}}),
      .lq_sl_cand            ({LQ_ENTRIES{1'b0}}),
      .lq_ll_cand0           ({LQ_ENTRIES{1'b0}}),
      .lq_ll_cand1           ({LQ_ENTRIES{1'b0}}),
      .lq_rob                ({LQ_ENTRIES * ROB_POS_W{1'b0}}),
      .sq_addr_ready         ({SQ_ENTRIES{1'b0}}),
      .sq_data_ready         ({SQ_ENTRIES{1'b0}}),
      .sq_sd_fire            (1'b0),
      .sd_idx                ({SQ_IDX_W{1'b0}}),
      .fill_valid            (1'b0),
      .fill_tag              ({MSHR_TAG_W{1'b0}}),
      .sb_valid              ({SB_ENTRIES{1'b0}}),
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
      .lq_kill               ({LQ_ENTRIES{1'b0}}),
      .lq_sl_late            ({LQ_ENTRIES{1'b0}}),
      .lq_acq_cand           ({LQ_ENTRIES{1'b0}}),
      .sq_a1_idx             ({SQ_IDX_W{1'b0}}),
      .rp_train_valid        (rp_train_valid),
      .rp_train_lq_idx       (rp_train_lq_idx),
      .rp_train_sq_idx       (rp_train_sq_idx)
  );

  // the load pipe returns a pick of the cycle before when a line-crossing load holds s0, which
  // it can do on one pipe at most every other cycle
  reg bounce0_before;
  reg bounce1_before;

  always @(posedge clk) begin
    bounce0_before <= ~init & bounce0;
    bounce1_before <= ~init & bounce1;
  end

  always @(*) begin
    if (bounce0) assume (!init && rp_lp0_s0_valid && !bounce0_before);
    if (bounce1) assume (!init && rp_lp1_s0_valid && !bounce1_before);
  end

  // a picked load runs s0 to s3 and waits again in the cycle after s3 at the earliest, or in the
  // cycle after s0 when it is bounced
  localparam PIPE_CYCLES = 4;

  reg [2:0] quiet[0:LQ_ENTRIES-1];
  reg [LQ_IDX_W-1:0] head_before;
  wire [LQ_IDX_W-1:0] head = alloc_lq_head[LQ_IDX_W-1:0];
  wire [LQ_IDX_W-1:0] head_step = head - head_before;

  always @(posedge clk) head_before <= head;

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_rules
      wire picked = rp_lp0_pick_oh[e] | rp_lp1_pick_oh[e];
      wire returned = (bounce0 & (rp_lp0_s0_idx == e)) | (bounce1 & (rp_lp1_s0_idx == e));
      wire [LQ_IDX_W-1:0] place_before = e - head_before;

      always @(posedge clk) begin
        if (init) begin
          quiet[e] <= 3'd0;
        end else if (picked) begin
          quiet[e] <= PIPE_CYCLES;
        end else if (returned) begin
          quiet[e] <= 3'd0;
        end else if (quiet[e] != 3'd0) begin
          quiet[e] <= quiet[e] - 3'd1;
        end
      end

      // the head moves forward only, and never past a load that waits or is in the pipe
      always @(*) begin
        if (quiet[e] != 3'd0) assume (!lq_waiting[e]);
        if (!init && (lq_waiting[e] || quiet[e] != 3'd0)) assume (head_step <= place_before);
      end
    end
  endgenerate

  // One load, any of them, is watched. Each load ahead of it is picked at most once in a run of
  // cycles without a flush or a bounce, because it waits again five cycles after its pick at the
  // earliest, so the two picks a cycle reach every ready load within LQ_ENTRIES / 2 cycles
  localparam BOUND = LQ_ENTRIES / 2;

  // no reset, so it starts at any value and keeps it
  reg [LQ_IDX_W-1:0] watched;

  always @(posedge clk) watched <= watched;

  wire watched_ready = lq_waiting[watched];
  wire watched_picked = (rp_lp0_pick & (rp_lp0_pick_idx == watched)) |
      (rp_lp1_pick & (rp_lp1_pick_idx == watched));
  wire passed = watched_ready & ~watched_picked & ~fl_valid & ~bounce0 & ~bounce1;
  reg [2:0] passed_over;

  always @(posedge clk) begin
    if (init || !passed) begin
      passed_over <= 3'd0;
    end else if (passed_over != 3'd7) begin
      passed_over <= passed_over + 3'd1;
    end
  end

  // helper: the loads picked ahead of it during the run are still out of the wait state
  reg [3:0] ahead_out;
  integer other;

  always @(*) begin
    ahead_out = 4'd0;
    for (other = 0; other < LQ_ENTRIES; other = other + 1) begin
      if (other[LQ_IDX_W-1:0] - head < watched - head &&
          {1'b0, quiet[other]} + {1'b0, passed_over} >= 4'd5) begin
        ahead_out = ahead_out + 4'd1;
      end
    end
  end

  always @(*) begin
    if (!init) begin
      assert (passed_over < BOUND);
      assert (ahead_out >= {passed_over, 1'b0});
      cover (passed_over == BOUND - 1);
    end
  end

endmodule
