module chl_sb (
    clk,
    rst_n,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    sb_cm_fire,
    rob_head,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_end,
    sq_head0_split,
    sq_head0_data,
    sq_head1_op,
    sq_head1_rob,
    sq_head1_line,
    sq_head1_start,
    sq_head1_end,
    sq_head1_split,
    sq_head1_data,
    l1st0_valid,
    l1st0_ready,
    l1st0_addr,
    l1st0_data,
    l1st0_mask,
    l1st1_valid,
    l1st1_ready,
    l1st1_addr,
    l1st1_data,
    l1st1_mask,
    l1at_req_valid,
    l1at_req_ready,
    l1at_req_kind,
    l1at_req_fn,
    l1at_req_addr,
    l1at_req_size,
    l1at_req_data,
    l1at_rsp_valid,
    l1at_rsp_data,
    l1at_rsp_err,
    l1at_rsp_sc_fail,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    sb_lp0_s1_hit,
    sb_lp0_s1_hit_oh,
    lp0_s2_sb_sel,
    sb_lp0_s2_data,
    sb_lp0_s2_mask,
    sb_lp0_s2_dw,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    sb_lp1_s1_hit,
    sb_lp1_s1_hit_oh,
    lp1_s2_sb_sel,
    sb_lp1_s2_data,
    sb_lp1_s2_mask,
    sb_lp1_s2_dw,
    reg_coalesce_disable,
    sb_valid,
    sb_empty,
    sb_ev_stores
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // commit
  input cm_valid;
  output cm_ready;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  output sb_cm_fire;
  input [ROB_POS_W-1:0] rob_head;

  // head entry 0
  input [OP_W-1:0] sq_head0_op;
  input [ROB_POS_W-1:0] sq_head0_rob;
  input [LINE_W-1:0] sq_head0_line;
  input [LINE_OFF_W-1:0] sq_head0_start;
  input [LINE_OFF_W-1:0] sq_head0_end;
  input sq_head0_split;
  input [DATA_W-1:0] sq_head0_data;

  // head entry 1
  input [OP_W-1:0] sq_head1_op;
  input [ROB_POS_W-1:0] sq_head1_rob;
  input [LINE_W-1:0] sq_head1_line;
  input [LINE_OFF_W-1:0] sq_head1_start;
  input [LINE_OFF_W-1:0] sq_head1_end;
  input sq_head1_split;
  input [DATA_W-1:0] sq_head1_data;

  // store lane 0
  output l1st0_valid;
  input l1st0_ready;
  output [DW_W-1:0] l1st0_addr;
  output [DATA_W-1:0] l1st0_data;
  output [DW_BYTES-1:0] l1st0_mask;

  // store lane 1
  output l1st1_valid;
  input l1st1_ready;
  output [DW_W-1:0] l1st1_addr;
  output [DATA_W-1:0] l1st1_data;
  output [DW_BYTES-1:0] l1st1_mask;

  // atomic port
  output l1at_req_valid;
  input l1at_req_ready;
  output [ATOM_KIND_W-1:0] l1at_req_kind;
  output [AMO_FN_W-1:0] l1at_req_fn;
  output [PA_W-1:0] l1at_req_addr;
  output [SIZE_W-1:0] l1at_req_size;
  output [DATA_W-1:0] l1at_req_data;
  input l1at_rsp_valid;
  input [DATA_W-1:0] l1at_rsp_data;
  input l1at_rsp_err;
  input l1at_rsp_sc_fail;

  // load pipe 0 search and read
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  output sb_lp0_s1_hit;
  output [SB_ENTRIES-1:0] sb_lp0_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp0_s2_sb_sel;
  output [DATA_W-1:0] sb_lp0_s2_data;
  output [DW_BYTES-1:0] sb_lp0_s2_mask;
  output [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;

  // load pipe 1 search and read
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  output sb_lp1_s1_hit;
  output [SB_ENTRIES-1:0] sb_lp1_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp1_s2_sb_sel;
  output [DATA_W-1:0] sb_lp1_s2_data;
  output [DW_BYTES-1:0] sb_lp1_s2_mask;
  output [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;

  // control and state
  input reg_coalesce_disable;
  output [SB_ENTRIES-1:0] sb_valid;
  output sb_empty;
  output [CNT2_W-1:0] sb_ev_stores;

endmodule
