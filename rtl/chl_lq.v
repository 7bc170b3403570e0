module chl_lq (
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
    lq_rob,
    rp_lp0_pick_oh,
    rp_lp1_pick_oh,
    lq_sl_late,
    at_acq_valid,
    at_acq_rob,
    lq_acq_cand,
    lp0_s3_wait_known,
    lp1_s3_wait_known
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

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
  output [LQ_ENTRIES-1:0] lq_kill;

  // coherence
  input coh_valid;
  output coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;

  // load pipe 0
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  output [ROB_POS_W-1:0] lq_lp0_rd_rob;
  output [OP_W-1:0] lq_lp0_rd_op;
  output [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  output [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  output [LINE_W-1:0] lq_lp0_rd_line;
  output [LINE_OFF_W-1:0] lq_lp0_rd_start;
  output [LINE_OFF_W-1:0] lq_lp0_rd_end;
  output lq_lp0_rd_split;
  output [LINE_W-1:0] lq_lp0_rd_line2;
  output [LINE_OFF_W-1:0] lq_lp0_rd_end2;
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
  output [ROB_POS_W-1:0] lq_lp1_rd_rob;
  output [OP_W-1:0] lq_lp1_rd_op;
  output [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  output [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  output [LINE_W-1:0] lq_lp1_rd_line;
  output [LINE_OFF_W-1:0] lq_lp1_rd_start;
  output [LINE_OFF_W-1:0] lq_lp1_rd_end;
  output lq_lp1_rd_split;
  output [LINE_W-1:0] lq_lp1_rd_line2;
  output [LINE_OFF_W-1:0] lq_lp1_rd_end2;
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
  output [LQ_ENTRIES-1:0] lq_waiting;
  output [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  output [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  output [LQ_ENTRIES-1:0] lq_link_mask;
  output [LQ_ENTRIES-1:0] lq_older_addr_known;

  // store address pipe
  input sq_a1_valid;
  input [SQ_IDX_W-1:0] sq_a1_idx;
  input [ROB_POS_W-1:0] sq_a1_rob;
  input [LINE_W-1:0] sq_a1_line;
  input [LINE_OFF_W-1:0] sq_a1_start;
  input [LINE_OFF_W-1:0] sq_a1_end;
  input sq_a1_split;
  input [LINE_W-1:0] sq_a1_line2;
  input [LINE_OFF_W-1:0] sq_a1_end2;

  // ordering candidates
  output [LQ_ENTRIES-1:0] lq_sl_cand;
  output [LQ_ENTRIES-1:0] lq_ll_cand0;
  output [LQ_ENTRIES-1:0] lq_ll_cand1;
  output [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;

  // one-hot picks
  input [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  input [LQ_ENTRIES-1:0] rp_lp1_pick_oh;

  // candidates held to a3
  output [LQ_ENTRIES-1:0] lq_sl_late;

  // acquire check
  input at_acq_valid;
  input [ROB_POS_W-1:0] at_acq_rob;
  output [LQ_ENTRIES-1:0] lq_acq_cand;

  // s3 waits known before the l1d response
  input lp0_s3_wait_known;
  input lp1_s3_wait_known;

  `include "chl_age.vh"

  // entry states
  localparam LQ_STATE_W = 3;
  localparam LQ_FREE = 3'd0;
  localparam LQ_ALLOC = 3'd1;
  localparam LQ_PIPE = 3'd2;
  localparam LQ_WAIT = 3'd3;
  localparam LQ_DONE = 3'd4;

  reg coh_ready;
  reg [ROB_POS_W-1:0] lq_lp0_rd_rob;
  reg [OP_W-1:0] lq_lp0_rd_op;
  reg [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  reg [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  reg [LINE_W-1:0] lq_lp0_rd_line;
  reg [LINE_OFF_W-1:0] lq_lp0_rd_start;
  reg [LINE_OFF_W-1:0] lq_lp0_rd_end;
  reg lq_lp0_rd_split;
  reg [LINE_W-1:0] lq_lp0_rd_line2;
  reg [LINE_OFF_W-1:0] lq_lp0_rd_end2;
  reg [ROB_POS_W-1:0] lq_lp1_rd_rob;
  reg [OP_W-1:0] lq_lp1_rd_op;
  reg [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  reg [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  reg [LINE_W-1:0] lq_lp1_rd_line;
  reg [LINE_OFF_W-1:0] lq_lp1_rd_start;
  reg [LINE_OFF_W-1:0] lq_lp1_rd_end;
  reg lq_lp1_rd_split;
  reg [LINE_W-1:0] lq_lp1_rd_line2;
  reg [LINE_OFF_W-1:0] lq_lp1_rd_end2;
  reg [LQ_ENTRIES-1:0] lq_ll_cand0;
  reg [LQ_ENTRIES-1:0] lq_ll_cand1;

  // entry fields, flattened by entry
  wire [LQ_ENTRIES-1:0] lq_valid;
  wire [LQ_ENTRIES*LQ_STATE_W-1:0] lq_state;
  wire [LQ_ENTRIES*OP_W-1:0] lq_op;
  wire [LQ_ENTRIES*SQ_PTR_W-1:0] lq_sqpos;
  wire [LQ_ENTRIES*SQ_ENTRIES-1:0] lq_mask;
  wire [LQ_ENTRIES*LINE_W-1:0] lq_line;
  wire [LQ_ENTRIES*LINE_OFF_W-1:0] lq_start;
  wire [LQ_ENTRIES*LINE_OFF_W-1:0] lq_end;
  wire [LQ_ENTRIES-1:0] lq_split;
  wire [LQ_ENTRIES*LINE_W-1:0] lq_line2;
  wire [LQ_ENTRIES*LINE_OFF_W-1:0] lq_end2;
  wire [LQ_ENTRIES-1:0] lq_passed_s1;
  wire [LQ_ENTRIES-1:0] lq_searched;
  wire [LQ_ENTRIES-1:0] lq_marked;
  wire [LQ_ENTRIES-1:0] lq_fwd_valid;
  wire [LQ_ENTRIES-1:0] lq_fwd_sb;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] lq_fwd_rob;
  wire [LQ_ENTRIES-1:0] lq_rd0_sel;
  wire [LQ_ENTRIES-1:0] lq_rd1_sel;
  wire [LQ_ENTRIES-1:0] lq_s1_sel0;
  wire [LQ_ENTRIES-1:0] lq_s1_sel1;

  // reverse search of the store in a1, filtered in a2
  wire [SQ_ENTRIES-1:0] lq_store_oh_a1 = {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << sq_a1_idx;
  wire [LINE_OFF_W-1:0] lq_store_end_a1 = sq_a1_end | {LINE_OFF_W{sq_a1_split}};
  wire [LQ_ENTRIES-1:0] lq_hit_a1;
  wire [LQ_ENTRIES-1:0] lq_late_a1;
  reg [LQ_ENTRIES-1:0] lq_hit_a2;
  reg [LQ_ENTRIES-1:0] lq_late_a2;
  reg [LQ_ENTRIES-1:0] lq_late_a3;
  reg [ROB_POS_W-1:0] lq_store_rob_a2;
  reg [ROB_POS_W-1:0] lq_store_rob_a3;
  wire [LQ_ENTRIES-1:0] lq_live;

  // The SQ ops that commit in a cycle are cleared from the mask rows one cycle later, on the
  // read side, to keep the commit off the row writes. The rows read the same as with a clear
  // on the write side.
  reg [SQ_ENTRIES-1:0] lq_sq_commit_q;

  // acquire op of the previous cycle
  reg lq_acq_seen;
  reg [ROB_POS_W-1:0] lq_acq_rob;

  // coherence transfer of the previous cycle
  reg lq_coh_seen;
  reg [LINE_W-1:0] lq_coh_line;

  // load-load check of the s2 loads
  reg [ROB_POS_W-1:0] lq_lp0_s1_rob;
  reg [ROB_POS_W-1:0] lq_lp1_s1_rob;
  reg [ROB_POS_W-1:0] lq_lp0_s2_rob;
  reg [ROB_POS_W-1:0] lq_lp1_s2_rob;
  wire [LQ_ENTRIES-1:0] lq_ll_next0;
  wire [LQ_ENTRIES-1:0] lq_ll_next1;

  // picks of the previous cycle, returned on a bounce
  reg lq_pick0_s0;
  reg [LQ_IDX_W-1:0] lq_pick0_idx_s0;
  reg lq_pick1_s0;
  reg [LQ_IDX_W-1:0] lq_pick1_idx_s0;

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] ENTRY = e;

      reg valid;
      reg [LQ_STATE_W-1:0] state;
      reg [ROB_POS_W-1:0] rob;
      reg [OP_W-1:0] op;
      reg [SQ_PTR_W-1:0] sqpos;
      reg [SQ_ENTRIES-1:0] mask_stored;
      reg [LINE_W-1:0] line;
      reg [LINE_OFF_W-1:0] start;
      reg [LINE_OFF_W-1:0] last;
      reg split;
      reg [LINE_W-1:0] line2;
      reg [LINE_OFF_W-1:0] last2;
      reg passed_s1;
      reg searched;
      reg split_recent;
      reg marked;
      reg fwd_valid;
      reg fwd_sb;
      reg [ROB_POS_W-1:0] fwd_rob;
      reg [WAIT_W-1:0] wait_kind;
      reg [WAIT_ARG_W-1:0] wait_arg;
      reg link;

      // write port decode
      wire kill = fl_valid & valid & ~rob_older(rob, fl_rob);
      wire live = valid & ~kill & ~alloc_lq_commit[e];
      wire alloc0 = alloc_lq_we0 & (alloc_lq_idx0 == ENTRY);
      wire alloc1 = alloc_lq_we1 & (alloc_lq_idx1 == ENTRY);
      wire s1_0 = valid & lp0_s1_valid & lq_s1_sel0[e];
      wire s1_1 = valid & lp1_s1_valid & lq_s1_sel1[e];
      wire record_0 = s1_0 & lp0_s1_search & ~lp0_s1_half;
      wire record_1 = s1_1 & lp1_s1_search & ~lp1_s1_half;
      wire s2_0 = valid & lp0_s2_wr & (lp0_s2_idx == ENTRY);
      wire s2_1 = valid & lp1_s2_wr & (lp1_s2_idx == ENTRY);
      wire s3_0 = valid & lp0_s3_valid & (lp0_s3_idx == ENTRY);
      wire s3_1 = valid & lp1_s3_valid & (lp1_s3_idx == ENTRY);
      wire pick = valid & (rp_lp0_pick_oh[e] | rp_lp1_pick_oh[e]);
      wire bounce = valid & ((lp0_s0_bounce & lq_pick0_s0 & (lq_pick0_idx_s0 == ENTRY)) |
                            (lp1_s0_bounce & lq_pick1_s0 & (lq_pick1_idx_s0 == ENTRY)));
      wire wait_0 = s3_0 & ~lp0_s3_done;
      wire wait_1 = s3_1 & ~lp1_s3_done;
      wire to_wait = wait_0 | wait_1 | bounce;
      wire waiting = lq_valid[e] & (lq_state[e*LQ_STATE_W+:LQ_STATE_W] == LQ_WAIT);

      // mask row and link bit
      wire [SQ_ENTRIES-1:0] mask = mask_stored & ~lq_sq_commit_q;
      wire [SQ_ENTRIES-1:0] mask_written = alloc0 ? alloc_lq_mask0 : alloc1 ? alloc_lq_mask1 : mask;
      wire [WAIT_ARG_W-1:0] arg_next = wait_0 ? lp0_s3_wait_arg : wait_1 ? lp1_s3_wait_arg : wait_arg;

      // reverse search, every half of the load against every half of the store
      wire [LINE_OFF_W-1:0] first_end = last | {LINE_OFF_W{split}};
      wire first_first = (line == sq_a1_line) & (start <= lq_store_end_a1) & (sq_a1_start <= first_end);
      wire first_second = sq_a1_split & (line == sq_a1_line2) & (start <= sq_a1_end2);
      wire second_first = split & (line2 == sq_a1_line) & (sq_a1_start <= last2);
      wire second_second = split & sq_a1_split & (line2 == sq_a1_line2);
      wire overlap_a1 = first_first | first_second | second_first | second_second;
      wire hit_a1 = sq_a1_valid & valid & searched & |(mask & lq_store_oh_a1) & overlap_a1;

      // a2 and a3 filters from registered state only. A load that s3 sends to a wait on this
      // cycle's l1d response stays a candidate, because the response comes too late for the pick.
      // A flush in this cycle is left to the replay, which drops the oldest candidate when it is killed
      wire leaves_known = (lp0_s3_wait_known & (lp0_s3_idx == ENTRY)) |
          (lp1_s3_wait_known & (lp1_s3_idx == ENTRY));
      wire forward_younger_a2 = fwd_valid & ~fwd_sb & ~rob_older(fwd_rob, lq_store_rob_a2);
      wire forward_younger_a3 = fwd_valid & ~fwd_sb & ~rob_older(fwd_rob, lq_store_rob_a3);
      wire settled = valid & ~waiting & ~leaves_known;
      wire candidate_a2 = lq_hit_a2[e] & ~forward_younger_a2;
      wire candidate_a3 = lq_late_a3[e] & ~forward_younger_a3;

      // coherence mark and load-load check
      wire coh_hit = lq_coh_seen & searched & ((line == lq_coh_line) | (split & (line2 == lq_coh_line)));
      wire same_line0 = (line == lp0_s2_line) | (split & (line2 == lp0_s2_line));
      wire same_line1 = (line == lp1_s2_line) | (split & (line2 == lp1_s2_line));
      wire ordered = live & ~to_wait & lq_searched[e] & lq_marked[e];

      // The write decodes above leave out the kill and the commit, which the state block applies
      // last. A row that is freed can still take a wait or a payload write, which is harmless
      // because it is rewritten when it is allocated again.

      // The link bit is registered from the next argument, which keeps the 64:1 mask mux off the
      // reissue pick path. It selects from the held row, not the row written at dispatch, because a
      // row just allocated has no wait. Its link bit is stale for that one cycle only.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_stored <= {SQ_ENTRIES{1'b0}};
          link <= 1'b0;
        end else begin
          mask_stored <= mask_written;
          link <= mask[arg_next[SQ_IDX_W-1:0]];
        end
      end

      // wait record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_kind <= WAIT_NONE;
        end else if (bounce) begin
          wait_kind <= WAIT_NONE;
        end else if (wait_0 | wait_1) begin
          wait_kind <= wait_0 ? lp0_s3_wait : lp1_s3_wait;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_arg <= {WAIT_ARG_W{1'b0}};
        end else if (wait_0 | wait_1) begin
          wait_arg <= arg_next;
        end
      end

      // state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          state <= LQ_FREE;
          passed_s1 <= 1'b0;
          searched <= 1'b0;
          split_recent <= 1'b0;
          marked <= 1'b0;
          split <= 1'b0;
          fwd_valid <= 1'b0;
        end else if (kill | alloc_lq_commit[e]) begin
          valid <= 1'b0;
          state <= LQ_FREE;
          searched <= 1'b0;
          split_recent <= 1'b0;
          marked <= 1'b0;
        end else if (alloc0 | alloc1) begin
          valid <= 1'b1;
          state <= LQ_ALLOC;
          passed_s1 <= 1'b0;
          searched <= 1'b0;
          split_recent <= 1'b0;
          marked <= 1'b0;
          split <= 1'b0;
          fwd_valid <= 1'b0;
        end else begin
          split_recent <= 1'b0;
          if (pick | s1_0 | s1_1) begin
            state <= LQ_PIPE;
          end
          if (pick) begin
            fwd_valid <= 1'b0;
          end
          if (s1_0 | s1_1) begin
            passed_s1 <= 1'b1;
          end
          if (record_0 | record_1) begin
            searched <= 1'b1;
            split <= record_0 ? lp0_s1_split : lp1_s1_split;
            split_recent <= record_0 ? lp0_s1_split : lp1_s1_split;
          end
          if (coh_hit) begin
            marked <= 1'b1;
          end
          if (s2_0 | s2_1) begin
            fwd_valid <= s2_0 ? lp0_s2_fwd_valid : lp1_s2_fwd_valid;
          end
          if (s3_0 | s3_1) begin
            state <= (s3_0 ? lp0_s3_done : lp1_s3_done) ? LQ_DONE : LQ_WAIT;
          end
          if (bounce) begin
            state <= LQ_WAIT;
          end
          if (to_wait) begin
            searched <= 1'b0;
            marked   <= 1'b0;
          end
        end
      end

      // payload
      always @(posedge clk) begin
        if (alloc0 | alloc1) begin
          rob <= alloc0 ? alloc_lq_rob0 : alloc_lq_rob1;
          op <= alloc0 ? alloc_lq_op0 : alloc_lq_op1;
          sqpos <= alloc0 ? alloc_lq_sqpos0 : alloc_lq_sqpos1;
        end
        if (record_0 | record_1) begin
          line  <= record_0 ? lp0_s1_line : lp1_s1_line;
          start <= record_0 ? lp0_s1_start : lp1_s1_start;
          last  <= record_0 ? lp0_s1_end : lp1_s1_end;
          line2 <= record_0 ? lp0_s1_line2 : lp1_s1_line2;
          last2 <= record_0 ? lp0_s1_end2 : lp1_s1_end2;
        end
        if (s2_0 | s2_1) begin
          fwd_sb  <= s2_0 ? lp0_s2_fwd_sb : lp1_s2_fwd_sb;
          fwd_rob <= s2_0 ? lp0_s2_fwd_rob : lp1_s2_fwd_rob;
        end
      end

      // flattened views
      assign lq_valid[e] = valid;
      assign lq_state[e*LQ_STATE_W+:LQ_STATE_W] = state;
      assign lq_rob[e*ROB_POS_W+:ROB_POS_W] = rob;
      assign lq_op[e*OP_W+:OP_W] = op;
      assign lq_sqpos[e*SQ_PTR_W+:SQ_PTR_W] = sqpos;
      assign lq_mask[e*SQ_ENTRIES+:SQ_ENTRIES] = mask;
      assign lq_line[e*LINE_W+:LINE_W] = line;
      assign lq_start[e*LINE_OFF_W+:LINE_OFF_W] = start;
      assign lq_end[e*LINE_OFF_W+:LINE_OFF_W] = last;
      assign lq_split[e] = split;
      assign lq_line2[e*LINE_W+:LINE_W] = line2;
      assign lq_end2[e*LINE_OFF_W+:LINE_OFF_W] = last2;
      assign lq_passed_s1[e] = passed_s1;
      assign lq_searched[e] = searched;
      assign lq_marked[e] = marked;
      assign lq_fwd_valid[e] = fwd_valid;
      assign lq_fwd_sb[e] = fwd_sb;
      assign lq_fwd_rob[e*ROB_POS_W+:ROB_POS_W] = fwd_rob;
      assign lq_rd0_sel[e] = lp0_s0_idx == ENTRY;
      assign lq_rd1_sel[e] = lp1_s0_idx == ENTRY;
      assign lq_s1_sel0[e] = lp0_s1_idx == ENTRY;
      assign lq_s1_sel1[e] = lp1_s1_idx == ENTRY;

      // flush and wait outputs
      assign lq_kill[e] = kill;
      assign lq_live[e] = live;
      assign lq_waiting[e] = waiting;
      assign lq_wait_kind[e*WAIT_W+:WAIT_W] = wait_kind;
      assign lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W] = wait_arg;
      assign lq_link_mask[e] = link & ~lq_sq_commit_q[wait_arg[SQ_IDX_W-1:0]];
      assign lq_older_addr_known[e] = ~|(mask & ~sq_addr_ready);

      // a line-crossing load whose first pass was in s1 in the a0 cycle records its forward source
      // one cycle after a2, so its candidate is held to a3
      assign lq_hit_a1[e] = hit_a1 & ~split_recent;
      assign lq_late_a1[e] = hit_a1 & split_recent;

      // ordering candidates
      assign lq_sl_cand[e] = settled & (candidate_a2 | candidate_a3);
      assign lq_sl_late[e] = settled & candidate_a3 & ~candidate_a2;
      assign lq_acq_cand[e] = lq_acq_seen & marked & rob_older(lq_acq_rob, rob);
      assign lq_ll_next0[e] = ordered & lp0_s2_wr & same_line0 & rob_older(lq_lp0_s2_rob, rob);
      assign lq_ll_next1[e] = ordered & lp1_s2_wr & same_line1 & rob_older(lq_lp1_s2_rob, rob);
    end
  endgenerate

  // s0 read ports
  integer entry;

  always @(*) begin
    lq_lp0_rd_rob = {ROB_POS_W{1'b0}};
    lq_lp0_rd_op = {OP_W{1'b0}};
    lq_lp0_rd_mask = {SQ_ENTRIES{1'b0}};
    lq_lp0_rd_sqpos = {SQ_PTR_W{1'b0}};
    lq_lp0_rd_line = {LINE_W{1'b0}};
    lq_lp0_rd_start = {LINE_OFF_W{1'b0}};
    lq_lp0_rd_end = {LINE_OFF_W{1'b0}};
    lq_lp0_rd_split = 1'b0;
    lq_lp0_rd_line2 = {LINE_W{1'b0}};
    lq_lp0_rd_end2 = {LINE_OFF_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      lq_lp0_rd_rob = lq_lp0_rd_rob | ({ROB_POS_W{lq_rd0_sel[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      lq_lp0_rd_op = lq_lp0_rd_op | ({OP_W{lq_rd0_sel[entry]}} & lq_op[entry*OP_W+:OP_W]);
      lq_lp0_rd_mask = lq_lp0_rd_mask |
          ({SQ_ENTRIES{lq_rd0_sel[entry]}} & lq_mask[entry*SQ_ENTRIES+:SQ_ENTRIES]);
      lq_lp0_rd_sqpos = lq_lp0_rd_sqpos | ({SQ_PTR_W{lq_rd0_sel[entry]}} & lq_sqpos[entry*SQ_PTR_W+:SQ_PTR_W]);
      lq_lp0_rd_line = lq_lp0_rd_line | ({LINE_W{lq_rd0_sel[entry]}} & lq_line[entry*LINE_W+:LINE_W]);
      lq_lp0_rd_start = lq_lp0_rd_start |
          ({LINE_OFF_W{lq_rd0_sel[entry]}} & lq_start[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp0_rd_end = lq_lp0_rd_end | ({LINE_OFF_W{lq_rd0_sel[entry]}} & lq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp0_rd_split = lq_lp0_rd_split | (lq_rd0_sel[entry] & lq_split[entry]);
      lq_lp0_rd_line2 = lq_lp0_rd_line2 | ({LINE_W{lq_rd0_sel[entry]}} & lq_line2[entry*LINE_W+:LINE_W]);
      lq_lp0_rd_end2 = lq_lp0_rd_end2 | ({LINE_OFF_W{lq_rd0_sel[entry]}} & lq_end2[entry*LINE_OFF_W+:LINE_OFF_W]);
    end
  end

  always @(*) begin
    lq_lp1_rd_rob = {ROB_POS_W{1'b0}};
    lq_lp1_rd_op = {OP_W{1'b0}};
    lq_lp1_rd_mask = {SQ_ENTRIES{1'b0}};
    lq_lp1_rd_sqpos = {SQ_PTR_W{1'b0}};
    lq_lp1_rd_line = {LINE_W{1'b0}};
    lq_lp1_rd_start = {LINE_OFF_W{1'b0}};
    lq_lp1_rd_end = {LINE_OFF_W{1'b0}};
    lq_lp1_rd_split = 1'b0;
    lq_lp1_rd_line2 = {LINE_W{1'b0}};
    lq_lp1_rd_end2 = {LINE_OFF_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      lq_lp1_rd_rob = lq_lp1_rd_rob | ({ROB_POS_W{lq_rd1_sel[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      lq_lp1_rd_op = lq_lp1_rd_op | ({OP_W{lq_rd1_sel[entry]}} & lq_op[entry*OP_W+:OP_W]);
      lq_lp1_rd_mask = lq_lp1_rd_mask |
          ({SQ_ENTRIES{lq_rd1_sel[entry]}} & lq_mask[entry*SQ_ENTRIES+:SQ_ENTRIES]);
      lq_lp1_rd_sqpos = lq_lp1_rd_sqpos | ({SQ_PTR_W{lq_rd1_sel[entry]}} & lq_sqpos[entry*SQ_PTR_W+:SQ_PTR_W]);
      lq_lp1_rd_line = lq_lp1_rd_line | ({LINE_W{lq_rd1_sel[entry]}} & lq_line[entry*LINE_W+:LINE_W]);
      lq_lp1_rd_start = lq_lp1_rd_start |
          ({LINE_OFF_W{lq_rd1_sel[entry]}} & lq_start[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp1_rd_end = lq_lp1_rd_end | ({LINE_OFF_W{lq_rd1_sel[entry]}} & lq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp1_rd_split = lq_lp1_rd_split | (lq_rd1_sel[entry] & lq_split[entry]);
      lq_lp1_rd_line2 = lq_lp1_rd_line2 | ({LINE_W{lq_rd1_sel[entry]}} & lq_line2[entry*LINE_W+:LINE_W]);
      lq_lp1_rd_end2 = lq_lp1_rd_end2 | ({LINE_OFF_W{lq_rd1_sel[entry]}} & lq_end2[entry*LINE_OFF_W+:LINE_OFF_W]);
    end
  end

  // rob of each s1 load, for its load-load check in s2
  always @(*) begin
    lq_lp0_s1_rob = {ROB_POS_W{1'b0}};
    lq_lp1_s1_rob = {ROB_POS_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      lq_lp0_s1_rob = lq_lp0_s1_rob | ({ROB_POS_W{lq_s1_sel0[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      lq_lp1_s1_rob = lq_lp1_s1_rob | ({ROB_POS_W{lq_s1_sel1[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
    end
  end

  always @(posedge clk) begin
    lq_lp0_s2_rob   <= lq_lp0_s1_rob;
    lq_lp1_s2_rob   <= lq_lp1_s1_rob;
    lq_store_rob_a2 <= sq_a1_rob;
    lq_store_rob_a3 <= lq_store_rob_a2;
    lq_acq_rob      <= at_acq_rob;
    lq_coh_line     <= coh_line;
  end

  // candidate and event registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_sq_commit_q <= {SQ_ENTRIES{1'b0}};
      lq_hit_a2 <= {LQ_ENTRIES{1'b0}};
      lq_late_a2 <= {LQ_ENTRIES{1'b0}};
      lq_late_a3 <= {LQ_ENTRIES{1'b0}};
      lq_ll_cand0 <= {LQ_ENTRIES{1'b0}};
      lq_ll_cand1 <= {LQ_ENTRIES{1'b0}};
      lq_coh_seen <= 1'b0;
      lq_acq_seen <= 1'b0;
      lq_pick0_s0 <= 1'b0;
      lq_pick0_idx_s0 <= {LQ_IDX_W{1'b0}};
      lq_pick1_s0 <= 1'b0;
      lq_pick1_idx_s0 <= {LQ_IDX_W{1'b0}};
    end else begin
      lq_sq_commit_q <= alloc_sq_commit;
      lq_hit_a2 <= lq_hit_a1;
      lq_late_a2 <= lq_late_a1;
      // an entry freed before a3 can be allocated again by then
      lq_late_a3 <= lq_late_a2 & lq_live;
      lq_ll_cand0 <= lq_ll_next0;
      lq_ll_cand1 <= lq_ll_next1;
      lq_coh_seen <= coh_valid & coh_ready;
      lq_acq_seen <= at_acq_valid;
      lq_pick0_s0 <= rp_lp0_pick;
      lq_pick0_idx_s0 <= rp_lp0_pick_idx;
      lq_pick1_s0 <= rp_lp1_pick;
      lq_pick1_idx_s0 <= rp_lp1_pick_idx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_ready <= 1'b0;
    end else begin
      coh_ready <= 1'b1;
    end
  end

endmodule
