module chl_lq (
    clk,
    rst_n,
    alloc_lq_we0,
    alloc_lq_idx0,
    alloc_lq_rob0,
    alloc_lq_op0,
    alloc_lq_pcidx0,
    alloc_lq_sqpos0,
    alloc_lq_mask0,
    alloc_lq_we1,
    alloc_lq_idx1,
    alloc_lq_rob1,
    alloc_lq_op1,
    alloc_lq_pcidx1,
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
    lp0_s1_valid,
    lp0_s1_idx,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s2_wr,
    lp0_s2_idx,
    lp0_s2_fwd_valid,
    lp0_s2_fwd_sb,
    lp0_s2_fwd_rob,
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
    lp1_s1_valid,
    lp1_s1_idx,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s2_wr,
    lp1_s2_idx,
    lp1_s2_fwd_valid,
    lp1_s2_fwd_sb,
    lp1_s2_fwd_rob,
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
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    lq_older_addr_known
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
  input [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  input [SQ_ENTRIES-1:0] alloc_lq_mask0;
  input alloc_lq_we1;
  input [LQ_IDX_W-1:0] alloc_lq_idx1;
  input [ROB_POS_W-1:0] alloc_lq_rob1;
  input [OP_W-1:0] alloc_lq_op1;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx1;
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
  input lp0_s1_valid;
  input [LQ_IDX_W-1:0] lp0_s1_idx;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input lp0_s2_wr;
  input [LQ_IDX_W-1:0] lp0_s2_idx;
  input lp0_s2_fwd_valid;
  input lp0_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp0_s2_fwd_rob;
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
  input lp1_s1_valid;
  input [LQ_IDX_W-1:0] lp1_s1_idx;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input lp1_s2_wr;
  input [LQ_IDX_W-1:0] lp1_s2_idx;
  input lp1_s2_fwd_valid;
  input lp1_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp1_s2_fwd_rob;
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

endmodule
