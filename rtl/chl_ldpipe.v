module chl_ldpipe (
    clk,
    rst_n,
    la_valid,
    la_ready,
    la_idx,
    la_addr,
    la_ppn2,
    la_fault,
    la_cause,
    rp_pick,
    rp_s0_valid,
    rp_s0_idx,
    lp_s0_idx,
    lq_rd_rob,
    lq_rd_op,
    lq_rd_mask,
    lq_rd_sqpos,
    lq_rd_line,
    lq_rd_start,
    lq_rd_end,
    lp_s1_valid,
    lp_s1_search,
    lp_s1_idx,
    lp_s1_line,
    lp_s1_start,
    lp_s1_end,
    lp_s1_mask,
    lp_s1_mask_lo,
    sq_s1_hit,
    sq_s1_hit_oh,
    sq_s1_unknown,
    sb_s1_hit,
    sb_s1_hit_oh,
    l1_req_valid,
    l1_req_ready,
    l1_req_addr,
    l1_req_size,
    lp_s2_sq_sel,
    lp_s2_sb_sel,
    sq_s2_rob,
    sq_s2_kind,
    sq_s2_start,
    sq_s2_end,
    sq_s2_split,
    sq_s2_data,
    sq_s2_data_ready,
    sb_s2_data,
    sb_s2_mask,
    sb_s2_dw,
    lp_s2_wr,
    lp_s2_idx,
    lp_s2_fwd_valid,
    lp_s2_fwd_sb,
    lp_s2_fwd_rob,
    l1_rsp_valid,
    l1_rsp_status,
    l1_rsp_tag,
    l1_rsp_data,
    fill_valid,
    fill_tag,
    lp_s3_valid,
    lp_s3_idx,
    lp_s3_done,
    lp_s3_wait,
    lp_s3_wait_arg,
    wb_valid,
    wb_rob,
    wb_idx,
    wb_data,
    wb_exc,
    wb_cause,
    fl_valid,
    fl_rob,
    reg_conservative,
    lp_ev_forward,
    lp_ev_replay,
    lp_ev_wait
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // address port
  input la_valid;
  output la_ready;
  input [LQ_IDX_W-1:0] la_idx;
  input [PA_W-1:0] la_addr;
  input [PPN_W-1:0] la_ppn2;
  input la_fault;
  input [CAUSE_W-1:0] la_cause;

  // reissue
  input rp_pick;
  input rp_s0_valid;
  input [LQ_IDX_W-1:0] rp_s0_idx;

  // s0 load queue read
  output [LQ_IDX_W-1:0] lp_s0_idx;
  input [ROB_POS_W-1:0] lq_rd_rob;
  input [OP_W-1:0] lq_rd_op;
  input [SQ_ENTRIES-1:0] lq_rd_mask;
  input [SQ_PTR_W-1:0] lq_rd_sqpos;
  input [LINE_W-1:0] lq_rd_line;
  input [LINE_OFF_W-1:0] lq_rd_start;
  input [LINE_OFF_W-1:0] lq_rd_end;

  // s1 search
  output lp_s1_valid;
  output lp_s1_search;
  output [LQ_IDX_W-1:0] lp_s1_idx;
  output [LINE_W-1:0] lp_s1_line;
  output [LINE_OFF_W-1:0] lp_s1_start;
  output [LINE_OFF_W-1:0] lp_s1_end;
  output [SQ_ENTRIES-1:0] lp_s1_mask;
  output [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  input sq_s1_hit;
  input [SQ_ENTRIES-1:0] sq_s1_hit_oh;
  input sq_s1_unknown;
  input sb_s1_hit;
  input [SB_ENTRIES-1:0] sb_s1_hit_oh;

  // l1d request
  output l1_req_valid;
  input l1_req_ready;
  output [PA_W-1:0] l1_req_addr;
  output [SIZE_W-1:0] l1_req_size;

  // s2 read
  output [SQ_ENTRIES-1:0] lp_s2_sq_sel;
  output [SB_ENTRIES-1:0] lp_s2_sb_sel;
  input [ROB_POS_W-1:0] sq_s2_rob;
  input [KIND_W-1:0] sq_s2_kind;
  input [LINE_OFF_W-1:0] sq_s2_start;
  input [LINE_OFF_W-1:0] sq_s2_end;
  input sq_s2_split;
  input [DATA_W-1:0] sq_s2_data;
  input sq_s2_data_ready;
  input [DATA_W-1:0] sb_s2_data;
  input [DW_BYTES-1:0] sb_s2_mask;
  input [DW_IN_LINE_W-1:0] sb_s2_dw;
  output lp_s2_wr;
  output [LQ_IDX_W-1:0] lp_s2_idx;
  output lp_s2_fwd_valid;
  output lp_s2_fwd_sb;
  output [ROB_POS_W-1:0] lp_s2_fwd_rob;

  // s3 response and outcome
  input l1_rsp_valid;
  input [L1_STATUS_W-1:0] l1_rsp_status;
  input [MSHR_TAG_W-1:0] l1_rsp_tag;
  input [DATA_W-1:0] l1_rsp_data;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  output lp_s3_valid;
  output [LQ_IDX_W-1:0] lp_s3_idx;
  output lp_s3_done;
  output [WAIT_W-1:0] lp_s3_wait;
  output [WAIT_ARG_W-1:0] lp_s3_wait_arg;

  // s4 writeback
  output wb_valid;
  output [ROB_POS_W-1:0] wb_rob;
  output [LQ_IDX_W-1:0] wb_idx;
  output [DATA_W-1:0] wb_data;
  output wb_exc;
  output [CAUSE_W-1:0] wb_cause;

  // flush, control and events
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input reg_conservative;
  output lp_ev_forward;
  output lp_ev_replay;
  output [WAIT_W-1:0] lp_ev_wait;

endmodule
