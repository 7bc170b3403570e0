module lq_search (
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
  `include "chl_age.vh"

  `include "lq_harness.vh"

  // the store of a1 a cycle later
  reg [ROB_POS_W-1:0] store_rob_a2;

  always @(posedge clk) store_rob_a2 <= sq_a1_rob;

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      wire valid = dut.g_entry[e].valid;
      wire searched = dut.g_entry[e].searched;
      wire [LINE_W-1:0] line = dut.g_entry[e].line;
      wire [LINE_W-1:0] line2 = dut.g_entry[e].line2;
      wire split = dut.g_entry[e].split;
      wire [LINE_OFF_W-1:0] first_low = dut.g_entry[e].start;
      wire [LINE_OFF_W-1:0] first_high = split ? {LINE_OFF_W{1'b1}} : dut.g_entry[e].last;
      wire [LINE_OFF_W-1:0] second_high = dut.g_entry[e].last2;
      wire [LINE_OFF_W-1:0] store_high = sq_a1_split ? {LINE_OFF_W{1'b1}} : sq_a1_end;

      // halves of the load and the store that share a line and a byte
      wire first_first = line == sq_a1_line && first_low <= store_high && sq_a1_start <= first_high;
      wire first_second = sq_a1_split && line == sq_a1_line2 && first_low <= sq_a1_end2;
      wire second_first = split && line2 == sq_a1_line && sq_a1_start <= second_high;
      wire second_second = split && sq_a1_split && line2 == sq_a1_line2;
      wire overlap = first_first | first_second | second_first | second_second;

      // a1 finds a load that passed s1, is younger than the store and overlaps it
      wire younger = dut.g_entry[e].mask[sq_a1_idx];
      wire found = sq_a1_valid && valid && searched && younger && overlap &&
          !dut.g_entry[e].split_recent;
      reg found_a2;

      always @(posedge clk) found_a2 <= !init && found;

      // a2 drops a load that waits or leaves for a wait known before the l1d answer, and one that
      // forwarded from a store at least as young as this one
      wire leaves_known = (lp0_s3_wait_known && lp0_s3_idx == e) || (lp1_s3_wait_known && lp1_s3_idx == e);
      wire forwarded_younger = dut.g_entry[e].fwd_valid && !dut.g_entry[e].fwd_sb &&
          !rob_older(dut.g_entry[e].fwd_rob, store_rob_a2);
      wire kept = dut.g_entry[e].valid && !lq_waiting[e] && !leaves_known && !forwarded_younger;

      always @(*) begin
        if (!init) begin
          if (found_a2 && kept) assert (lq_sl_cand[e]);
          cover (found_a2 && kept);
        end
      end
    end
  endgenerate

endmodule
