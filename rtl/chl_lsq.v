module chl_lsq (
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
    la0_valid,
    la0_ready,
    la0_idx,
    la0_addr,
    la0_ppn2,
    la0_fault,
    la0_cause,
    la1_valid,
    la1_ready,
    la1_idx,
    la1_addr,
    la1_ppn2,
    la1_fault,
    la1_cause,
    sa_valid,
    sa_ready,
    sa_idx,
    sa_addr,
    sa_ppn2,
    sa_fault,
    sa_cause,
    sd_valid,
    sd_ready,
    sd_idx,
    sd_data,
    wb0_valid,
    wb0_rob,
    wb0_idx,
    wb0_data,
    wb0_exc,
    wb0_cause,
    wb1_valid,
    wb1_rob,
    wb1_idx,
    wb1_data,
    wb1_exc,
    wb1_cause,
    cpl0_valid,
    cpl0_rob,
    cpl0_exc,
    cpl0_cause,
    cpl0_data,
    cpl1_valid,
    cpl1_rob,
    cpl1_exc,
    cpl1_cause,
    cpl1_data,
    fr_valid,
    fr_rob,
    fr_cause,
    fl_valid,
    fl_rob,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    rob_head,
    l1ld0_req_valid,
    l1ld0_req_ready,
    l1ld0_req_addr,
    l1ld0_req_size,
    l1ld0_rsp_valid,
    l1ld0_rsp_status,
    l1ld0_rsp_tag,
    l1ld0_rsp_data,
    l1ld1_req_valid,
    l1ld1_req_ready,
    l1ld1_req_addr,
    l1ld1_req_size,
    l1ld1_rsp_valid,
    l1ld1_rsp_status,
    l1ld1_rsp_tag,
    l1ld1_rsp_data,
    l1fill_valid,
    l1fill_tag,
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
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter MDP_EN = 1;
  parameter SB_COALESCE = 1;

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

  // load address
  input la0_valid;
  output la0_ready;
  input [LQ_IDX_W-1:0] la0_idx;
  input [PA_W-1:0] la0_addr;
  input [PPN_W-1:0] la0_ppn2;
  input la0_fault;
  input [CAUSE_W-1:0] la0_cause;
  input la1_valid;
  output la1_ready;
  input [LQ_IDX_W-1:0] la1_idx;
  input [PA_W-1:0] la1_addr;
  input [PPN_W-1:0] la1_ppn2;
  input la1_fault;
  input [CAUSE_W-1:0] la1_cause;

  // store address and data
  input sa_valid;
  output sa_ready;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input [PPN_W-1:0] sa_ppn2;
  input sa_fault;
  input [CAUSE_W-1:0] sa_cause;
  input sd_valid;
  output sd_ready;
  input [SQ_IDX_W-1:0] sd_idx;
  input [DATA_W-1:0] sd_data;

  // load writeback
  output wb0_valid;
  output [ROB_POS_W-1:0] wb0_rob;
  output [LQ_IDX_W-1:0] wb0_idx;
  output [DATA_W-1:0] wb0_data;
  output wb0_exc;
  output [CAUSE_W-1:0] wb0_cause;
  output wb1_valid;
  output [ROB_POS_W-1:0] wb1_rob;
  output [LQ_IDX_W-1:0] wb1_idx;
  output [DATA_W-1:0] wb1_data;
  output wb1_exc;
  output [CAUSE_W-1:0] wb1_cause;

  // sq completion
  output cpl0_valid;
  output [ROB_POS_W-1:0] cpl0_rob;
  output cpl0_exc;
  output [CAUSE_W-1:0] cpl0_cause;
  output [DATA_W-1:0] cpl0_data;
  output cpl1_valid;
  output [ROB_POS_W-1:0] cpl1_rob;
  output cpl1_exc;
  output [CAUSE_W-1:0] cpl1_cause;
  output [DATA_W-1:0] cpl1_data;

  // flush request, flush, commit
  output fr_valid;
  output [ROB_POS_W-1:0] fr_rob;
  output [FLUSH_CAUSE_W-1:0] fr_cause;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input cm_valid;
  output cm_ready;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input [ROB_POS_W-1:0] rob_head;

  // l1d load ports
  output l1ld0_req_valid;
  input l1ld0_req_ready;
  output [PA_W-1:0] l1ld0_req_addr;
  output [SIZE_W-1:0] l1ld0_req_size;
  input l1ld0_rsp_valid;
  input [L1_STATUS_W-1:0] l1ld0_rsp_status;
  input [MSHR_TAG_W-1:0] l1ld0_rsp_tag;
  input [DATA_W-1:0] l1ld0_rsp_data;
  output l1ld1_req_valid;
  input l1ld1_req_ready;
  output [PA_W-1:0] l1ld1_req_addr;
  output [SIZE_W-1:0] l1ld1_req_size;
  input l1ld1_rsp_valid;
  input [L1_STATUS_W-1:0] l1ld1_rsp_status;
  input [MSHR_TAG_W-1:0] l1ld1_rsp_tag;
  input [DATA_W-1:0] l1ld1_rsp_data;
  input l1fill_valid;
  input [MSHR_TAG_W-1:0] l1fill_tag;

  // l1d store lanes
  output l1st0_valid;
  input l1st0_ready;
  output [DW_W-1:0] l1st0_addr;
  output [DATA_W-1:0] l1st0_data;
  output [DW_BYTES-1:0] l1st0_mask;
  output l1st1_valid;
  input l1st1_ready;
  output [DW_W-1:0] l1st1_addr;
  output [DATA_W-1:0] l1st1_data;
  output [DW_BYTES-1:0] l1st1_mask;

  // l1d atomic port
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

  // coherence
  input coh_valid;
  output coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;

  // registers
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;

  // allocation
  wire sb_cm_fire;
  wire [LQ_ENTRIES-1:0] lq_kill;
  wire [SQ_ENTRIES-1:0] sq_kill;
  wire alloc_lq_we0;
  wire [LQ_IDX_W-1:0] alloc_lq_idx0;
  wire [ROB_POS_W-1:0] alloc_lq_rob0;
  wire [OP_W-1:0] alloc_lq_op0;
  wire [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  wire [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  wire [SQ_ENTRIES-1:0] alloc_lq_mask0;
  wire alloc_lq_we1;
  wire [LQ_IDX_W-1:0] alloc_lq_idx1;
  wire [ROB_POS_W-1:0] alloc_lq_rob1;
  wire [OP_W-1:0] alloc_lq_op1;
  wire [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  wire [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  wire [SQ_ENTRIES-1:0] alloc_lq_mask1;
  wire alloc_sq_we0;
  wire [SQ_IDX_W-1:0] alloc_sq_idx0;
  wire [ROB_POS_W-1:0] alloc_sq_rob0;
  wire [OP_W-1:0] alloc_sq_op0;
  wire [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  wire alloc_sq_we1;
  wire [SQ_IDX_W-1:0] alloc_sq_idx1;
  wire [ROB_POS_W-1:0] alloc_sq_rob1;
  wire [OP_W-1:0] alloc_sq_op1;
  wire [MDP_IDX_W-1:0] alloc_sq_pcidx1;
  wire [LQ_PTR_W-1:0] alloc_lq_head;
  wire [LQ_PTR_W-1:0] alloc_lq_tail;
  wire [SQ_PTR_W-1:0] alloc_sq_head;
  wire [SQ_PTR_W-1:0] alloc_sq_tail;
  wire [LQ_ENTRIES-1:0] alloc_lq_commit;
  wire [SQ_ENTRIES-1:0] alloc_sq_commit;

  // store queue state
  wire sq_sd_fire;
  wire [SQ_ENTRIES-1:0] sq_addr_ready;
  wire [SQ_ENTRIES-1:0] sq_data_ready;
  wire [OP_W-1:0] sq_head0_op;
  wire [ROB_POS_W-1:0] sq_head0_rob;
  wire [LINE_W-1:0] sq_head0_line;
  wire [LINE_OFF_W-1:0] sq_head0_start;
  wire [DATA_W-1:0] sq_head0_data;

  // load pipe 0
  wire [LQ_IDX_W-1:0] lp0_s0_idx;
  wire lp0_s1_valid;
  wire lp0_s1_search;
  wire [LQ_IDX_W-1:0] lp0_s1_idx;
  wire [LINE_W-1:0] lp0_s1_line;
  wire [LINE_OFF_W-1:0] lp0_s1_start;
  wire [LINE_OFF_W-1:0] lp0_s1_end;
  wire [SQ_ENTRIES-1:0] lp0_s1_mask;
  wire [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  wire [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  wire [SB_ENTRIES-1:0] lp0_s2_sb_sel;
  wire lp0_s2_wr;
  wire [LQ_IDX_W-1:0] lp0_s2_idx;
  wire lp0_s2_fwd_valid;
  wire lp0_s2_fwd_sb;
  wire [ROB_POS_W-1:0] lp0_s2_fwd_rob;
  wire lp0_s3_valid;
  wire [LQ_IDX_W-1:0] lp0_s3_idx;
  wire lp0_s3_done;
  wire [WAIT_W-1:0] lp0_s3_wait;
  wire [WAIT_ARG_W-1:0] lp0_s3_wait_arg;
  wire lp0_ev_forward;
  wire lp0_ev_replay;
  wire [WAIT_W-1:0] lp0_ev_wait;

  // load pipe 1
  wire [LQ_IDX_W-1:0] lp1_s0_idx;
  wire lp1_s1_valid;
  wire lp1_s1_search;
  wire [LQ_IDX_W-1:0] lp1_s1_idx;
  wire [LINE_W-1:0] lp1_s1_line;
  wire [LINE_OFF_W-1:0] lp1_s1_start;
  wire [LINE_OFF_W-1:0] lp1_s1_end;
  wire [SQ_ENTRIES-1:0] lp1_s1_mask;
  wire [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  wire [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  wire [SB_ENTRIES-1:0] lp1_s2_sb_sel;
  wire lp1_s2_wr;
  wire [LQ_IDX_W-1:0] lp1_s2_idx;
  wire lp1_s2_fwd_valid;
  wire lp1_s2_fwd_sb;
  wire [ROB_POS_W-1:0] lp1_s2_fwd_rob;
  wire lp1_s3_valid;
  wire [LQ_IDX_W-1:0] lp1_s3_idx;
  wire lp1_s3_done;
  wire [WAIT_W-1:0] lp1_s3_wait;
  wire [WAIT_ARG_W-1:0] lp1_s3_wait_arg;
  wire lp1_ev_forward;
  wire lp1_ev_replay;
  wire [WAIT_W-1:0] lp1_ev_wait;

  // store queue search and read results
  wire sq_lp0_s1_hit;
  wire [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  wire sq_lp0_s1_unknown;
  wire [ROB_POS_W-1:0] sq_lp0_s2_rob;
  wire [KIND_W-1:0] sq_lp0_s2_kind;
  wire [LINE_OFF_W-1:0] sq_lp0_s2_start;
  wire [LINE_OFF_W-1:0] sq_lp0_s2_end;
  wire sq_lp0_s2_split;
  wire [DATA_W-1:0] sq_lp0_s2_data;
  wire sq_lp0_s2_data_ready;
  wire sq_lp1_s1_hit;
  wire [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  wire sq_lp1_s1_unknown;
  wire [ROB_POS_W-1:0] sq_lp1_s2_rob;
  wire [KIND_W-1:0] sq_lp1_s2_kind;
  wire [LINE_OFF_W-1:0] sq_lp1_s2_start;
  wire [LINE_OFF_W-1:0] sq_lp1_s2_end;
  wire sq_lp1_s2_split;
  wire [DATA_W-1:0] sq_lp1_s2_data;
  wire sq_lp1_s2_data_ready;

  // store buffer search and read results
  wire sb_lp0_s1_hit;
  wire [SB_ENTRIES-1:0] sb_lp0_s1_hit_oh;
  wire [DATA_W-1:0] sb_lp0_s2_data;
  wire [DW_BYTES-1:0] sb_lp0_s2_mask;
  wire [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;
  wire sb_lp1_s1_hit;
  wire [SB_ENTRIES-1:0] sb_lp1_s1_hit_oh;
  wire [DATA_W-1:0] sb_lp1_s2_data;
  wire [DW_BYTES-1:0] sb_lp1_s2_mask;
  wire [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;
  wire [SB_ENTRIES-1:0] sb_valid;
  wire sb_empty;
  wire [CNT2_W-1:0] sb_ev_stores;

  // load queue read ports and wait state
  wire [ROB_POS_W-1:0] lq_lp0_rd_rob;
  wire [OP_W-1:0] lq_lp0_rd_op;
  wire [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  wire [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  wire [LINE_W-1:0] lq_lp0_rd_line;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_start;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_end;
  wire [ROB_POS_W-1:0] lq_lp1_rd_rob;
  wire [OP_W-1:0] lq_lp1_rd_op;
  wire [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  wire [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  wire [LINE_W-1:0] lq_lp1_rd_line;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_start;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_end;
  wire [LQ_ENTRIES-1:0] lq_waiting;
  wire [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  wire [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  wire [LQ_ENTRIES-1:0] lq_link_mask;
  wire [LQ_ENTRIES-1:0] lq_older_addr_known;

  // replay
  wire rp_lp0_pick;
  wire [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  wire rp_lp1_pick;
  wire [LQ_IDX_W-1:0] rp_lp1_pick_idx;
  wire rp_lp0_s0_valid;
  wire [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  wire rp_lp1_s0_valid;
  wire [LQ_IDX_W-1:0] rp_lp1_s0_idx;
  wire rp_ev_flush_store_load;
  wire rp_ev_flush_order;

  // ordering
  wire sq_a1_valid;
  wire [SQ_IDX_W-1:0] sq_a1_idx;
  wire [ROB_POS_W-1:0] sq_a1_rob;
  wire [LINE_W-1:0] sq_a1_line;
  wire [LINE_OFF_W-1:0] sq_a1_start;
  wire [LINE_OFF_W-1:0] sq_a1_end;
  wire sq_a1_split;
  wire [LINE_W-1:0] sq_a1_line2;
  wire [LINE_OFF_W-1:0] sq_a1_end2;
  wire [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  wire [SQ_WINDOW-1:0] sq_window_split;
  wire [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;
  wire lp0_s0_bounce;
  wire lp0_s1_split;
  wire [LINE_W-1:0] lp0_s1_line2;
  wire [LINE_OFF_W-1:0] lp0_s1_end2;
  wire lp0_s1_half;
  wire [LINE_W-1:0] lp0_s2_line;
  wire lp1_s0_bounce;
  wire lp1_s1_split;
  wire [LINE_W-1:0] lp1_s1_line2;
  wire [LINE_OFF_W-1:0] lp1_s1_end2;
  wire lp1_s1_half;
  wire [LINE_W-1:0] lp1_s2_line;
  wire lq_lp0_rd_split;
  wire [LINE_W-1:0] lq_lp0_rd_line2;
  wire [LINE_OFF_W-1:0] lq_lp0_rd_end2;
  wire lq_lp1_rd_split;
  wire [LINE_W-1:0] lq_lp1_rd_line2;
  wire [LINE_OFF_W-1:0] lq_lp1_rd_end2;
  wire [LQ_ENTRIES-1:0] lq_sl_cand;
  wire [LQ_ENTRIES-1:0] lq_ll_cand0;
  wire [LQ_ENTRIES-1:0] lq_ll_cand1;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  wire [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  wire [LQ_ENTRIES-1:0] rp_lp1_pick_oh;
  wire [LQ_ENTRIES-1:0] lq_sl_late;
  wire [LQ_ENTRIES-1:0] lq_acq_cand;
  wire lp0_s3_wait_known;
  wire lp1_s3_wait_known;

  // atomics and fences
  wire sq_at_ready;
  wire at_cpl_valid;
  wire at_cpl_exc;
  wire [CAUSE_W-1:0] at_cpl_cause;
  wire [DATA_W-1:0] at_cpl_data;
  wire at_acq_valid;
  wire [ROB_POS_W-1:0] at_acq_rob;

  // control
  wire reg_conservative;
  wire reg_mdp_disable;
  wire reg_coalesce_disable;
  wire [REG_DATA_W-1:0] reg_mdp_clear_interval;

  // predictor
  wire rp_train_valid;
  wire [LQ_IDX_W-1:0] rp_train_lq_idx;
  wire [SQ_IDX_W-1:0] rp_train_sq_idx;
  wire mdp_lp0_s2_wait;
  wire [SQ_IDX_W-1:0] mdp_lp0_s2_sq;
  wire mdp_lp1_s2_wait;
  wire [SQ_IDX_W-1:0] mdp_lp1_s2_sq;

  chl_alloc #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_valid       (dp_valid),
      .dp_ready       (dp_ready),
      .dp_ld0_valid   (dp_ld0_valid),
      .dp_ld0_rob     (dp_ld0_rob),
      .dp_ld0_pc      (dp_ld0_pc),
      .dp_ld0_op      (dp_ld0_op),
      .dp_ld1_valid   (dp_ld1_valid),
      .dp_ld1_rob     (dp_ld1_rob),
      .dp_ld1_pc      (dp_ld1_pc),
      .dp_ld1_op      (dp_ld1_op),
      .dp_sq0_valid   (dp_sq0_valid),
      .dp_sq0_rob     (dp_sq0_rob),
      .dp_sq0_pc      (dp_sq0_pc),
      .dp_sq0_op      (dp_sq0_op),
      .dp_sq1_valid   (dp_sq1_valid),
      .dp_sq1_rob     (dp_sq1_rob),
      .dp_sq1_pc      (dp_sq1_pc),
      .dp_sq1_op      (dp_sq1_op),
      .dp_ld0_idx     (dp_ld0_idx),
      .dp_ld1_idx     (dp_ld1_idx),
      .dp_sq0_idx     (dp_sq0_idx),
      .dp_sq1_idx     (dp_sq1_idx),
      .sb_cm_fire     (sb_cm_fire),
      .cm_ld_cnt      (cm_ld_cnt),
      .cm_sq_cnt      (cm_sq_cnt),
      .fl_valid       (fl_valid),
      .lq_kill        (lq_kill),
      .sq_kill        (sq_kill),
      .alloc_lq_we0   (alloc_lq_we0),
      .alloc_lq_idx0  (alloc_lq_idx0),
      .alloc_lq_rob0  (alloc_lq_rob0),
      .alloc_lq_op0   (alloc_lq_op0),
      .alloc_lq_pcidx0(alloc_lq_pcidx0),
      .alloc_lq_sqpos0(alloc_lq_sqpos0),
      .alloc_lq_mask0 (alloc_lq_mask0),
      .alloc_lq_we1   (alloc_lq_we1),
      .alloc_lq_idx1  (alloc_lq_idx1),
      .alloc_lq_rob1  (alloc_lq_rob1),
      .alloc_lq_op1   (alloc_lq_op1),
      .alloc_lq_pcidx1(alloc_lq_pcidx1),
      .alloc_lq_sqpos1(alloc_lq_sqpos1),
      .alloc_lq_mask1 (alloc_lq_mask1),
      .alloc_sq_we0   (alloc_sq_we0),
      .alloc_sq_idx0  (alloc_sq_idx0),
      .alloc_sq_rob0  (alloc_sq_rob0),
      .alloc_sq_op0   (alloc_sq_op0),
      .alloc_sq_pcidx0(alloc_sq_pcidx0),
      .alloc_sq_we1   (alloc_sq_we1),
      .alloc_sq_idx1  (alloc_sq_idx1),
      .alloc_sq_rob1  (alloc_sq_rob1),
      .alloc_sq_op1   (alloc_sq_op1),
      .alloc_sq_pcidx1(alloc_sq_pcidx1),
      .alloc_lq_head  (alloc_lq_head),
      .alloc_lq_tail  (alloc_lq_tail),
      .alloc_sq_head  (alloc_sq_head),
      .alloc_sq_tail  (alloc_sq_tail),
      .alloc_lq_commit(alloc_lq_commit),
      .alloc_sq_commit(alloc_sq_commit)
  );

  chl_sq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_sq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_sq_we0        (alloc_sq_we0),
      .alloc_sq_idx0       (alloc_sq_idx0),
      .alloc_sq_rob0       (alloc_sq_rob0),
      .alloc_sq_op0        (alloc_sq_op0),
      .alloc_sq_we1        (alloc_sq_we1),
      .alloc_sq_idx1       (alloc_sq_idx1),
      .alloc_sq_rob1       (alloc_sq_rob1),
      .alloc_sq_op1        (alloc_sq_op1),
      .alloc_sq_head       (alloc_sq_head),
      .alloc_sq_commit     (alloc_sq_commit),
      .sa_valid            (sa_valid),
      .sa_ready            (sa_ready),
      .sa_idx              (sa_idx),
      .sa_addr             (sa_addr),
      .sa_ppn2             (sa_ppn2),
      .sa_fault            (sa_fault),
      .sa_cause            (sa_cause),
      .sd_valid            (sd_valid),
      .sd_ready            (sd_ready),
      .sd_idx              (sd_idx),
      .sd_data             (sd_data),
      .sq_sd_fire          (sq_sd_fire),
      .fl_valid            (fl_valid),
      .fl_rob              (fl_rob),
      .sq_kill             (sq_kill),
      .lp0_s1_search       (lp0_s1_search),
      .lp0_s1_line         (lp0_s1_line),
      .lp0_s1_start        (lp0_s1_start),
      .lp0_s1_end          (lp0_s1_end),
      .lp0_s1_mask         (lp0_s1_mask),
      .lp0_s1_mask_lo      (lp0_s1_mask_lo),
      .sq_lp0_s1_hit       (sq_lp0_s1_hit),
      .sq_lp0_s1_hit_oh    (sq_lp0_s1_hit_oh),
      .sq_lp0_s1_unknown   (sq_lp0_s1_unknown),
      .lp0_s2_sq_sel       (lp0_s2_sq_sel),
      .sq_lp0_s2_rob       (sq_lp0_s2_rob),
      .sq_lp0_s2_kind      (sq_lp0_s2_kind),
      .sq_lp0_s2_start     (sq_lp0_s2_start),
      .sq_lp0_s2_end       (sq_lp0_s2_end),
      .sq_lp0_s2_split     (sq_lp0_s2_split),
      .sq_lp0_s2_data      (sq_lp0_s2_data),
      .sq_lp0_s2_data_ready(sq_lp0_s2_data_ready),
      .lp1_s1_search       (lp1_s1_search),
      .lp1_s1_line         (lp1_s1_line),
      .lp1_s1_start        (lp1_s1_start),
      .lp1_s1_end          (lp1_s1_end),
      .lp1_s1_mask         (lp1_s1_mask),
      .lp1_s1_mask_lo      (lp1_s1_mask_lo),
      .sq_lp1_s1_hit       (sq_lp1_s1_hit),
      .sq_lp1_s1_hit_oh    (sq_lp1_s1_hit_oh),
      .sq_lp1_s1_unknown   (sq_lp1_s1_unknown),
      .lp1_s2_sq_sel       (lp1_s2_sq_sel),
      .sq_lp1_s2_rob       (sq_lp1_s2_rob),
      .sq_lp1_s2_kind      (sq_lp1_s2_kind),
      .sq_lp1_s2_start     (sq_lp1_s2_start),
      .sq_lp1_s2_end       (sq_lp1_s2_end),
      .sq_lp1_s2_split     (sq_lp1_s2_split),
      .sq_lp1_s2_data      (sq_lp1_s2_data),
      .sq_lp1_s2_data_ready(sq_lp1_s2_data_ready),
      .sq_a1_valid         (sq_a1_valid),
      .sq_a1_idx           (sq_a1_idx),
      .sq_a1_rob           (sq_a1_rob),
      .sq_a1_line          (sq_a1_line),
      .sq_a1_start         (sq_a1_start),
      .sq_a1_end           (sq_a1_end),
      .sq_a1_split         (sq_a1_split),
      .sq_a1_line2         (sq_a1_line2),
      .sq_a1_end2          (sq_a1_end2),
      .sq_addr_ready       (sq_addr_ready),
      .sq_data_ready       (sq_data_ready),
      .sq_head0_op         (sq_head0_op),
      .sq_head0_rob        (sq_head0_rob),
      .sq_head0_line       (sq_head0_line),
      .sq_head0_start      (sq_head0_start),
      .sq_head0_data       (sq_head0_data),
      .cpl0_valid          (cpl0_valid),
      .cpl0_rob            (cpl0_rob),
      .cpl0_exc            (cpl0_exc),
      .cpl0_cause          (cpl0_cause),
      .cpl0_data           (cpl0_data),
      .cpl1_valid          (cpl1_valid),
      .cpl1_rob            (cpl1_rob),
      .cpl1_exc            (cpl1_exc),
      .cpl1_cause          (cpl1_cause),
      .cpl1_data           (cpl1_data),
      .sq_at_ready         (sq_at_ready),
      .at_cpl_valid        (at_cpl_valid),
      .at_cpl_exc          (at_cpl_exc),
      .at_cpl_cause        (at_cpl_cause),
      .at_cpl_data         (at_cpl_data),
      .sq_window_kind      (sq_window_kind),
      .sq_window_line      (sq_window_line),
      .sq_window_start     (sq_window_start),
      .sq_window_end       (sq_window_end),
      .sq_window_split     (sq_window_split),
      .sq_window_data      (sq_window_data),
      .sq_window_line2     (sq_window_line2),
      .sq_window_end2      (sq_window_end2)
  );

  chl_ldpipe #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_ldpipe0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .la_valid        (la0_valid),
      .la_ready        (la0_ready),
      .la_idx          (la0_idx),
      .la_addr         (la0_addr),
      .la_ppn2         (la0_ppn2),
      .la_fault        (la0_fault),
      .la_cause        (la0_cause),
      .rp_pick         (rp_lp0_pick),
      .rp_s0_valid     (rp_lp0_s0_valid),
      .rp_s0_idx       (rp_lp0_s0_idx),
      .lp_s0_idx       (lp0_s0_idx),
      .lq_rd_rob       (lq_lp0_rd_rob),
      .lq_rd_op        (lq_lp0_rd_op),
      .lq_rd_mask      (lq_lp0_rd_mask),
      .lq_rd_sqpos     (lq_lp0_rd_sqpos),
      .lq_rd_line      (lq_lp0_rd_line),
      .lq_rd_start     (lq_lp0_rd_start),
      .lq_rd_end       (lq_lp0_rd_end),
      .lq_rd_split     (lq_lp0_rd_split),
      .lq_rd_line2     (lq_lp0_rd_line2),
      .lq_rd_end2      (lq_lp0_rd_end2),
      .lp_s1_valid     (lp0_s1_valid),
      .lp_s1_search    (lp0_s1_search),
      .lp_s1_idx       (lp0_s1_idx),
      .lp_s1_line      (lp0_s1_line),
      .lp_s1_start     (lp0_s1_start),
      .lp_s1_end       (lp0_s1_end),
      .lp_s1_mask      (lp0_s1_mask),
      .lp_s1_mask_lo   (lp0_s1_mask_lo),
      .lp_s0_bounce    (lp0_s0_bounce),
      .lp_s1_split     (lp0_s1_split),
      .lp_s1_line2     (lp0_s1_line2),
      .lp_s1_end2      (lp0_s1_end2),
      .lp_s1_half      (lp0_s1_half),
      .sq_s1_hit       (sq_lp0_s1_hit),
      .sq_s1_hit_oh    (sq_lp0_s1_hit_oh),
      .sq_s1_unknown   (sq_lp0_s1_unknown),
      .sb_s1_hit       (sb_lp0_s1_hit),
      .sb_s1_hit_oh    (sb_lp0_s1_hit_oh),
      .l1_req_valid    (l1ld0_req_valid),
      .l1_req_ready    (l1ld0_req_ready),
      .l1_req_addr     (l1ld0_req_addr),
      .l1_req_size     (l1ld0_req_size),
      .lp_s2_sq_sel    (lp0_s2_sq_sel),
      .lp_s2_sb_sel    (lp0_s2_sb_sel),
      .sq_s2_rob       (sq_lp0_s2_rob),
      .sq_s2_kind      (sq_lp0_s2_kind),
      .sq_s2_start     (sq_lp0_s2_start),
      .sq_s2_end       (sq_lp0_s2_end),
      .sq_s2_split     (sq_lp0_s2_split),
      .sq_s2_data      (sq_lp0_s2_data),
      .sq_s2_data_ready(sq_lp0_s2_data_ready),
      .sb_s2_data      (sb_lp0_s2_data),
      .sb_s2_mask      (sb_lp0_s2_mask),
      .sb_s2_dw        (sb_lp0_s2_dw),
      .lp_s2_wr        (lp0_s2_wr),
      .lp_s2_idx       (lp0_s2_idx),
      .lp_s2_fwd_valid (lp0_s2_fwd_valid),
      .lp_s2_fwd_sb    (lp0_s2_fwd_sb),
      .lp_s2_fwd_rob   (lp0_s2_fwd_rob),
      .lp_s2_line      (lp0_s2_line),
      .l1_rsp_valid    (l1ld0_rsp_valid),
      .l1_rsp_status   (l1ld0_rsp_status),
      .l1_rsp_tag      (l1ld0_rsp_tag),
      .l1_rsp_data     (l1ld0_rsp_data),
      .fill_valid      (l1fill_valid),
      .fill_tag        (l1fill_tag),
      .lp_s3_valid     (lp0_s3_valid),
      .lp_s3_idx       (lp0_s3_idx),
      .lp_s3_done      (lp0_s3_done),
      .lp_s3_wait      (lp0_s3_wait),
      .lp_s3_wait_arg  (lp0_s3_wait_arg),
      .wb_valid        (wb0_valid),
      .wb_rob          (wb0_rob),
      .wb_idx          (wb0_idx),
      .wb_data         (wb0_data),
      .wb_exc          (wb0_exc),
      .wb_cause        (wb0_cause),
      .fl_valid        (fl_valid),
      .fl_rob          (fl_rob),
      .reg_conservative(reg_conservative),
      .lp_ev_forward   (lp0_ev_forward),
      .lp_ev_replay    (lp0_ev_replay),
      .lp_ev_wait      (lp0_ev_wait),
      .mdp_s2_wait     (mdp_lp0_s2_wait),
      .mdp_s2_sq       (mdp_lp0_s2_sq),
      .lp_s3_wait_known(lp0_s3_wait_known)
  );

  chl_ldpipe #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_ldpipe1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .la_valid        (la1_valid),
      .la_ready        (la1_ready),
      .la_idx          (la1_idx),
      .la_addr         (la1_addr),
      .la_ppn2         (la1_ppn2),
      .la_fault        (la1_fault),
      .la_cause        (la1_cause),
      .rp_pick         (rp_lp1_pick),
      .rp_s0_valid     (rp_lp1_s0_valid),
      .rp_s0_idx       (rp_lp1_s0_idx),
      .lp_s0_idx       (lp1_s0_idx),
      .lq_rd_rob       (lq_lp1_rd_rob),
      .lq_rd_op        (lq_lp1_rd_op),
      .lq_rd_mask      (lq_lp1_rd_mask),
      .lq_rd_sqpos     (lq_lp1_rd_sqpos),
      .lq_rd_line      (lq_lp1_rd_line),
      .lq_rd_start     (lq_lp1_rd_start),
      .lq_rd_end       (lq_lp1_rd_end),
      .lq_rd_split     (lq_lp1_rd_split),
      .lq_rd_line2     (lq_lp1_rd_line2),
      .lq_rd_end2      (lq_lp1_rd_end2),
      .lp_s1_valid     (lp1_s1_valid),
      .lp_s1_search    (lp1_s1_search),
      .lp_s1_idx       (lp1_s1_idx),
      .lp_s1_line      (lp1_s1_line),
      .lp_s1_start     (lp1_s1_start),
      .lp_s1_end       (lp1_s1_end),
      .lp_s1_mask      (lp1_s1_mask),
      .lp_s1_mask_lo   (lp1_s1_mask_lo),
      .lp_s0_bounce    (lp1_s0_bounce),
      .lp_s1_split     (lp1_s1_split),
      .lp_s1_line2     (lp1_s1_line2),
      .lp_s1_end2      (lp1_s1_end2),
      .lp_s1_half      (lp1_s1_half),
      .sq_s1_hit       (sq_lp1_s1_hit),
      .sq_s1_hit_oh    (sq_lp1_s1_hit_oh),
      .sq_s1_unknown   (sq_lp1_s1_unknown),
      .sb_s1_hit       (sb_lp1_s1_hit),
      .sb_s1_hit_oh    (sb_lp1_s1_hit_oh),
      .l1_req_valid    (l1ld1_req_valid),
      .l1_req_ready    (l1ld1_req_ready),
      .l1_req_addr     (l1ld1_req_addr),
      .l1_req_size     (l1ld1_req_size),
      .lp_s2_sq_sel    (lp1_s2_sq_sel),
      .lp_s2_sb_sel    (lp1_s2_sb_sel),
      .sq_s2_rob       (sq_lp1_s2_rob),
      .sq_s2_kind      (sq_lp1_s2_kind),
      .sq_s2_start     (sq_lp1_s2_start),
      .sq_s2_end       (sq_lp1_s2_end),
      .sq_s2_split     (sq_lp1_s2_split),
      .sq_s2_data      (sq_lp1_s2_data),
      .sq_s2_data_ready(sq_lp1_s2_data_ready),
      .sb_s2_data      (sb_lp1_s2_data),
      .sb_s2_mask      (sb_lp1_s2_mask),
      .sb_s2_dw        (sb_lp1_s2_dw),
      .lp_s2_wr        (lp1_s2_wr),
      .lp_s2_idx       (lp1_s2_idx),
      .lp_s2_fwd_valid (lp1_s2_fwd_valid),
      .lp_s2_fwd_sb    (lp1_s2_fwd_sb),
      .lp_s2_fwd_rob   (lp1_s2_fwd_rob),
      .lp_s2_line      (lp1_s2_line),
      .l1_rsp_valid    (l1ld1_rsp_valid),
      .l1_rsp_status   (l1ld1_rsp_status),
      .l1_rsp_tag      (l1ld1_rsp_tag),
      .l1_rsp_data     (l1ld1_rsp_data),
      .fill_valid      (l1fill_valid),
      .fill_tag        (l1fill_tag),
      .lp_s3_valid     (lp1_s3_valid),
      .lp_s3_idx       (lp1_s3_idx),
      .lp_s3_done      (lp1_s3_done),
      .lp_s3_wait      (lp1_s3_wait),
      .lp_s3_wait_arg  (lp1_s3_wait_arg),
      .wb_valid        (wb1_valid),
      .wb_rob          (wb1_rob),
      .wb_idx          (wb1_idx),
      .wb_data         (wb1_data),
      .wb_exc          (wb1_exc),
      .wb_cause        (wb1_cause),
      .fl_valid        (fl_valid),
      .fl_rob          (fl_rob),
      .reg_conservative(reg_conservative),
      .lp_ev_forward   (lp1_ev_forward),
      .lp_ev_replay    (lp1_ev_replay),
      .lp_ev_wait      (lp1_ev_wait),
      .mdp_s2_wait     (mdp_lp1_s2_wait),
      .mdp_s2_sq       (mdp_lp1_s2_sq),
      .lp_s3_wait_known(lp1_s3_wait_known)
  );

  chl_lq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_lq (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_lq_we0       (alloc_lq_we0),
      .alloc_lq_idx0      (alloc_lq_idx0),
      .alloc_lq_rob0      (alloc_lq_rob0),
      .alloc_lq_op0       (alloc_lq_op0),
      .alloc_lq_sqpos0    (alloc_lq_sqpos0),
      .alloc_lq_mask0     (alloc_lq_mask0),
      .alloc_lq_we1       (alloc_lq_we1),
      .alloc_lq_idx1      (alloc_lq_idx1),
      .alloc_lq_rob1      (alloc_lq_rob1),
      .alloc_lq_op1       (alloc_lq_op1),
      .alloc_lq_sqpos1    (alloc_lq_sqpos1),
      .alloc_lq_mask1     (alloc_lq_mask1),
      .alloc_lq_commit    (alloc_lq_commit),
      .alloc_sq_commit    (alloc_sq_commit),
      .fl_valid           (fl_valid),
      .fl_rob             (fl_rob),
      .lq_kill            (lq_kill),
      .coh_valid          (coh_valid),
      .coh_ready          (coh_ready),
      .coh_line           (coh_line),
      .coh_kind           (coh_kind),
      .lp0_s0_idx         (lp0_s0_idx),
      .lq_lp0_rd_rob      (lq_lp0_rd_rob),
      .lq_lp0_rd_op       (lq_lp0_rd_op),
      .lq_lp0_rd_mask     (lq_lp0_rd_mask),
      .lq_lp0_rd_sqpos    (lq_lp0_rd_sqpos),
      .lq_lp0_rd_line     (lq_lp0_rd_line),
      .lq_lp0_rd_start    (lq_lp0_rd_start),
      .lq_lp0_rd_end      (lq_lp0_rd_end),
      .lq_lp0_rd_split    (lq_lp0_rd_split),
      .lq_lp0_rd_line2    (lq_lp0_rd_line2),
      .lq_lp0_rd_end2     (lq_lp0_rd_end2),
      .lp0_s1_valid       (lp0_s1_valid),
      .lp0_s1_search      (lp0_s1_search),
      .lp0_s1_idx         (lp0_s1_idx),
      .lp0_s1_line        (lp0_s1_line),
      .lp0_s1_start       (lp0_s1_start),
      .lp0_s1_end         (lp0_s1_end),
      .lp0_s0_bounce      (lp0_s0_bounce),
      .lp0_s1_split       (lp0_s1_split),
      .lp0_s1_line2       (lp0_s1_line2),
      .lp0_s1_end2        (lp0_s1_end2),
      .lp0_s1_half        (lp0_s1_half),
      .lp0_s2_wr          (lp0_s2_wr),
      .lp0_s2_idx         (lp0_s2_idx),
      .lp0_s2_fwd_valid   (lp0_s2_fwd_valid),
      .lp0_s2_fwd_sb      (lp0_s2_fwd_sb),
      .lp0_s2_fwd_rob     (lp0_s2_fwd_rob),
      .lp0_s2_line        (lp0_s2_line),
      .lp0_s3_valid       (lp0_s3_valid),
      .lp0_s3_idx         (lp0_s3_idx),
      .lp0_s3_done        (lp0_s3_done),
      .lp0_s3_wait        (lp0_s3_wait),
      .lp0_s3_wait_arg    (lp0_s3_wait_arg),
      .lp1_s0_idx         (lp1_s0_idx),
      .lq_lp1_rd_rob      (lq_lp1_rd_rob),
      .lq_lp1_rd_op       (lq_lp1_rd_op),
      .lq_lp1_rd_mask     (lq_lp1_rd_mask),
      .lq_lp1_rd_sqpos    (lq_lp1_rd_sqpos),
      .lq_lp1_rd_line     (lq_lp1_rd_line),
      .lq_lp1_rd_start    (lq_lp1_rd_start),
      .lq_lp1_rd_end      (lq_lp1_rd_end),
      .lq_lp1_rd_split    (lq_lp1_rd_split),
      .lq_lp1_rd_line2    (lq_lp1_rd_line2),
      .lq_lp1_rd_end2     (lq_lp1_rd_end2),
      .lp1_s1_valid       (lp1_s1_valid),
      .lp1_s1_search      (lp1_s1_search),
      .lp1_s1_idx         (lp1_s1_idx),
      .lp1_s1_line        (lp1_s1_line),
      .lp1_s1_start       (lp1_s1_start),
      .lp1_s1_end         (lp1_s1_end),
      .lp1_s0_bounce      (lp1_s0_bounce),
      .lp1_s1_split       (lp1_s1_split),
      .lp1_s1_line2       (lp1_s1_line2),
      .lp1_s1_end2        (lp1_s1_end2),
      .lp1_s1_half        (lp1_s1_half),
      .lp1_s2_wr          (lp1_s2_wr),
      .lp1_s2_idx         (lp1_s2_idx),
      .lp1_s2_fwd_valid   (lp1_s2_fwd_valid),
      .lp1_s2_fwd_sb      (lp1_s2_fwd_sb),
      .lp1_s2_fwd_rob     (lp1_s2_fwd_rob),
      .lp1_s2_line        (lp1_s2_line),
      .lp1_s3_valid       (lp1_s3_valid),
      .lp1_s3_idx         (lp1_s3_idx),
      .lp1_s3_done        (lp1_s3_done),
      .lp1_s3_wait        (lp1_s3_wait),
      .lp1_s3_wait_arg    (lp1_s3_wait_arg),
      .rp_lp0_pick        (rp_lp0_pick),
      .rp_lp0_pick_idx    (rp_lp0_pick_idx),
      .rp_lp1_pick        (rp_lp1_pick),
      .rp_lp1_pick_idx    (rp_lp1_pick_idx),
      .sq_addr_ready      (sq_addr_ready),
      .sq_a1_valid        (sq_a1_valid),
      .sq_a1_idx          (sq_a1_idx),
      .sq_a1_rob          (sq_a1_rob),
      .sq_a1_line         (sq_a1_line),
      .sq_a1_start        (sq_a1_start),
      .sq_a1_end          (sq_a1_end),
      .sq_a1_split        (sq_a1_split),
      .sq_a1_line2        (sq_a1_line2),
      .sq_a1_end2         (sq_a1_end2),
      .lq_waiting         (lq_waiting),
      .lq_wait_kind       (lq_wait_kind),
      .lq_wait_arg        (lq_wait_arg),
      .lq_link_mask       (lq_link_mask),
      .lq_older_addr_known(lq_older_addr_known),
      .lq_sl_cand         (lq_sl_cand),
      .lq_ll_cand0        (lq_ll_cand0),
      .lq_ll_cand1        (lq_ll_cand1),
      .lq_rob             (lq_rob),
      .rp_lp0_pick_oh     (rp_lp0_pick_oh),
      .rp_lp1_pick_oh     (rp_lp1_pick_oh),
      .lq_sl_late         (lq_sl_late),
      .at_acq_valid       (at_acq_valid),
      .at_acq_rob         (at_acq_rob),
      .lq_acq_cand        (lq_acq_cand),
      .lp0_s3_wait_known  (lp0_s3_wait_known),
      .lp1_s3_wait_known  (lp1_s3_wait_known)
  );

  chl_replay #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_replay (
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
      .fill_valid            (l1fill_valid),
      .fill_tag              (l1fill_tag),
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

  chl_sb #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES),
      .SB_COALESCE(SB_COALESCE)
  ) u_sb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cm_valid            (cm_valid),
      .cm_ready            (cm_ready),
      .cm_ld_cnt           (cm_ld_cnt),
      .cm_sq_cnt           (cm_sq_cnt),
      .sb_cm_fire          (sb_cm_fire),
      .l1st0_valid         (l1st0_valid),
      .l1st0_ready         (l1st0_ready),
      .l1st0_addr          (l1st0_addr),
      .l1st0_data          (l1st0_data),
      .l1st0_mask          (l1st0_mask),
      .l1st1_valid         (l1st1_valid),
      .l1st1_ready         (l1st1_ready),
      .l1st1_addr          (l1st1_addr),
      .l1st1_data          (l1st1_data),
      .l1st1_mask          (l1st1_mask),
      .lp0_s1_search       (lp0_s1_search),
      .lp0_s1_line         (lp0_s1_line),
      .lp0_s1_start        (lp0_s1_start),
      .lp0_s1_end          (lp0_s1_end),
      .sb_lp0_s1_hit       (sb_lp0_s1_hit),
      .sb_lp0_s1_hit_oh    (sb_lp0_s1_hit_oh),
      .lp0_s2_sb_sel       (lp0_s2_sb_sel),
      .sb_lp0_s2_data      (sb_lp0_s2_data),
      .sb_lp0_s2_mask      (sb_lp0_s2_mask),
      .sb_lp0_s2_dw        (sb_lp0_s2_dw),
      .lp1_s1_search       (lp1_s1_search),
      .lp1_s1_line         (lp1_s1_line),
      .lp1_s1_start        (lp1_s1_start),
      .lp1_s1_end          (lp1_s1_end),
      .sb_lp1_s1_hit       (sb_lp1_s1_hit),
      .sb_lp1_s1_hit_oh    (sb_lp1_s1_hit_oh),
      .lp1_s2_sb_sel       (lp1_s2_sb_sel),
      .sb_lp1_s2_data      (sb_lp1_s2_data),
      .sb_lp1_s2_mask      (sb_lp1_s2_mask),
      .sb_lp1_s2_dw        (sb_lp1_s2_dw),
      .reg_coalesce_disable(reg_coalesce_disable),
      .sb_valid            (sb_valid),
      .sb_empty            (sb_empty),
      .sb_ev_stores        (sb_ev_stores),
      .sq_window_kind      (sq_window_kind),
      .sq_window_line      (sq_window_line),
      .sq_window_start     (sq_window_start),
      .sq_window_end       (sq_window_end),
      .sq_window_split     (sq_window_split),
      .sq_window_data      (sq_window_data),
      .sq_window_line2     (sq_window_line2),
      .sq_window_end2      (sq_window_end2)
  );

  chl_atomic #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_atomic (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_head        (rob_head),
      .sb_empty        (sb_empty),
      .fl_valid        (fl_valid),
      .fl_rob          (fl_rob),
      .sq_at_ready     (sq_at_ready),
      .sq_head0_op     (sq_head0_op),
      .sq_head0_rob    (sq_head0_rob),
      .sq_head0_line   (sq_head0_line),
      .sq_head0_start  (sq_head0_start),
      .sq_head0_data   (sq_head0_data),
      .l1at_req_valid  (l1at_req_valid),
      .l1at_req_ready  (l1at_req_ready),
      .l1at_req_kind   (l1at_req_kind),
      .l1at_req_fn     (l1at_req_fn),
      .l1at_req_addr   (l1at_req_addr),
      .l1at_req_size   (l1at_req_size),
      .l1at_req_data   (l1at_req_data),
      .l1at_rsp_valid  (l1at_rsp_valid),
      .l1at_rsp_data   (l1at_rsp_data),
      .l1at_rsp_err    (l1at_rsp_err),
      .l1at_rsp_sc_fail(l1at_rsp_sc_fail),
      .at_acq_valid    (at_acq_valid),
      .at_acq_rob      (at_acq_rob),
      .at_cpl_valid    (at_cpl_valid),
      .at_cpl_exc      (at_cpl_exc),
      .at_cpl_cause    (at_cpl_cause),
      .at_cpl_data     (at_cpl_data)
  );

  generate
    if (MDP_EN != 0) begin : g_mdp
      chl_mdp #(
          .LQ_ENTRIES (LQ_ENTRIES),
          .SQ_ENTRIES (SQ_ENTRIES),
          .SB_ENTRIES (SB_ENTRIES),
          .MDP_ENTRIES(MDP_ENTRIES)
      ) u_mdp (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .alloc_lq_we0          (alloc_lq_we0),
          .alloc_lq_idx0         (alloc_lq_idx0),
          .alloc_lq_pcidx0       (alloc_lq_pcidx0),
          .alloc_lq_we1          (alloc_lq_we1),
          .alloc_lq_idx1         (alloc_lq_idx1),
          .alloc_lq_pcidx1       (alloc_lq_pcidx1),
          .alloc_sq_we0          (alloc_sq_we0),
          .alloc_sq_idx0         (alloc_sq_idx0),
          .alloc_sq_op0          (alloc_sq_op0),
          .alloc_sq_pcidx0       (alloc_sq_pcidx0),
          .alloc_sq_we1          (alloc_sq_we1),
          .alloc_sq_idx1         (alloc_sq_idx1),
          .alloc_sq_op1          (alloc_sq_op1),
          .alloc_sq_pcidx1       (alloc_sq_pcidx1),
          .lp0_s0_idx            (lp0_s0_idx),
          .lp0_s1_valid          (lp0_s1_valid),
          .lp0_s1_mask           (lp0_s1_mask),
          .lp0_s1_mask_lo        (lp0_s1_mask_lo),
          .lp1_s0_idx            (lp1_s0_idx),
          .lp1_s1_valid          (lp1_s1_valid),
          .lp1_s1_mask           (lp1_s1_mask),
          .lp1_s1_mask_lo        (lp1_s1_mask_lo),
          .sq_addr_ready         (sq_addr_ready),
          .rp_train_valid        (rp_train_valid),
          .rp_train_lq_idx       (rp_train_lq_idx),
          .rp_train_sq_idx       (rp_train_sq_idx),
          .reg_mdp_disable       (reg_mdp_disable),
          .reg_mdp_clear_interval(reg_mdp_clear_interval),
          .mdp_lp0_s2_wait       (mdp_lp0_s2_wait),
          .mdp_lp0_s2_sq         (mdp_lp0_s2_sq),
          .mdp_lp1_s2_wait       (mdp_lp1_s2_wait),
          .mdp_lp1_s2_sq         (mdp_lp1_s2_sq)
      );
    end else begin : g_no_mdp
      assign mdp_lp0_s2_wait = 1'b0;
      assign mdp_lp0_s2_sq   = {SQ_IDX_W{1'b0}};
      assign mdp_lp1_s2_wait = 1'b0;
      assign mdp_lp1_s2_sq   = {SQ_IDX_W{1'b0}};
    end
  endgenerate

  chl_regs #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES),
      .MDP_EN     (MDP_EN),
      .SB_COALESCE(SB_COALESCE)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_req_valid         (reg_req_valid),
      .reg_req_ready         (reg_req_ready),
      .reg_req_addr          (reg_req_addr),
      .reg_req_write         (reg_req_write),
      .reg_req_wdata         (reg_req_wdata),
      .reg_rsp_valid         (reg_rsp_valid),
      .reg_rsp_rdata         (reg_rsp_rdata),
      .reg_conservative      (reg_conservative),
      .reg_mdp_disable       (reg_mdp_disable),
      .reg_coalesce_disable  (reg_coalesce_disable),
      .reg_mdp_clear_interval(reg_mdp_clear_interval),
      .sb_cm_fire            (sb_cm_fire),
      .cm_ld_cnt             (cm_ld_cnt),
      .sb_ev_stores          (sb_ev_stores),
      .lp0_ev_forward        (lp0_ev_forward),
      .lp0_ev_replay         (lp0_ev_replay),
      .lp0_ev_wait           (lp0_ev_wait),
      .lp1_ev_forward        (lp1_ev_forward),
      .lp1_ev_replay         (lp1_ev_replay),
      .lp1_ev_wait           (lp1_ev_wait),
      .rp_ev_flush_store_load(rp_ev_flush_store_load),
      .rp_ev_flush_order     (rp_ev_flush_order)
  );

endmodule
