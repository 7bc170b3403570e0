module chl_alloc (
    clk,
    rst_n,
    dp_valid,
    dp_ready,
    dp_ld0_valid,
    dp_ld0_rob,
    dp_ld0_pc,
    dp_ld0_op,
    dp_ld1_valid,
    dp_ld1_rob,
    dp_ld1_pc,
    dp_ld1_op,
    dp_sq0_valid,
    dp_sq0_rob,
    dp_sq0_pc,
    dp_sq0_op,
    dp_sq1_valid,
    dp_sq1_rob,
    dp_sq1_pc,
    dp_sq1_op,
    dp_ld0_idx,
    dp_ld1_idx,
    dp_sq0_idx,
    dp_sq1_idx,
    sb_cm_fire,
    cm_ld_cnt,
    cm_sq_cnt,
    fl_valid,
    lq_kill,
    sq_kill,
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
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_rob0,
    alloc_sq_op0,
    alloc_sq_pcidx0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_rob1,
    alloc_sq_op1,
    alloc_sq_pcidx1,
    alloc_lq_head,
    alloc_lq_tail,
    alloc_sq_head,
    alloc_sq_tail,
    alloc_lq_commit,
    alloc_sq_commit
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // dispatch
  input dp_valid;
  output dp_ready;
  input dp_ld0_valid;
  input [ROB_POS_W-1:0] dp_ld0_rob;
  input [PC_W-1:0] dp_ld0_pc;
  input [OP_W-1:0] dp_ld0_op;
  input dp_ld1_valid;
  input [ROB_POS_W-1:0] dp_ld1_rob;
  input [PC_W-1:0] dp_ld1_pc;
  input [OP_W-1:0] dp_ld1_op;
  input dp_sq0_valid;
  input [ROB_POS_W-1:0] dp_sq0_rob;
  input [PC_W-1:0] dp_sq0_pc;
  input [OP_W-1:0] dp_sq0_op;
  input dp_sq1_valid;
  input [ROB_POS_W-1:0] dp_sq1_rob;
  input [PC_W-1:0] dp_sq1_pc;
  input [OP_W-1:0] dp_sq1_op;
  output [LQ_IDX_W-1:0] dp_ld0_idx;
  output [LQ_IDX_W-1:0] dp_ld1_idx;
  output [SQ_IDX_W-1:0] dp_sq0_idx;
  output [SQ_IDX_W-1:0] dp_sq1_idx;

  // commit and flush
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input fl_valid;
  input [LQ_ENTRIES-1:0] lq_kill;
  input [SQ_ENTRIES-1:0] sq_kill;

  // entry writes
  output alloc_lq_we0;
  output [LQ_IDX_W-1:0] alloc_lq_idx0;
  output [ROB_POS_W-1:0] alloc_lq_rob0;
  output [OP_W-1:0] alloc_lq_op0;
  output [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  output [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  output [SQ_ENTRIES-1:0] alloc_lq_mask0;
  output alloc_lq_we1;
  output [LQ_IDX_W-1:0] alloc_lq_idx1;
  output [ROB_POS_W-1:0] alloc_lq_rob1;
  output [OP_W-1:0] alloc_lq_op1;
  output [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  output [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  output [SQ_ENTRIES-1:0] alloc_lq_mask1;
  output alloc_sq_we0;
  output [SQ_IDX_W-1:0] alloc_sq_idx0;
  output [ROB_POS_W-1:0] alloc_sq_rob0;
  output [OP_W-1:0] alloc_sq_op0;
  output [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  output alloc_sq_we1;
  output [SQ_IDX_W-1:0] alloc_sq_idx1;
  output [ROB_POS_W-1:0] alloc_sq_rob1;
  output [OP_W-1:0] alloc_sq_op1;
  output [MDP_IDX_W-1:0] alloc_sq_pcidx1;

  // pointers
  output [LQ_PTR_W-1:0] alloc_lq_head;
  output [LQ_PTR_W-1:0] alloc_lq_tail;
  output [SQ_PTR_W-1:0] alloc_sq_head;
  output [SQ_PTR_W-1:0] alloc_sq_tail;
  output [LQ_ENTRIES-1:0] alloc_lq_commit;
  output [SQ_ENTRIES-1:0] alloc_sq_commit;

endmodule
