module chl_lq_chk (
    clk,
    rst_n,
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
    lq_kill,
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    lp0_s0_idx,
    lq_lp0_rd_rob,
    lq_lp0_rd_op,
    lq_lp0_rd_mask,
    lq_lp0_rd_sqpos,
    lq_lp0_rd_line,
    lq_lp0_rd_start,
    lq_lp0_rd_end,
    lq_lp0_rd_split,
    lq_lp0_rd_line2,
    lq_lp0_rd_end2,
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
    lq_lp1_rd_rob,
    lq_lp1_rd_op,
    lq_lp1_rd_mask,
    lq_lp1_rd_sqpos,
    lq_lp1_rd_line,
    lq_lp1_rd_start,
    lq_lp1_rd_end,
    lq_lp1_rd_split,
    lq_lp1_rd_line2,
    lq_lp1_rd_end2,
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
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    lq_older_addr_known,
    lq_sl_cand,
    lq_ll_cand0,
    lq_ll_cand1,
    lq_valid,
    lq_state,
    lq_rob,
    lq_sqpos,
    lq_mask,
    lq_passed_s1,
    lq_fwd_valid,
    lq_fwd_sb,
    lq_fwd_rob,
    lq_line,
    lq_start,
    lq_end,
    lq_split,
    lq_line2,
    lq_end2,
    lq_searched,
    lq_marked,
    alloc_sq_head,
    fr_valid,
    fr_rob,
    rp_lp0_pick_oh,
    rp_lp1_pick_oh,
    lq_sl_late,
    at_acq_valid,
    at_acq_rob,
    lq_acq_cand,
    lp0_s3_wait_known,
    lp1_s3_wait_known,
    alloc_lq_head,
    rob_head
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  // entry states
  localparam LQ_STATE_W = 3;
  localparam LQ_FREE = 3'd0;
  localparam LQ_ALLOC = 3'd1;
  localparam LQ_PIPE = 3'd2;
  localparam LQ_WAIT = 3'd3;
  localparam LQ_DONE = 3'd4;
  input clk;
  input rst_n;

  // allocation
  input alloc_lq_we0;
  input [LQ_IDX_W-1:0] alloc_lq_idx0;
  input [ROB_POS_W-1:0] alloc_lq_rob0;
  input [OP_W-1:0] alloc_lq_op0;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  input [SQ_ENTRIES-1:0] alloc_lq_mask0;
  input alloc_lq_we1;
  input [LQ_IDX_W-1:0] alloc_lq_idx1;
  input [ROB_POS_W-1:0] alloc_lq_rob1;
  input [OP_W-1:0] alloc_lq_op1;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  input [SQ_ENTRIES-1:0] alloc_lq_mask1;
  input [LQ_ENTRIES-1:0] alloc_lq_commit;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;

  // flush
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input [LQ_ENTRIES-1:0] lq_kill;

  // coherence
  input coh_valid;
  input coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;

  // load pipe 0
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  input [ROB_POS_W-1:0] lq_lp0_rd_rob;
  input [OP_W-1:0] lq_lp0_rd_op;
  input [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  input [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  input [LINE_W-1:0] lq_lp0_rd_line;
  input [LINE_OFF_W-1:0] lq_lp0_rd_start;
  input [LINE_OFF_W-1:0] lq_lp0_rd_end;
  input lq_lp0_rd_split;
  input [LINE_W-1:0] lq_lp0_rd_line2;
  input [LINE_OFF_W-1:0] lq_lp0_rd_end2;
  input lp0_s0_bounce;
  input lp0_s1_valid;
  input lp0_s1_search;
  input [LQ_IDX_W-1:0] lp0_s1_idx;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input lp0_s1_split;
  input [LINE_W-1:0] lp0_s1_line2;
  input [LINE_OFF_W-1:0] lp0_s1_end2;
  input lp0_s1_half;
  input lp0_s2_wr;
  input [LQ_IDX_W-1:0] lp0_s2_idx;
  input lp0_s2_fwd_valid;
  input lp0_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp0_s2_fwd_rob;
  input [LINE_W-1:0] lp0_s2_line;
  input lp0_s3_valid;
  input [LQ_IDX_W-1:0] lp0_s3_idx;
  input lp0_s3_done;
  input [WAIT_W-1:0] lp0_s3_wait;
  input [WAIT_ARG_W-1:0] lp0_s3_wait_arg;

  // load pipe 1
  input [LQ_IDX_W-1:0] lp1_s0_idx;
  input [ROB_POS_W-1:0] lq_lp1_rd_rob;
  input [OP_W-1:0] lq_lp1_rd_op;
  input [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  input [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  input [LINE_W-1:0] lq_lp1_rd_line;
  input [LINE_OFF_W-1:0] lq_lp1_rd_start;
  input [LINE_OFF_W-1:0] lq_lp1_rd_end;
  input lq_lp1_rd_split;
  input [LINE_W-1:0] lq_lp1_rd_line2;
  input [LINE_OFF_W-1:0] lq_lp1_rd_end2;
  input lp1_s0_bounce;
  input lp1_s1_valid;
  input lp1_s1_search;
  input [LQ_IDX_W-1:0] lp1_s1_idx;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input lp1_s1_split;
  input [LINE_W-1:0] lp1_s1_line2;
  input [LINE_OFF_W-1:0] lp1_s1_end2;
  input lp1_s1_half;
  input lp1_s2_wr;
  input [LQ_IDX_W-1:0] lp1_s2_idx;
  input lp1_s2_fwd_valid;
  input lp1_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp1_s2_fwd_rob;
  input [LINE_W-1:0] lp1_s2_line;
  input lp1_s3_valid;
  input [LQ_IDX_W-1:0] lp1_s3_idx;
  input lp1_s3_done;
  input [WAIT_W-1:0] lp1_s3_wait;
  input [WAIT_ARG_W-1:0] lp1_s3_wait_arg;

  // reissue picks
  input rp_lp0_pick;
  input [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  input rp_lp1_pick;
  input [LQ_IDX_W-1:0] rp_lp1_pick_idx;

  // wait state
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_link_mask;
  input [LQ_ENTRIES-1:0] lq_older_addr_known;

  // store address pipe and ordering candidates
  input sq_a1_valid;
  input [SQ_IDX_W-1:0] sq_a1_idx;
  input [ROB_POS_W-1:0] sq_a1_rob;
  input [LINE_W-1:0] sq_a1_line;
  input [LINE_OFF_W-1:0] sq_a1_start;
  input [LINE_OFF_W-1:0] sq_a1_end;
  input sq_a1_split;
  input [LINE_W-1:0] sq_a1_line2;
  input [LINE_OFF_W-1:0] sq_a1_end2;
  input [LQ_ENTRIES-1:0] lq_sl_cand;
  input [LQ_ENTRIES-1:0] lq_ll_cand0;
  input [LQ_ENTRIES-1:0] lq_ll_cand1;

  // internal state
  input [LQ_ENTRIES-1:0] lq_valid;
  input [LQ_ENTRIES*LQ_STATE_W-1:0] lq_state;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  input [LQ_ENTRIES*SQ_PTR_W-1:0] lq_sqpos;
  input [LQ_ENTRIES*SQ_ENTRIES-1:0] lq_mask;
  input [LQ_ENTRIES-1:0] lq_passed_s1;
  input [LQ_ENTRIES-1:0] lq_fwd_valid;
  input [LQ_ENTRIES-1:0] lq_fwd_sb;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_fwd_rob;
  input [LQ_ENTRIES*LINE_W-1:0] lq_line;
  input [LQ_ENTRIES*LINE_OFF_W-1:0] lq_start;
  input [LQ_ENTRIES*LINE_OFF_W-1:0] lq_end;
  input [LQ_ENTRIES-1:0] lq_split;
  input [LQ_ENTRIES*LINE_W-1:0] lq_line2;
  input [LQ_ENTRIES*LINE_OFF_W-1:0] lq_end2;
  input [LQ_ENTRIES-1:0] lq_searched;
  input [LQ_ENTRIES-1:0] lq_marked;
  input [SQ_PTR_W-1:0] alloc_sq_head;

  // flush request at the top
  input fr_valid;
  input [ROB_POS_W-1:0] fr_rob;

  // one-hot picks, late and acquire candidates
  input [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  input [LQ_ENTRIES-1:0] rp_lp1_pick_oh;
  input [LQ_ENTRIES-1:0] lq_sl_late;
  input at_acq_valid;
  input [ROB_POS_W-1:0] at_acq_rob;
  input [LQ_ENTRIES-1:0] lq_acq_cand;
  input lp0_s3_wait_known;
  input lp1_s3_wait_known;

  // queue and rob heads at the top
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [ROB_POS_W-1:0] rob_head;

  // sq indices in the circular range [from, upto)
  function automatic [SQ_ENTRIES-1:0] sq_range(input [SQ_PTR_W-1:0] from,
                                               input [SQ_PTR_W-1:0] upto);
    logic [SQ_ENTRIES-1:0] at_or_above;
    logic [SQ_ENTRIES-1:0] below;
    begin
      at_or_above = {SQ_ENTRIES{1'b1}} << from[SQ_IDX_W-1:0];
      below = ~({SQ_ENTRIES{1'b1}} << upto[SQ_IDX_W-1:0]);
      sq_range = (from[SQ_IDX_W] == upto[SQ_IDX_W]) ? (at_or_above & below) : (at_or_above | below);
    end
  endfunction

  // upto is at or after from, at most one lap ahead
  function automatic logic sq_ahead(input [SQ_PTR_W-1:0] from, input [SQ_PTR_W-1:0] upto);
    begin
      if (from[SQ_IDX_W] == upto[SQ_IDX_W]) begin
        sq_ahead = upto[SQ_IDX_W-1:0] >= from[SQ_IDX_W-1:0];
      end else begin
        sq_ahead = upto[SQ_IDX_W-1:0] <= from[SQ_IDX_W-1:0];
      end
    end
  endfunction

  // two byte ranges of a line share a byte
  function automatic logic ranges_meet(
      input [LINE_OFF_W-1:0] first_lo, input [LINE_OFF_W-1:0] first_hi,
      input [LINE_OFF_W-1:0] second_lo, input [LINE_OFF_W-1:0] second_hi);
    begin
      ranges_meet = first_lo <= second_hi && second_lo <= first_hi;
    end
  endfunction

  // allocation and commit
  a_alloc_free0 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_we0 |-> !fl_valid && !lq_valid[alloc_lq_idx0])
  else
    $error("chl_lq: allocation into busy entry %0d or in a flush cycle", $sampled(alloc_lq_idx0));

  a_alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_lq_we1 |-> alloc_lq_we0 && alloc_lq_idx1 != alloc_lq_idx0 && !lq_valid[alloc_lq_idx1])
  else
    $error(
        "chl_lq: slot 1 allocation into entry %0d without slot 0 or into a busy entry",
        $sampled(
            alloc_lq_idx1
        )
    );

  a_commit_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_lq_commit & lq_kill) == '0)
  else $error("chl_lq: flush kills committing entries %h", $sampled(alloc_lq_commit & lq_kill));

  // no waiting entry is in a pipe stage
  a_s1_not_waiting0 :
  assert property (@(posedge clk) disable iff (!rst_n) lp0_s1_valid |-> !lq_waiting[lp0_s1_idx])
  else $error("chl_lq: entry %0d waits while in s1 of pipe 0", $sampled(lp0_s1_idx));

  a_s1_not_waiting1 :
  assert property (@(posedge clk) disable iff (!rst_n) lp1_s1_valid |-> !lq_waiting[lp1_s1_idx])
  else $error("chl_lq: entry %0d waits while in s1 of pipe 1", $sampled(lp1_s1_idx));

  a_s2_not_waiting0 :
  assert property (@(posedge clk) disable iff (!rst_n) lp0_s2_wr |-> !lq_waiting[lp0_s2_idx])
  else $error("chl_lq: entry %0d waits while in s2 of pipe 0", $sampled(lp0_s2_idx));

  a_s2_not_waiting1 :
  assert property (@(posedge clk) disable iff (!rst_n) lp1_s2_wr |-> !lq_waiting[lp1_s2_idx])
  else $error("chl_lq: entry %0d waits while in s2 of pipe 1", $sampled(lp1_s2_idx));

  a_s3_in_pipe0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lp0_s3_valid && lq_valid[lp0_s3_idx] |-> lq_state[lp0_s3_idx*LQ_STATE_W+:LQ_STATE_W] == LQ_PIPE)
  else
    $error(
        "chl_lq: entry %0d in s3 of pipe 0 is in state %0d",
        $sampled(
            lp0_s3_idx
        ),
        $sampled(
            lq_state[lp0_s3_idx*LQ_STATE_W+:LQ_STATE_W]
        )
    );

  a_s3_in_pipe1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lp1_s3_valid && lq_valid[lp1_s3_idx] |-> lq_state[lp1_s3_idx*LQ_STATE_W+:LQ_STATE_W] == LQ_PIPE)
  else
    $error(
        "chl_lq: entry %0d in s3 of pipe 1 is in state %0d",
        $sampled(
            lp1_s3_idx
        ),
        $sampled(
            lq_state[lp1_s3_idx*LQ_STATE_W+:LQ_STATE_W]
        )
    );

  a_pick_waiting0 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lp0_pick |-> lq_waiting[rp_lp0_pick_idx])
  else $error("chl_lq: pick 0 names entry %0d, which is not waiting", $sampled(rp_lp0_pick_idx));

  a_pick_waiting1 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lp1_pick |-> lq_waiting[rp_lp1_pick_idx])
  else $error("chl_lq: pick 1 names entry %0d, which is not waiting", $sampled(rp_lp1_pick_idx));

  // s0 reads
  a_read0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lp0_s0_idx < LQ_ENTRIES && lq_valid[lp0_s0_idx] |->
      lq_lp0_rd_mask == lq_mask[lp0_s0_idx*SQ_ENTRIES+:SQ_ENTRIES] &&
      lq_lp0_rd_rob == lq_rob[lp0_s0_idx*ROB_POS_W+:ROB_POS_W] &&
      lq_lp0_rd_sqpos == lq_sqpos[lp0_s0_idx*SQ_PTR_W+:SQ_PTR_W] &&
      lq_lp0_rd_split == lq_split[lp0_s0_idx] &&
      (!lq_lp0_rd_split || lq_lp0_rd_line2 == lq_line2[lp0_s0_idx*LINE_W+:LINE_W] &&
       lq_lp0_rd_end2 == lq_end2[lp0_s0_idx*LINE_OFF_W+:LINE_OFF_W]))
  else $error("chl_lq: pipe 0 read of entry %0d returns other fields", $sampled(lp0_s0_idx));

  a_read1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lp1_s0_idx < LQ_ENTRIES && lq_valid[lp1_s0_idx] |->
      lq_lp1_rd_mask == lq_mask[lp1_s0_idx*SQ_ENTRIES+:SQ_ENTRIES] &&
      lq_lp1_rd_rob == lq_rob[lp1_s0_idx*ROB_POS_W+:ROB_POS_W] &&
      lq_lp1_rd_sqpos == lq_sqpos[lp1_s0_idx*SQ_PTR_W+:SQ_PTR_W] &&
      lq_lp1_rd_split == lq_split[lp1_s0_idx] &&
      (!lq_lp1_rd_split || lq_lp1_rd_line2 == lq_line2[lp1_s0_idx*LINE_W+:LINE_W] &&
       lq_lp1_rd_end2 == lq_end2[lp1_s0_idx*LINE_OFF_W+:LINE_OFF_W]))
  else $error("chl_lq: pipe 1 read of entry %0d returns other fields", $sampled(lp1_s0_idx));

  // outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lq_kill,
        lq_waiting,
        lq_link_mask,
        lq_older_addr_known,
        coh_ready,
        lq_sl_cand,
        lq_ll_cand0,
        lq_ll_cand1,
        lq_sl_late,
        lq_acq_cand
      }
  ))
  else $error("chl_lq: unknown value on a control output");

  // a wait known before the l1d response is a real wait
  a_wait_known0 :
  assert property (@(posedge clk) disable iff (!rst_n) lp0_s3_wait_known |-> lp0_s3_valid && !lp0_s3_done)
  else
    $error(
        "chl_lq: pipe 0 reports a known wait for entry %0d that completes", $sampled(lp0_s3_idx)
    );

  a_wait_known1 :
  assert property (@(posedge clk) disable iff (!rst_n) lp1_s3_wait_known |-> lp1_s3_valid && !lp1_s3_done)
  else
    $error(
        "chl_lq: pipe 1 reports a known wait for entry %0d that completes", $sampled(lp1_s3_idx)
    );

  a_pick_oh0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_lp0_pick_oh == (rp_lp0_pick ? {{(LQ_ENTRIES - 1) {1'b0}}, 1'b1} << rp_lp0_pick_idx : '0))
  else $error("chl_lq: one-hot pick 0 disagrees with entry %0d", $sampled(rp_lp0_pick_idx));

  a_pick_oh1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_lp1_pick_oh == (rp_lp1_pick ? {{(LQ_ENTRIES - 1) {1'b0}}, 1'b1} << rp_lp1_pick_idx : '0))
  else $error("chl_lq: one-hot pick 1 disagrees with entry %0d", $sampled(rp_lp1_pick_idx));

  a_coh_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> coh_ready)
  else $error("chl_lq: coh_ready low after reset");

  // per-entry views are kept at module level, because Verilator 5.052 evaluated nets declared
  // inside a generate loop with the values of another iteration in these assertions
  logic [LQ_STATE_W-1:0] state[LQ_ENTRIES];
  logic [ROB_POS_W-1:0] rob[LQ_ENTRIES];
  logic [SQ_PTR_W-1:0] sqpos[LQ_ENTRIES];
  logic [SQ_ENTRIES-1:0] mask[LQ_ENTRIES];
  logic [WAIT_W-1:0] kind[LQ_ENTRIES];
  logic [WAIT_ARG_W-1:0] arg[LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] alloc0;
  logic [LQ_ENTRIES-1:0] alloc1;
  logic [LQ_ENTRIES-1:0] picked;
  logic [LQ_ENTRIES-1:0] wait0;
  logic [LQ_ENTRIES-1:0] wait1;
  logic [LQ_ENTRIES-1:0] done;
  logic [LINE_W-1:0] line[LQ_ENTRIES];
  logic [LINE_W-1:0] line2[LQ_ENTRIES];
  logic [LINE_OFF_W-1:0] first_lo[LQ_ENTRIES];
  logic [LINE_OFF_W-1:0] first_hi[LQ_ENTRIES];
  logic [LINE_OFF_W-1:0] second_hi[LQ_ENTRIES];
  logic [ROB_POS_W-1:0] fwd_rob[LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] record0;
  logic [LQ_ENTRIES-1:0] record1;
  logic [LQ_ENTRIES-1:0] bounced;
  logic [LQ_ENTRIES-1:0] leaves;
  logic [LQ_ENTRIES-1:0] settled;
  logic [LQ_ENTRIES-1:0] found_a1;
  logic [LQ_ENTRIES-1:0] forward_covers_a1;
  logic [LQ_ENTRIES-1:0] forward_covers_a2;
  logic [LQ_ENTRIES-1:0] performed_a1;
  logic [LQ_ENTRIES-1:0] coh_match;
  logic [LQ_ENTRIES-1:0] order0;
  logic [LQ_ENTRIES-1:0] order1;
  logic [LQ_ENTRIES-1:0] recent_split;

  // own copies of the pick, the coherence transfer and the store of the cycle before
  logic pick0_seen;
  logic pick1_seen;
  logic [LQ_IDX_W-1:0] pick0_seen_idx;
  logic [LQ_IDX_W-1:0] pick1_seen_idx;
  logic coh_seen;
  logic [LINE_W-1:0] coh_seen_line;
  logic [ROB_POS_W-1:0] store_rob_a2;
  logic [ROB_POS_W-1:0] store_rob_a3;
  logic acq_seen;
  logic [ROB_POS_W-1:0] acq_seen_rob;
  logic [LQ_ENTRIES-1:0] forward_covers_a3;
  logic [LQ_ENTRIES-1:0] kept;
  logic [LQ_ENTRIES-1:0] leaves_known;
  logic [LINE_OFF_W-1:0] store_first_hi;
  logic [ROB_POS_W-1:0] lp0_s2_rob;
  logic [ROB_POS_W-1:0] lp1_s2_rob;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick0_seen <= 1'b0;
      pick1_seen <= 1'b0;
      coh_seen <= 1'b0;
      acq_seen <= 1'b0;
      recent_split <= '0;
    end else begin
      pick0_seen <= rp_lp0_pick;
      pick1_seen <= rp_lp1_pick;
      coh_seen   <= coh_valid && coh_ready;
      acq_seen   <= at_acq_valid;
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        recent_split[entry] <= (record0[entry] && lp0_s1_split) || (record1[entry] && lp1_s1_split);
      end
    end
  end

  always_ff @(posedge clk) begin
    pick0_seen_idx <= rp_lp0_pick_idx;
    pick1_seen_idx <= rp_lp1_pick_idx;
    coh_seen_line  <= coh_line;
    store_rob_a2   <= sq_a1_rob;
    store_rob_a3   <= store_rob_a2;
    acq_seen_rob   <= at_acq_rob;
  end

  assign store_first_hi = sq_a1_split ? '1 : sq_a1_end;
  assign lp0_s2_rob = rob[lp0_s2_idx];
  assign lp1_s2_rob = rob[lp1_s2_idx];

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      logic [LQ_IDX_W-1:0] index;
      logic live;
      logic meet_first;
      logic meet_store_second;
      logic meet_load_second;
      logic meet_second;
      index = entry[LQ_IDX_W-1:0];
      state[entry] = lq_state[entry*LQ_STATE_W+:LQ_STATE_W];
      rob[entry] = lq_rob[entry*ROB_POS_W+:ROB_POS_W];
      sqpos[entry] = lq_sqpos[entry*SQ_PTR_W+:SQ_PTR_W];
      mask[entry] = lq_mask[entry*SQ_ENTRIES+:SQ_ENTRIES];
      kind[entry] = lq_wait_kind[entry*WAIT_W+:WAIT_W];
      arg[entry] = lq_wait_arg[entry*WAIT_ARG_W+:WAIT_ARG_W];
      alloc0[entry] = alloc_lq_we0 && alloc_lq_idx0 == index;
      alloc1[entry] = alloc_lq_we1 && alloc_lq_idx1 == index;
      picked[entry] = (rp_lp0_pick && rp_lp0_pick_idx == index) || (rp_lp1_pick && rp_lp1_pick_idx == index);
      live = lq_valid[entry] && !lq_kill[entry];
      wait0[entry] = live && lp0_s3_valid && lp0_s3_idx == index && !lp0_s3_done;
      wait1[entry] = live && lp1_s3_valid && lp1_s3_idx == index && !lp1_s3_done;
      done[entry] = live && ((lp0_s3_valid && lp0_s3_idx == index && lp0_s3_done) ||
                             (lp1_s3_valid && lp1_s3_idx == index && lp1_s3_done));
      live = live && !alloc_lq_commit[entry];
      record0[entry] = live && lp0_s1_valid && lp0_s1_search && lp0_s1_idx == index && !lp0_s1_half;
      record1[entry] = live && lp1_s1_valid && lp1_s1_search && lp1_s1_idx == index && !lp1_s1_half;
      bounced[entry] = live && ((lp0_s0_bounce && pick0_seen && pick0_seen_idx == index) ||
                                (lp1_s0_bounce && pick1_seen && pick1_seen_idx == index));
      leaves[entry] = wait0[entry] || wait1[entry] || bounced[entry];
      leaves_known[entry] = (lp0_s3_wait_known && lp0_s3_idx == index) ||
          (lp1_s3_wait_known && lp1_s3_idx == index);
      settled[entry] = lq_valid[entry] && !lq_kill[entry] && !lq_waiting[entry] && !leaves_known[entry];
      kept[entry] = live;

      // halves of the entry
      line[entry] = lq_line[entry*LINE_W+:LINE_W];
      line2[entry] = lq_line2[entry*LINE_W+:LINE_W];
      first_lo[entry] = lq_start[entry*LINE_OFF_W+:LINE_OFF_W];
      first_hi[entry] = lq_split[entry] ? '1 : lq_end[entry*LINE_OFF_W+:LINE_OFF_W];
      second_hi[entry] = lq_end2[entry*LINE_OFF_W+:LINE_OFF_W];
      fwd_rob[entry] = lq_fwd_rob[entry*ROB_POS_W+:ROB_POS_W];

      // reverse search of the a1 store, half by half
      meet_first = line[entry] == sq_a1_line &&
          ranges_meet(first_lo[entry], first_hi[entry], sq_a1_start, store_first_hi);
      meet_store_second = sq_a1_split && line[entry] == sq_a1_line2 &&
          ranges_meet(first_lo[entry], first_hi[entry], '0, sq_a1_end2);
      meet_load_second = lq_split[entry] && line2[entry] == sq_a1_line &&
          ranges_meet('0, second_hi[entry], sq_a1_start, store_first_hi);
      meet_second = lq_split[entry] && sq_a1_split && line2[entry] == sq_a1_line2;
      found_a1[entry] = sq_a1_valid && lq_valid[entry] && lq_searched[entry] && mask[entry][sq_a1_idx] &&
          (meet_first || meet_store_second || meet_load_second || meet_second);
      forward_covers_a1[entry] = lq_fwd_valid[entry] && !lq_fwd_sb[entry] &&
          !rob_older(fwd_rob[entry], sq_a1_rob);
      forward_covers_a2[entry] = lq_fwd_valid[entry] && !lq_fwd_sb[entry] &&
          !rob_older(fwd_rob[entry], store_rob_a2);
      forward_covers_a3[entry] = lq_fwd_valid[entry] && !lq_fwd_sb[entry] &&
          !rob_older(fwd_rob[entry], store_rob_a3);
      performed_a1[entry] = found_a1[entry] && state[entry] == LQ_DONE && !forward_covers_a1[entry] && !lq_kill[entry];

      // coherence marks and the load-load check
      coh_match[entry] = coh_seen && lq_searched[entry] &&
          (line[entry] == coh_seen_line || (lq_split[entry] && line2[entry] == coh_seen_line));
      order0[entry] = lp0_s2_wr && live && !leaves[entry] && lq_searched[entry] && lq_marked[entry] &&
          rob_older(lp0_s2_rob, rob[entry]) &&
          (line[entry] == lp0_s2_line || (lq_split[entry] && line2[entry] == lp0_s2_line));
      order1[entry] = lp1_s2_wr && live && !leaves[entry] && lq_searched[entry] && lq_marked[entry] &&
          rob_older(lp1_s2_rob, rob[entry]) &&
          (line[entry] == lp1_s2_line || (lq_split[entry] && line2[entry] == lp1_s2_line));
    end
  end

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      // snapshot mask
      a_mask_range :
      assert property (@(posedge clk) disable iff (!rst_n) lq_valid[e] |-> sq_ahead(
          alloc_sq_head, sqpos[e]
      ) && (mask[e] & ~sq_range(
          alloc_sq_head, sqpos[e]
      )) == '0)
      else
        $error(
            "chl_lq: entry %0d mask %h names sq entries outside [head %h, own position %h)",
            e,
            $sampled(
                mask[e]
            ),
            $sampled(
                alloc_sq_head
            ),
            $sampled(
                sqpos[e]
            )
        );

      a_column_clear :
      assert property (@(posedge clk) disable iff (!rst_n) |alloc_sq_commit |=> (mask[e] & $past(
          alloc_sq_commit
      )) == '0)
      else $error("chl_lq: entry %0d keeps mask bits of committed sq entries", e);

      a_row_write0 :
      assert property (@(posedge clk) disable iff (!rst_n)
        alloc0[e] |=> lq_valid[e] && state[e] == LQ_ALLOC && rob[e] == $past(
          alloc_lq_rob0
      ) && sqpos[e] == $past(
          alloc_lq_sqpos0
      ) && mask[e] == ($past(
          alloc_lq_mask0
      ) & ~$past(
          alloc_sq_commit
      )))
      else $error("chl_lq: entry %0d not written as allocated by slot 0", e);

      a_row_write1 :
      assert property (@(posedge clk) disable iff (!rst_n)
        alloc1[e] |=> lq_valid[e] && state[e] == LQ_ALLOC && rob[e] == $past(
          alloc_lq_rob1
      ) && sqpos[e] == $past(
          alloc_lq_sqpos1
      ) && mask[e] == ($past(
          alloc_lq_mask1
      ) & ~$past(
          alloc_sq_commit
      )))
      else $error("chl_lq: entry %0d not written as allocated by slot 1", e);

      // state
      a_state_code :
      assert property (@(posedge clk) disable iff (!rst_n) state[e] <= LQ_DONE && lq_valid[e] == (state[e] != LQ_FREE))
      else
        $error(
            "chl_lq: entry %0d has state %0d with valid %0d",
            e,
            $sampled(
                state[e]
            ),
            $sampled(
                lq_valid[e]
            )
        );

      a_waiting :
      assert property (@(posedge clk) disable iff (!rst_n) lq_waiting[e] == (lq_valid[e] && state[e] == LQ_WAIT))
      else $error("chl_lq: lq_waiting[%0d] disagrees with state %0d", e, $sampled(state[e]));

      // the link bit of a row allocated in the cycle before is stale, and that row does not wait
      a_link :
      assert property (@(posedge clk) disable iff (!rst_n)
        !$past(alloc0[e] || alloc1[e]) |-> lq_link_mask[e] == mask[e][arg[e][SQ_IDX_W-1:0]])
      else $error("chl_lq: link bit of entry %0d differs from its mask bit", e);

      a_link_alloc :
      assert property (@(posedge clk) disable iff (!rst_n) alloc0[e] || alloc1[e] |=> !lq_waiting[e])
      else $error("chl_lq: entry %0d waits in the cycle after its allocation", e);

      a_addr_known :
      assert property (@(posedge clk) disable iff (!rst_n) lq_older_addr_known[e] == ((mask[e] & ~sq_addr_ready) == '0))
      else $error("chl_lq: older_addr_known of entry %0d is wrong", e);

      a_done_passed :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_valid[e] && (state[e] == LQ_DONE || lq_fwd_valid[e]) |-> lq_passed_s1[e])
      else $error("chl_lq: entry %0d is done or forwarded without passing s1", e);

      a_pick_to_pipe :
      assert property (@(posedge clk) disable iff (!rst_n) picked[e] |=> lq_valid[e] && state[e] == LQ_PIPE)
      else $error("chl_lq: picked entry %0d did not move to the pipe state", e);

      a_wait_write :
      assert property (@(posedge clk) disable iff (!rst_n)
        wait0[e] || wait1[e] |=>
          state[e] == LQ_WAIT && kind[e] == $past(
          wait0[e] ? lp0_s3_wait : lp1_s3_wait
      ) && arg[e] == $past(
          wait0[e] ? lp0_s3_wait_arg : lp1_s3_wait_arg
      ))
      else $error("chl_lq: entry %0d did not record its wait", e);

      a_done_write :
      assert property (@(posedge clk) disable iff (!rst_n) done[e] |=> state[e] == LQ_DONE)
      else $error("chl_lq: entry %0d not done after s3", e);

      // reverse search
      a_searched_state :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_searched[e] |-> lq_valid[e] && lq_passed_s1[e] && state[e] != LQ_WAIT && state[e] != LQ_ALLOC)
      else $error("chl_lq: entry %0d searched in state %0d", e, $sampled(state[e]));

      a_record :
      assert property (@(posedge clk) disable iff (!rst_n)
        record0[e] || record1[e] |=> lq_searched[e] && lq_split[e] == $past(
          record0[e] ? lp0_s1_split : lp1_s1_split
      ) && (!lq_split[e] || line2[e] == $past(
          record0[e] ? lp0_s1_line2 : lp1_s1_line2
      ) && second_hi[e] == $past(
          record0[e] ? lp0_s1_end2 : lp1_s1_end2
      )))
      else $error("chl_lq: first pass of entry %0d not recorded", e);

      a_leave :
      assert property (@(posedge clk) disable iff (!rst_n) leaves[e] |=> !lq_searched[e] && !lq_marked[e])
      else
        $error("chl_lq: entry %0d keeps its searched flag or mark on entering the wait state", e);

      a_bounce :
      assert property (@(posedge clk) disable iff (!rst_n) bounced[e] |=> lq_waiting[e] && kind[e] == WAIT_NONE)
      else $error("chl_lq: bounced entry %0d not back in the wait state", e);

      a_sl_searched :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_sl_cand[e] |-> lq_valid[e] && !lq_waiting[e] && ($past(
          found_a1[e]
      ) || $past(
          found_a1[e], 2
      )))
      else $error("chl_lq: store-load candidate %0d without a reverse search hit", e);

      a_sl_found :
      assert property (@(posedge clk) disable iff (!rst_n)
        settled[e] && !forward_covers_a2[e] && $past(
          found_a1[e] && !recent_split[e]
      ) |-> lq_sl_cand[e])
      else $error("chl_lq: reverse search hit on entry %0d gives no candidate in a2", e);

      a_sl_found_late :
      assert property (@(posedge clk) disable iff (!rst_n)
        settled[e] && !forward_covers_a3[e] && $past(
          kept[e]
      ) && $past(
          found_a1[e] && recent_split[e], 2
      ) |-> lq_sl_cand[e])
      else $error("chl_lq: reverse search hit on split entry %0d gives no candidate in a3", e);

      // a load that s3 sends to a wait in a2 or a3 is still a candidate, so the filter sees
      // registered state only
      a_sl_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_sl_cand[e] == (lq_valid[e] && !lq_waiting[e] && !leaves_known[e] && ($past(
          found_a1[e] && !recent_split[e]
      ) && !forward_covers_a2[e] || $past(
          found_a1[e] && recent_split[e], 2
      ) && $past(
          kept[e]
      ) && !forward_covers_a3[e])))
      else $error("chl_lq: store-load candidate %0d differs from the reverse search and filter", e);

      a_sl_late :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_sl_late[e] == (lq_sl_cand[e] && !($past(
          found_a1[e] && !recent_split[e]
      ) && !forward_covers_a2[e])))
      else $error("chl_lq: late flag of store-load candidate %0d is wrong", e);

      // acquire check of the op seen in the previous cycle
      a_acq_cand :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_acq_cand[e] == (acq_seen && lq_valid[e] && lq_searched[e] && lq_marked[e] &&
          rob_older(
          acq_seen_rob, rob[e]
      )))
      else $error("chl_lq: acquire candidate %0d is wrong", e);

      // a performed load hit in a1 is flushed from a3
      a_flush_a3 :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          performed_a1[e], 2
      ) && $past(
          !lq_kill[e]
      ) |-> fr_valid && (fr_rob == rob[e] || rob_older(
          fr_rob, rob[e]
      )))
      else $error("chl_lq: no flush request in a3 for performed entry %0d", e);

      // coherence marks
      a_mark_searched :
      assert property (@(posedge clk) disable iff (!rst_n) lq_marked[e] |-> lq_valid[e] && lq_searched[e])
      else $error("chl_lq: entry %0d marked without being searched", e);

      a_mark_set :
      assert property (@(posedge clk) disable iff (!rst_n)
        coh_match[e] && lq_valid[e] && !lq_kill[e] && !alloc_lq_commit[e] && !leaves[e] |=> lq_marked[e])
      else $error("chl_lq: entry %0d on the invalidated line not marked", e);

      a_mark_cause :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          lq_marked[e]
      ) && lq_marked[e] |-> $past(
          coh_match[e]
      ))
      else $error("chl_lq: entry %0d marked without a coherence request on its line", e);

      // load-load candidates
      a_ll0 :
      assert property (@(posedge clk) disable iff (!rst_n) lq_ll_cand0[e] == $past(order0[e]))
      else $error("chl_lq: load-load candidate %0d of pipe 0 is wrong", e);

      a_ll1 :
      assert property (@(posedge clk) disable iff (!rst_n) lq_ll_cand1[e] == $past(order1[e]))
      else $error("chl_lq: load-load candidate %0d of pipe 1 is wrong", e);

      // flush and commit
      a_kill :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_kill[e] == (fl_valid && lq_valid[e] && !rob_older(
          rob[e], fl_rob
      )))
      else
        $error(
            "chl_lq: lq_kill[%0d] wrong for rob %h and flush %h",
            e,
            $sampled(
                rob[e]
            ),
            $sampled(
                fl_rob
            )
        );

      a_kill_frees :
      assert property (@(posedge clk) disable iff (!rst_n) lq_kill[e] |=> !lq_valid[e] && state[e] == LQ_FREE)
      else $error("chl_lq: killed entry %0d not freed", e);

      a_commit_done :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_commit[e] |-> lq_valid[e] && state[e] == LQ_DONE)
      else $error("chl_lq: commit of entry %0d in state %0d", e, $sampled(state[e]));

      a_commit_frees :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_lq_commit[e] |=> !lq_valid[e])
      else $error("chl_lq: committed entry %0d not freed", e);
    end
  endgenerate

  // a wait that reads the argument was entered through s3, which wrote the argument
  logic [LQ_ENTRIES-1:0] arg_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arg_written <= '0;
    end else begin
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        if (alloc0[entry] || alloc1[entry]) arg_written[entry] <= 1'b0;
        else if (wait0[entry] || wait1[entry]) arg_written[entry] <= 1'b1;
      end
    end
  end

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_argument
      a_arg_written :
      assert property (@(posedge clk) disable iff (!rst_n)
        lq_waiting[e] && kind[e] != WAIT_NONE |-> arg_written[e])
      else $error("chl_lq: entry %0d waits on kind %0d with an argument no wait wrote", e, kind[e]);
    end
  endgenerate

  // candidate rules taken by the flush request
  logic [LQ_ENTRIES-1:0] candidate;
  logic [LQ_ENTRIES-1:0] candidate_in_order;
  logic [ ROB_POS_W-1:0] candidate_distance [LQ_ENTRIES];

  // each candidate against the nearest older one, walking from the lq head
  always_comb begin
    logic have_older;
    logic [ROB_POS_W-1:0] older_rob;
    int index;
    have_older = 1'b0;
    older_rob  = '0;
    candidate  = lq_sl_cand | lq_ll_cand0 | lq_ll_cand1 | lq_acq_cand;
    for (int step = 0; step < LQ_ENTRIES; step++) begin
      index = int'(alloc_lq_head[LQ_IDX_W-1:0]) + step;
      if (index >= LQ_ENTRIES) index = index - LQ_ENTRIES;
      candidate_in_order[index] = !have_older || rob_older(older_rob, rob[index]);
      candidate_distance[index] = rob[index] - rob_head;
      if (candidate[index]) begin
        have_older = 1'b1;
        older_rob  = rob[index];
      end
    end
  end

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_candidate
      a_cand_live :
      assert property (@(posedge clk) disable iff (!rst_n) candidate[e] |-> lq_valid[e])
      else $error("chl_lq: candidate %0d is not a valid entry", e);

      a_cand_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n) candidate[e] |-> candidate_distance[e] < 9'd256)
      else
        $error(
            "chl_lq: candidate %0d at rob %h is not in flight from %h",
            e,
            $sampled(
                rob[e]
            ),
            $sampled(
                rob_head
            )
        );

      a_cand_kill :
      assert property (@(posedge clk) disable iff (!rst_n)
        candidate[e] |-> lq_kill[e] == (fl_valid && !rob_older(
          rob[e], fl_rob
      )))
      else $error("chl_lq: kill of candidate %0d disagrees with the flush", e);

      a_cand_order :
      assert property (@(posedge clk) disable iff (!rst_n) candidate[e] |-> candidate_in_order[e])
      else $error("chl_lq: candidate %0d is older than a candidate nearer the lq head", e);
    end
  endgenerate

endmodule

bind chl_lq chl_lq_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_lq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_lq_we0(alloc_lq_we0),
    .alloc_lq_idx0(alloc_lq_idx0),
    .alloc_lq_rob0(alloc_lq_rob0),
    .alloc_lq_op0(alloc_lq_op0),
    .alloc_lq_sqpos0(alloc_lq_sqpos0),
    .alloc_lq_mask0(alloc_lq_mask0),
    .alloc_lq_we1(alloc_lq_we1),
    .alloc_lq_idx1(alloc_lq_idx1),
    .alloc_lq_rob1(alloc_lq_rob1),
    .alloc_lq_op1(alloc_lq_op1),
    .alloc_lq_sqpos1(alloc_lq_sqpos1),
    .alloc_lq_mask1(alloc_lq_mask1),
    .alloc_lq_commit(alloc_lq_commit),
    .alloc_sq_commit(alloc_sq_commit),
    .fl_valid(fl_valid),
    .fl_rob(fl_rob),
    .lq_kill(lq_kill),
    .coh_valid(coh_valid),
    .coh_ready(coh_ready),
    .coh_line(coh_line),
    .coh_kind(coh_kind),
    .lp0_s0_idx(lp0_s0_idx),
    .lq_lp0_rd_rob(lq_lp0_rd_rob),
    .lq_lp0_rd_op(lq_lp0_rd_op),
    .lq_lp0_rd_mask(lq_lp0_rd_mask),
    .lq_lp0_rd_sqpos(lq_lp0_rd_sqpos),
    .lq_lp0_rd_line(lq_lp0_rd_line),
    .lq_lp0_rd_start(lq_lp0_rd_start),
    .lq_lp0_rd_end(lq_lp0_rd_end),
    .lq_lp0_rd_split(lq_lp0_rd_split),
    .lq_lp0_rd_line2(lq_lp0_rd_line2),
    .lq_lp0_rd_end2(lq_lp0_rd_end2),
    .lp0_s0_bounce(lp0_s0_bounce),
    .lp0_s1_valid(lp0_s1_valid),
    .lp0_s1_search(lp0_s1_search),
    .lp0_s1_idx(lp0_s1_idx),
    .lp0_s1_line(lp0_s1_line),
    .lp0_s1_start(lp0_s1_start),
    .lp0_s1_end(lp0_s1_end),
    .lp0_s1_split(lp0_s1_split),
    .lp0_s1_line2(lp0_s1_line2),
    .lp0_s1_end2(lp0_s1_end2),
    .lp0_s1_half(lp0_s1_half),
    .lp0_s2_wr(lp0_s2_wr),
    .lp0_s2_idx(lp0_s2_idx),
    .lp0_s2_fwd_valid(lp0_s2_fwd_valid),
    .lp0_s2_fwd_sb(lp0_s2_fwd_sb),
    .lp0_s2_fwd_rob(lp0_s2_fwd_rob),
    .lp0_s2_line(lp0_s2_line),
    .lp0_s3_valid(lp0_s3_valid),
    .lp0_s3_idx(lp0_s3_idx),
    .lp0_s3_done(lp0_s3_done),
    .lp0_s3_wait(lp0_s3_wait),
    .lp0_s3_wait_arg(lp0_s3_wait_arg),
    .lp1_s0_idx(lp1_s0_idx),
    .lq_lp1_rd_rob(lq_lp1_rd_rob),
    .lq_lp1_rd_op(lq_lp1_rd_op),
    .lq_lp1_rd_mask(lq_lp1_rd_mask),
    .lq_lp1_rd_sqpos(lq_lp1_rd_sqpos),
    .lq_lp1_rd_line(lq_lp1_rd_line),
    .lq_lp1_rd_start(lq_lp1_rd_start),
    .lq_lp1_rd_end(lq_lp1_rd_end),
    .lq_lp1_rd_split(lq_lp1_rd_split),
    .lq_lp1_rd_line2(lq_lp1_rd_line2),
    .lq_lp1_rd_end2(lq_lp1_rd_end2),
    .lp1_s0_bounce(lp1_s0_bounce),
    .lp1_s1_valid(lp1_s1_valid),
    .lp1_s1_search(lp1_s1_search),
    .lp1_s1_idx(lp1_s1_idx),
    .lp1_s1_line(lp1_s1_line),
    .lp1_s1_start(lp1_s1_start),
    .lp1_s1_end(lp1_s1_end),
    .lp1_s1_split(lp1_s1_split),
    .lp1_s1_line2(lp1_s1_line2),
    .lp1_s1_end2(lp1_s1_end2),
    .lp1_s1_half(lp1_s1_half),
    .lp1_s2_wr(lp1_s2_wr),
    .lp1_s2_idx(lp1_s2_idx),
    .lp1_s2_fwd_valid(lp1_s2_fwd_valid),
    .lp1_s2_fwd_sb(lp1_s2_fwd_sb),
    .lp1_s2_fwd_rob(lp1_s2_fwd_rob),
    .lp1_s2_line(lp1_s2_line),
    .lp1_s3_valid(lp1_s3_valid),
    .lp1_s3_idx(lp1_s3_idx),
    .lp1_s3_done(lp1_s3_done),
    .lp1_s3_wait(lp1_s3_wait),
    .lp1_s3_wait_arg(lp1_s3_wait_arg),
    .rp_lp0_pick(rp_lp0_pick),
    .rp_lp0_pick_idx(rp_lp0_pick_idx),
    .rp_lp1_pick(rp_lp1_pick),
    .rp_lp1_pick_idx(rp_lp1_pick_idx),
    .sq_addr_ready(sq_addr_ready),
    .sq_a1_valid(sq_a1_valid),
    .sq_a1_idx(sq_a1_idx),
    .sq_a1_rob(sq_a1_rob),
    .sq_a1_line(sq_a1_line),
    .sq_a1_start(sq_a1_start),
    .sq_a1_end(sq_a1_end),
    .sq_a1_split(sq_a1_split),
    .sq_a1_line2(sq_a1_line2),
    .sq_a1_end2(sq_a1_end2),
    .lq_waiting(lq_waiting),
    .lq_wait_kind(lq_wait_kind),
    .lq_wait_arg(lq_wait_arg),
    .lq_link_mask(lq_link_mask),
    .lq_older_addr_known(lq_older_addr_known),
    .lq_sl_cand(lq_sl_cand),
    .lq_ll_cand0(lq_ll_cand0),
    .lq_ll_cand1(lq_ll_cand1),
    .lq_valid(lq_valid),
    .lq_state(lq_state),
    .lq_rob(lq_rob),
    .lq_sqpos(lq_sqpos),
    .lq_mask(lq_mask),
    .lq_passed_s1(lq_passed_s1),
    .lq_fwd_valid(lq_fwd_valid),
    .lq_fwd_sb(lq_fwd_sb),
    .lq_fwd_rob(lq_fwd_rob),
    .lq_line(lq_line),
    .lq_start(lq_start),
    .lq_end(lq_end),
    .lq_split(lq_split),
    .lq_line2(lq_line2),
    .lq_end2(lq_end2),
    .lq_searched(lq_searched),
    .lq_marked(lq_marked),
    .alloc_sq_head(chl_lsq.alloc_sq_head),
    .fr_valid(chl_lsq.fr_valid),
    .fr_rob(chl_lsq.fr_rob),
    .rp_lp0_pick_oh(rp_lp0_pick_oh),
    .rp_lp1_pick_oh(rp_lp1_pick_oh),
    .lq_sl_late(lq_sl_late),
    .at_acq_valid(at_acq_valid),
    .at_acq_rob(at_acq_rob),
    .lq_acq_cand(lq_acq_cand),
    .lp0_s3_wait_known(lp0_s3_wait_known),
    .lp1_s3_wait_known(lp1_s3_wait_known),
    .alloc_lq_head(chl_lsq.alloc_lq_head),
    .rob_head(chl_lsq.rob_head)
);
