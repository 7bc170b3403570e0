module lq_candidates (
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
    lp1_s3_wait_known,
    rob_head
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 4;
  parameter MDP_ENTRIES = 64;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input [ROB_POS_W-1:0] rob_head;

  `include "lq_harness.vh"

  // distance from the oldest unretired instruction
  function in_flight;
    input [ROB_POS_W-1:0] position;
    reg [ROB_POS_W-1:0] distance;
    begin
      distance  = position - rob_head;
      in_flight = distance < 9'd256;
    end
  endfunction

  function [LQ_PTR_W-1:0] count_ones;
    input [LQ_ENTRIES-1:0] bits;
    integer bit_index;
    begin
      count_ones = {LQ_PTR_W{1'b0}};
      for (bit_index = 0; bit_index < LQ_ENTRIES; bit_index = bit_index + 1) begin
        count_ones = count_ones + bits[bit_index];
      end
    end
  endfunction

  // queue record from the allocation, commit and flush inputs
  reg [LQ_IDX_W-1:0] head;
  reg [LQ_PTR_W-1:0] count;
  reg [LQ_ENTRIES*ROB_POS_W-1:0] record_rob;

  function [LQ_IDX_W-1:0] place;
    input [LQ_IDX_W-1:0] index;
    begin
      place = index - head;
    end
  endfunction

  wire [  LQ_IDX_W-1:0] tail = head + count[LQ_IDX_W-1:0];
  wire [LQ_ENTRIES-1:0] live;
  wire [LQ_ENTRIES-1:0] killed;
  wire [LQ_ENTRIES-1:0] allocated;
  wire [  LQ_PTR_W-1:0] commits = count_ones(alloc_lq_commit);
  wire [  LQ_PTR_W-1:0] kills = count_ones(killed);
  wire [  LQ_PTR_W-1:0] allocs = {{(LQ_PTR_W - 1) {1'b0}}, alloc_lq_we0} + alloc_lq_we1;

  always @(posedge clk) begin
    if (init) begin
      head  <= {LQ_IDX_W{1'b0}};
      count <= {LQ_PTR_W{1'b0}};
    end else begin
      head  <= head + commits[LQ_IDX_W-1:0];
      count <= count - commits - kills + allocs;
    end
  end

  genvar e;
  genvar f;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_record
      localparam [LQ_IDX_W-1:0] ENTRY = e;
      wire [ROB_POS_W-1:0] rob = record_rob[e*ROB_POS_W+:ROB_POS_W];

      assign live[e] = {1'b0, place(ENTRY)} < count;
      assign killed[e] = fl_valid && live[e] && !rob_older(rob, fl_rob);
      assign allocated[e] = (alloc_lq_we0 && alloc_lq_idx0 == ENTRY) ||
          (alloc_lq_we1 && alloc_lq_idx1 == ENTRY);

      always @(posedge clk) begin
        if (allocated[e]) begin
          record_rob[e*ROB_POS_W+:ROB_POS_W] <= alloc_lq_we0 && alloc_lq_idx0 == ENTRY ?
              alloc_lq_rob0 : alloc_lq_rob1;
        end
      end
    end
  endgenerate

  // port rules of dispatch, commit and flush
  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_rules
      localparam [LQ_IDX_W-1:0] ENTRY = e;
      wire [ROB_POS_W-1:0] rob = record_rob[e*ROB_POS_W+:ROB_POS_W];

      always @(*) begin
        if (!init) begin
          assume (alloc_lq_commit[e] == ({1'b0, place(ENTRY)} < commits));
          assume (!(alloc_lq_commit[e] && killed[e]));
          if (live[e]) begin
            assume (in_flight(rob));
            if (alloc_lq_we0) assume (rob_older(rob, alloc_lq_rob0));
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init) begin
      assume (commits <= 2);
      assume (commits <= count);
      if (alloc_lq_we1) assume (alloc_lq_we0);
      if (alloc_lq_we0) begin
        assume (!fl_valid);
        assume (alloc_lq_idx0 == tail);
        assume (count < LQ_ENTRIES);
        assume (in_flight(alloc_lq_rob0));
      end
      if (alloc_lq_we1) begin
        assume (alloc_lq_idx1 == tail + 1'b1);
        assume (count < LQ_ENTRIES - 1);
        assume (in_flight(alloc_lq_rob1));
        assume (rob_older(alloc_lq_rob0, alloc_lq_rob1));
      end
      if (fl_valid) assume (in_flight(fl_rob));
    end
  end

  wire [LQ_ENTRIES-1:0] candidate = lq_sl_cand | lq_ll_cand0 | lq_ll_cand1 | lq_acq_cand;
  wire [LQ_ENTRIES-1:0] head_bit = {{(LQ_ENTRIES - 1) {1'b0}}, 1'b1} << head;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_check
      localparam [LQ_IDX_W-1:0] ENTRY = e;
      wire [ROB_POS_W-1:0] rob = lq_rob[e*ROB_POS_W+:ROB_POS_W];
      wire valid = dut.g_entry[e].valid;

      always @(*) begin
        if (!init) begin
          // what the flush-request proof takes of each candidate
          if (candidate[e]) begin
            assert (valid);
            assert (in_flight(rob));
            assert (lq_kill[e] == (fl_valid && !rob_older(rob, fl_rob)));
          end

          // helper invariants
          assert (valid == live[e]);
          if (live[e]) assert (rob == record_rob[e*ROB_POS_W+:ROB_POS_W]);
          if (dut.g_entry[e].searched) assert (valid);
          if (dut.g_entry[e].marked) assert (dut.g_entry[e].searched);
          if (lq_ll_cand0[e] || lq_ll_cand1[e]) assert (valid);
        end
      end

      for (f = 0; f < LQ_ENTRIES; f = f + 1) begin : g_pair
        localparam [LQ_IDX_W-1:0] OTHER = f;
        wire [ROB_POS_W-1:0] other_rob = lq_rob[f*ROB_POS_W+:ROB_POS_W];

        always @(*) begin
          if (!init) begin
            // candidates in program order from the head
            if (candidate[e] && candidate[f] && place(ENTRY) < place(OTHER)) begin
              assert (rob_older(rob, other_rob));
            end

            // the record is in program order from the head
            if (live[e] && live[f] && place(ENTRY) < place(OTHER)) begin
              assert (rob_older(record_rob[e*ROB_POS_W+:ROB_POS_W],
                                record_rob[f*ROB_POS_W+:ROB_POS_W]));
            end
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init) begin
      assert (count <= LQ_ENTRIES);
      cover (|(lq_sl_cand & ~head_bit));
      cover (|(lq_ll_cand0 & lq_kill));
      cover (|(lq_acq_cand & ~lq_kill) && fl_valid);
      cover (lq_sl_cand[head+1'b1] && lq_sl_cand[head+2'd2] && head != 0);
      cover (|lq_ll_cand1 && count == LQ_ENTRIES);
    end
  end

endmodule
