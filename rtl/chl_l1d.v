module chl_l1d (
    clk,
    rst_n,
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
    acq_valid,
    acq_ready,
    acq_id,
    acq_line,
    acq_kind,
    gnt_valid,
    gnt_ready,
    gnt_id,
    gnt_perm,
    gnt_err,
    gnt_data,
    gack_valid,
    gack_ready,
    gack_id,
    snp_valid,
    snp_ready,
    snp_line,
    snp_kind,
    srsp_valid,
    srsp_ready,
    srsp_held,
    srsp_dirty,
    srsp_data,
    wb_valid,
    wb_ready,
    wb_line,
    wb_kind,
    wb_data,
    wback_valid,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    l1d_err
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input l1ld0_req_valid;
  output l1ld0_req_ready;
  input [PA_W-1:0] l1ld0_req_addr;
  input [SIZE_W-1:0] l1ld0_req_size;
  output l1ld0_rsp_valid;
  output [L1_STATUS_W-1:0] l1ld0_rsp_status;
  output [MSHR_TAG_W-1:0] l1ld0_rsp_tag;
  output [DATA_W-1:0] l1ld0_rsp_data;
  input l1ld1_req_valid;
  output l1ld1_req_ready;
  input [PA_W-1:0] l1ld1_req_addr;
  input [SIZE_W-1:0] l1ld1_req_size;
  output l1ld1_rsp_valid;
  output [L1_STATUS_W-1:0] l1ld1_rsp_status;
  output [MSHR_TAG_W-1:0] l1ld1_rsp_tag;
  output [DATA_W-1:0] l1ld1_rsp_data;
  output l1fill_valid;
  output [MSHR_TAG_W-1:0] l1fill_tag;
  input l1st0_valid;
  output l1st0_ready;
  input [DW_W-1:0] l1st0_addr;
  input [DATA_W-1:0] l1st0_data;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  output l1st1_ready;
  input [DW_W-1:0] l1st1_addr;
  input [DATA_W-1:0] l1st1_data;
  input [DW_BYTES-1:0] l1st1_mask;
  input l1at_req_valid;
  output l1at_req_ready;
  input [ATOM_KIND_W-1:0] l1at_req_kind;
  input [AMO_FN_W-1:0] l1at_req_fn;
  input [PA_W-1:0] l1at_req_addr;
  input [SIZE_W-1:0] l1at_req_size;
  input [DATA_W-1:0] l1at_req_data;
  output l1at_rsp_valid;
  output [DATA_W-1:0] l1at_rsp_data;
  output l1at_rsp_err;
  output l1at_rsp_sc_fail;
  output coh_valid;
  input coh_ready;
  output [LINE_W-1:0] coh_line;
  output coh_kind;
  output acq_valid;
  input acq_ready;
  output [MSHR_TAG_W-1:0] acq_id;
  output [LINE_W-1:0] acq_line;
  output acq_kind;
  input gnt_valid;
  output gnt_ready;
  input [MSHR_TAG_W-1:0] gnt_id;
  input gnt_perm;
  input gnt_err;
  input [LINE_DATA_W-1:0] gnt_data;
  output gack_valid;
  input gack_ready;
  output [MSHR_TAG_W-1:0] gack_id;
  input snp_valid;
  output snp_ready;
  input [LINE_W-1:0] snp_line;
  input snp_kind;
  output srsp_valid;
  input srsp_ready;
  output srsp_held;
  output srsp_dirty;
  output [LINE_DATA_W-1:0] srsp_data;
  output wb_valid;
  input wb_ready;
  output [LINE_W-1:0] wb_line;
  output wb_kind;
  output [LINE_DATA_W-1:0] wb_data;
  input wback_valid;
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;
  output l1d_err;

  wire [SET_W-1:0] ld0_look_set_c1;
  wire [TAG_W-1:0] ld0_look_tag_c1;
  wire ld0_accept_c1;
  wire tag_ld0_hit_c1;
  wire [WAY_W-1:0] tag_ld0_way_c1;
  wire [BANKS-1:0] ld0_bank_req_c1;
  wire dat_ld0_grant_c1;
  wire ld0_read_c1;
  wire [WAY_W-1:0] ld0_read_way_c1;
  wire [BANKS*DATA_W-1:0] dat_rdata;
  wire ld0_miss_valid_c2;
  wire [LINE_W-1:0] ld0_miss_line_c2;
  wire [L1_STATUS_W-1:0] ms_ld0_status_c2;
  wire [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  wire ld0_ev_hit;
  wire ld0_ev_miss;
  wire ld0_ev_refused;
  wire [SET_W-1:0] ld1_look_set_c1;
  wire [TAG_W-1:0] ld1_look_tag_c1;
  wire ld1_accept_c1;
  wire tag_ld1_hit_c1;
  wire [WAY_W-1:0] tag_ld1_way_c1;
  wire [BANKS-1:0] ld1_bank_req_c1;
  wire dat_ld1_grant_c1;
  wire ld1_read_c1;
  wire [WAY_W-1:0] ld1_read_way_c1;
  wire ld1_miss_valid_c2;
  wire [LINE_W-1:0] ld1_miss_line_c2;
  wire [L1_STATUS_W-1:0] ms_ld1_status_c2;
  wire [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  wire ld1_ev_hit;
  wire ld1_ev_miss;
  wire ld1_ev_refused;
  wire mt_look_valid_m0;
  wire [SET_W-1:0] mt_look_set_m0;
  wire [TAG_W-1:0] mt_look_tag_m0;
  wire [SET_W-1:0] st_look_set;
  wire [TAG_W-1:0] st_look_tag;
  wire tag_sh_hit;
  wire [WAY_W-1:0] tag_sh_way;
  wire [STATE_W-1:0] tag_sh_state;
  wire [WAY_W-1:0] tag_sh_victim_way;
  wire [STATE_W-1:0] tag_sh_victim_state;
  wire [TAG_W-1:0] tag_sh_victim_tag;
  wire mt_state_we_m1;
  wire [SET_W-1:0] mt_state_set_m1;
  wire [WAY_W-1:0] mt_state_way_m1;
  wire [STATE_W-1:0] mt_state_m1;
  wire mt_install_we_m2;
  wire [SET_W-1:0] mt_install_set_m2;
  wire [WAY_W-1:0] mt_install_way_m2;
  wire [TAG_W-1:0] mt_install_tag_m2;
  wire [STATE_W-1:0] mt_install_state_m2;
  wire [2-1:0] st_write_valid;
  wire [2*SET_W-1:0] st_write_set;
  wire [2*WAY_W-1:0] st_write_way;
  wire mt_read_m1;
  wire [BANKS-1:0] mt_read_banks_m1;
  wire [SET_W-1:0] mt_read_set_m1;
  wire [WAY_W-1:0] mt_read_way_m1;
  wire mt_fill_we_m2;
  wire [SET_W-1:0] mt_fill_set_m2;
  wire [WAY_W-1:0] mt_fill_way_m2;
  wire [LINE_DATA_W-1:0] mt_fill_data_m2;
  wire at_write_valid;
  wire [SET_W-1:0] at_write_set;
  wire [WAY_W-1:0] at_write_way;
  wire [BANK_W-1:0] at_write_bank;
  wire [DATA_W-1:0] at_write_data;
  wire [DW_BYTES-1:0] at_write_mask;
  wire [2-1:0] st_busy_valid;
  wire [2*BANK_W-1:0] st_write_bank;
  wire [2*DATA_W-1:0] st_write_data;
  wire [2*DW_BYTES-1:0] st_write_mask;
  wire st_acq_valid;
  wire [LINE_W-1:0] st_acq_line;
  wire [OWN_W-1:0] ms_st_own;
  wire [MSHR_TAG_W-1:0] ms_st_id;
  wire at_acq_valid;
  wire [LINE_W-1:0] at_acq_line;
  wire [OWN_W-1:0] ms_at_own;
  wire [MSHR_TAG_W-1:0] ms_at_id;
  wire [L1D_MSHRS-1:0] ms_error;
  wire [LINE_W-1:0] ms_gnt_line;
  wire ms_gnt_kind;
  wire ms_gnt_waiting;
  wire mt_fill_valid_m2;
  wire [MSHR_TAG_W-1:0] mt_fill_id_m2;
  wire mt_fill_err_m2;
  wire [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  wire [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  wire ms_ev_getm;
  wire st_look_valid;
  wire mt_ma_valid;
  wire [SET_W-1:0] mt_ma_set;
  wire mt_grant_m1;
  wire at_write_next;
  wire [BANK_W-1:0] at_write_next_bank;
  wire st_err_valid;
  wire [LINE_W-1:0] st_err_line;
  wire [2-1:0] st_ev_writes;
  wire at_step_valid;
  wire at_step_granted;
  wire mt_at_accept;
  wire [LINE_W-1:0] at_step_line;
  wire at_step_read;
  wire at_step_write;
  wire [BANK_W-1:0] at_step_bank;
  wire mt_at_m1;
  wire mt_at_owned_m1;
  wire [WAY_W-1:0] mt_at_way_m1;
  wire at_lr_hold;
  wire [LINE_W-1:0] at_resv_line;
  wire mt_leave_valid_m1;
  wire [LINE_W-1:0] mt_leave_line_m1;
  wire mt_ev_fill;
  wire mt_ev_writeback;
  wire mt_ev_snoop;
  wire mt_ev_snoop_dirty;
  wire [REG_DATA_W-1:0] reg_lr_hold;

  chl_l1d_ldpipe #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_ldpipe0 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(l1ld0_req_valid),
      .req_ready(l1ld0_req_ready),
      .req_addr(l1ld0_req_addr),
      .req_size(l1ld0_req_size),
      .rsp_valid(l1ld0_rsp_valid),
      .rsp_status(l1ld0_rsp_status),
      .rsp_tag(l1ld0_rsp_tag),
      .rsp_data(l1ld0_rsp_data),
      .ld_look_set_c1(ld0_look_set_c1),
      .ld_look_tag_c1(ld0_look_tag_c1),
      .ld_accept_c1(ld0_accept_c1),
      .tag_hit_c1(tag_ld0_hit_c1),
      .tag_way_c1(tag_ld0_way_c1),
      .ld_bank_req_c1(ld0_bank_req_c1),
      .dat_grant_c1(dat_ld0_grant_c1),
      .ld_read_c1(ld0_read_c1),
      .ld_read_way_c1(ld0_read_way_c1),
      .dat_rdata(dat_rdata),
      .ld_miss_valid_c2(ld0_miss_valid_c2),
      .ld_miss_line_c2(ld0_miss_line_c2),
      .ms_status_c2(ms_ld0_status_c2),
      .ms_tag_c2(ms_ld0_tag_c2),
      .ld_ev_hit(ld0_ev_hit),
      .ld_ev_miss(ld0_ev_miss),
      .ld_ev_refused(ld0_ev_refused)
  );

  chl_l1d_ldpipe #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_ldpipe1 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(l1ld1_req_valid),
      .req_ready(l1ld1_req_ready),
      .req_addr(l1ld1_req_addr),
      .req_size(l1ld1_req_size),
      .rsp_valid(l1ld1_rsp_valid),
      .rsp_status(l1ld1_rsp_status),
      .rsp_tag(l1ld1_rsp_tag),
      .rsp_data(l1ld1_rsp_data),
      .ld_look_set_c1(ld1_look_set_c1),
      .ld_look_tag_c1(ld1_look_tag_c1),
      .ld_accept_c1(ld1_accept_c1),
      .tag_hit_c1(tag_ld1_hit_c1),
      .tag_way_c1(tag_ld1_way_c1),
      .ld_bank_req_c1(ld1_bank_req_c1),
      .dat_grant_c1(dat_ld1_grant_c1),
      .ld_read_c1(ld1_read_c1),
      .ld_read_way_c1(ld1_read_way_c1),
      .dat_rdata(dat_rdata),
      .ld_miss_valid_c2(ld1_miss_valid_c2),
      .ld_miss_line_c2(ld1_miss_line_c2),
      .ms_status_c2(ms_ld1_status_c2),
      .ms_tag_c2(ms_ld1_tag_c2),
      .ld_ev_hit(ld1_ev_hit),
      .ld_ev_miss(ld1_ev_miss),
      .ld_ev_refused(ld1_ev_refused)
  );

  chl_l1d_tags #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .ld0_look_set_c1(ld0_look_set_c1),
      .ld0_look_tag_c1(ld0_look_tag_c1),
      .ld0_accept_c1(ld0_accept_c1),
      .tag_ld0_hit_c1(tag_ld0_hit_c1),
      .tag_ld0_way_c1(tag_ld0_way_c1),
      .ld1_look_set_c1(ld1_look_set_c1),
      .ld1_look_tag_c1(ld1_look_tag_c1),
      .ld1_accept_c1(ld1_accept_c1),
      .tag_ld1_hit_c1(tag_ld1_hit_c1),
      .tag_ld1_way_c1(tag_ld1_way_c1),
      .mt_look_valid_m0(mt_look_valid_m0),
      .mt_look_set_m0(mt_look_set_m0),
      .mt_look_tag_m0(mt_look_tag_m0),
      .st_look_set(st_look_set),
      .st_look_tag(st_look_tag),
      .tag_sh_hit(tag_sh_hit),
      .tag_sh_way(tag_sh_way),
      .tag_sh_state(tag_sh_state),
      .tag_sh_victim_way(tag_sh_victim_way),
      .tag_sh_victim_state(tag_sh_victim_state),
      .tag_sh_victim_tag(tag_sh_victim_tag),
      .mt_state_we_m1(mt_state_we_m1),
      .mt_state_set_m1(mt_state_set_m1),
      .mt_state_way_m1(mt_state_way_m1),
      .mt_state_m1(mt_state_m1),
      .mt_install_we_m2(mt_install_we_m2),
      .mt_install_set_m2(mt_install_set_m2),
      .mt_install_way_m2(mt_install_way_m2),
      .mt_install_tag_m2(mt_install_tag_m2),
      .mt_install_state_m2(mt_install_state_m2),
      .st_write_valid(st_write_valid),
      .st_write_set(st_write_set),
      .st_write_way(st_write_way)
  );

  chl_l1d_data #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .ld0_bank_req_c1(ld0_bank_req_c1),
      .ld0_look_set_c1(ld0_look_set_c1),
      .ld0_read_c1(ld0_read_c1),
      .ld0_read_way_c1(ld0_read_way_c1),
      .dat_ld0_grant_c1(dat_ld0_grant_c1),
      .ld1_bank_req_c1(ld1_bank_req_c1),
      .ld1_look_set_c1(ld1_look_set_c1),
      .ld1_read_c1(ld1_read_c1),
      .ld1_read_way_c1(ld1_read_way_c1),
      .dat_ld1_grant_c1(dat_ld1_grant_c1),
      .mt_read_m1(mt_read_m1),
      .mt_read_banks_m1(mt_read_banks_m1),
      .mt_read_set_m1(mt_read_set_m1),
      .mt_read_way_m1(mt_read_way_m1),
      .dat_rdata(dat_rdata),
      .mt_fill_we_m2(mt_fill_we_m2),
      .mt_fill_set_m2(mt_fill_set_m2),
      .mt_fill_way_m2(mt_fill_way_m2),
      .mt_fill_data_m2(mt_fill_data_m2),
      .at_write_valid(at_write_valid),
      .at_write_set(at_write_set),
      .at_write_way(at_write_way),
      .at_write_bank(at_write_bank),
      .at_write_data(at_write_data),
      .at_write_mask(at_write_mask),
      .st_busy_valid(st_busy_valid),
      .st_write_valid(st_write_valid),
      .st_write_set(st_write_set),
      .st_write_way(st_write_way),
      .st_write_bank(st_write_bank),
      .st_write_data(st_write_data),
      .st_write_mask(st_write_mask)
  );

  chl_l1d_mshr #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .ld0_miss_valid_c2(ld0_miss_valid_c2),
      .ld0_miss_line_c2(ld0_miss_line_c2),
      .ms_ld0_status_c2(ms_ld0_status_c2),
      .ms_ld0_tag_c2(ms_ld0_tag_c2),
      .ld1_miss_valid_c2(ld1_miss_valid_c2),
      .ld1_miss_line_c2(ld1_miss_line_c2),
      .ms_ld1_status_c2(ms_ld1_status_c2),
      .ms_ld1_tag_c2(ms_ld1_tag_c2),
      .st_acq_valid(st_acq_valid),
      .st_acq_line(st_acq_line),
      .ms_st_own(ms_st_own),
      .ms_st_id(ms_st_id),
      .at_acq_valid(at_acq_valid),
      .at_acq_line(at_acq_line),
      .ms_at_own(ms_at_own),
      .ms_at_id(ms_at_id),
      .ms_error(ms_error),
      .acq_valid(acq_valid),
      .acq_ready(acq_ready),
      .acq_id(acq_id),
      .acq_line(acq_line),
      .acq_kind(acq_kind),
      .gnt_id(gnt_id),
      .ms_gnt_line(ms_gnt_line),
      .ms_gnt_kind(ms_gnt_kind),
      .ms_gnt_waiting(ms_gnt_waiting),
      .mt_fill_valid_m2(mt_fill_valid_m2),
      .mt_fill_id_m2(mt_fill_id_m2),
      .mt_fill_err_m2(mt_fill_err_m2),
      .mt_wb_valid(mt_wb_valid),
      .mt_wb_line(mt_wb_line),
      .gack_valid(gack_valid),
      .gack_ready(gack_ready),
      .gack_id(gack_id),
      .ms_ev_getm(ms_ev_getm)
  );

  chl_l1d_store #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .l1st0_valid(l1st0_valid),
      .l1st0_ready(l1st0_ready),
      .l1st0_addr(l1st0_addr),
      .l1st0_data(l1st0_data),
      .l1st0_mask(l1st0_mask),
      .l1st1_valid(l1st1_valid),
      .l1st1_ready(l1st1_ready),
      .l1st1_addr(l1st1_addr),
      .l1st1_data(l1st1_data),
      .l1st1_mask(l1st1_mask),
      .st_look_valid(st_look_valid),
      .st_look_set(st_look_set),
      .st_look_tag(st_look_tag),
      .mt_look_valid_m0(mt_look_valid_m0),
      .mt_look_set_m0(mt_look_set_m0),
      .tag_sh_hit(tag_sh_hit),
      .tag_sh_way(tag_sh_way),
      .tag_sh_state(tag_sh_state),
      .mt_state_we_m1(mt_state_we_m1),
      .mt_state_set_m1(mt_state_set_m1),
      .mt_install_we_m2(mt_install_we_m2),
      .mt_install_set_m2(mt_install_set_m2),
      .mt_ma_valid(mt_ma_valid),
      .mt_ma_set(mt_ma_set),
      .mt_grant_m1(mt_grant_m1),
      .at_write_next(at_write_next),
      .at_write_next_bank(at_write_next_bank),
      .st_acq_valid(st_acq_valid),
      .st_acq_line(st_acq_line),
      .ms_st_own(ms_st_own),
      .ms_st_id(ms_st_id),
      .ms_error(ms_error),
      .mt_fill_valid_m2(mt_fill_valid_m2),
      .mt_fill_id_m2(mt_fill_id_m2),
      .st_busy_valid(st_busy_valid),
      .st_write_valid(st_write_valid),
      .st_write_set(st_write_set),
      .st_write_way(st_write_way),
      .st_write_bank(st_write_bank),
      .st_write_data(st_write_data),
      .st_write_mask(st_write_mask),
      .st_err_valid(st_err_valid),
      .st_err_line(st_err_line),
      .st_ev_writes(st_ev_writes)
  );

  chl_l1d_maint #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .gnt_valid(gnt_valid),
      .gnt_ready(gnt_ready),
      .gnt_id(gnt_id),
      .gnt_perm(gnt_perm),
      .gnt_err(gnt_err),
      .gnt_data(gnt_data),
      .ms_gnt_line(ms_gnt_line),
      .ms_gnt_kind(ms_gnt_kind),
      .gack_valid(gack_valid),
      .gack_ready(gack_ready),
      .gack_id(gack_id),
      .snp_valid(snp_valid),
      .snp_ready(snp_ready),
      .snp_line(snp_line),
      .snp_kind(snp_kind),
      .srsp_valid(srsp_valid),
      .srsp_ready(srsp_ready),
      .srsp_held(srsp_held),
      .srsp_dirty(srsp_dirty),
      .srsp_data(srsp_data),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_line(wb_line),
      .wb_kind(wb_kind),
      .wb_data(wb_data),
      .wback_valid(wback_valid),
      .coh_valid(coh_valid),
      .coh_ready(coh_ready),
      .coh_line(coh_line),
      .coh_kind(coh_kind),
      .l1fill_valid(l1fill_valid),
      .l1fill_tag(l1fill_tag),
      .at_step_valid(at_step_valid),
      .at_step_granted(at_step_granted),
      .mt_at_accept(mt_at_accept),
      .at_step_line(at_step_line),
      .at_step_read(at_step_read),
      .at_step_write(at_step_write),
      .at_step_bank(at_step_bank),
      .mt_at_m1(mt_at_m1),
      .mt_at_owned_m1(mt_at_owned_m1),
      .mt_at_way_m1(mt_at_way_m1),
      .at_lr_hold(at_lr_hold),
      .at_resv_line(at_resv_line),
      .mt_leave_valid_m1(mt_leave_valid_m1),
      .mt_leave_line_m1(mt_leave_line_m1),
      .mt_ma_valid(mt_ma_valid),
      .mt_ma_set(mt_ma_set),
      .mt_look_valid_m0(mt_look_valid_m0),
      .mt_look_set_m0(mt_look_set_m0),
      .mt_look_tag_m0(mt_look_tag_m0),
      .tag_sh_hit(tag_sh_hit),
      .tag_sh_way(tag_sh_way),
      .tag_sh_state(tag_sh_state),
      .tag_sh_victim_way(tag_sh_victim_way),
      .tag_sh_victim_state(tag_sh_victim_state),
      .tag_sh_victim_tag(tag_sh_victim_tag),
      .mt_state_we_m1(mt_state_we_m1),
      .mt_state_set_m1(mt_state_set_m1),
      .mt_state_way_m1(mt_state_way_m1),
      .mt_state_m1(mt_state_m1),
      .mt_grant_m1(mt_grant_m1),
      .mt_read_m1(mt_read_m1),
      .mt_read_banks_m1(mt_read_banks_m1),
      .mt_read_set_m1(mt_read_set_m1),
      .mt_read_way_m1(mt_read_way_m1),
      .dat_rdata(dat_rdata),
      .mt_install_we_m2(mt_install_we_m2),
      .mt_install_set_m2(mt_install_set_m2),
      .mt_install_way_m2(mt_install_way_m2),
      .mt_install_tag_m2(mt_install_tag_m2),
      .mt_install_state_m2(mt_install_state_m2),
      .mt_fill_we_m2(mt_fill_we_m2),
      .mt_fill_set_m2(mt_fill_set_m2),
      .mt_fill_way_m2(mt_fill_way_m2),
      .mt_fill_data_m2(mt_fill_data_m2),
      .mt_fill_valid_m2(mt_fill_valid_m2),
      .mt_fill_id_m2(mt_fill_id_m2),
      .mt_fill_err_m2(mt_fill_err_m2),
      .mt_wb_valid(mt_wb_valid),
      .mt_wb_line(mt_wb_line),
      .mt_ev_fill(mt_ev_fill),
      .mt_ev_writeback(mt_ev_writeback),
      .mt_ev_snoop(mt_ev_snoop),
      .mt_ev_snoop_dirty(mt_ev_snoop_dirty)
  );

  chl_l1d_atomic #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .l1at_req_valid(l1at_req_valid),
      .l1at_req_ready(l1at_req_ready),
      .l1at_req_kind(l1at_req_kind),
      .l1at_req_fn(l1at_req_fn),
      .l1at_req_addr(l1at_req_addr),
      .l1at_req_size(l1at_req_size),
      .l1at_req_data(l1at_req_data),
      .l1at_rsp_valid(l1at_rsp_valid),
      .l1at_rsp_data(l1at_rsp_data),
      .l1at_rsp_err(l1at_rsp_err),
      .l1at_rsp_sc_fail(l1at_rsp_sc_fail),
      .at_step_valid(at_step_valid),
      .at_step_granted(at_step_granted),
      .mt_at_accept(mt_at_accept),
      .at_step_line(at_step_line),
      .at_step_read(at_step_read),
      .at_step_write(at_step_write),
      .at_step_bank(at_step_bank),
      .mt_at_m1(mt_at_m1),
      .mt_at_owned_m1(mt_at_owned_m1),
      .mt_at_way_m1(mt_at_way_m1),
      .dat_rdata(dat_rdata),
      .at_acq_valid(at_acq_valid),
      .at_acq_line(at_acq_line),
      .ms_at_own(ms_at_own),
      .ms_at_id(ms_at_id),
      .mt_fill_valid_m2(mt_fill_valid_m2),
      .mt_fill_id_m2(mt_fill_id_m2),
      .mt_fill_err_m2(mt_fill_err_m2),
      .mt_leave_valid_m1(mt_leave_valid_m1),
      .mt_leave_line_m1(mt_leave_line_m1),
      .at_write_valid(at_write_valid),
      .at_write_set(at_write_set),
      .at_write_way(at_write_way),
      .at_write_bank(at_write_bank),
      .at_write_data(at_write_data),
      .at_write_mask(at_write_mask),
      .at_write_next(at_write_next),
      .at_write_next_bank(at_write_next_bank),
      .reg_lr_hold(reg_lr_hold),
      .at_lr_hold(at_lr_hold),
      .at_resv_line(at_resv_line)
  );

  chl_l1d_regs #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_req_valid(reg_req_valid),
      .reg_req_ready(reg_req_ready),
      .reg_req_addr(reg_req_addr),
      .reg_req_write(reg_req_write),
      .reg_req_wdata(reg_req_wdata),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp_rdata(reg_rsp_rdata),
      .reg_lr_hold(reg_lr_hold),
      .l1d_err(l1d_err),
      .st_err_valid(st_err_valid),
      .st_err_line(st_err_line),
      .ld0_ev_hit(ld0_ev_hit),
      .ld0_ev_miss(ld0_ev_miss),
      .ld0_ev_refused(ld0_ev_refused),
      .ld1_ev_hit(ld1_ev_hit),
      .ld1_ev_miss(ld1_ev_miss),
      .ld1_ev_refused(ld1_ev_refused),
      .st_ev_writes(st_ev_writes),
      .ms_ev_getm(ms_ev_getm),
      .mt_ev_fill(mt_ev_fill),
      .mt_ev_writeback(mt_ev_writeback),
      .mt_ev_snoop(mt_ev_snoop),
      .mt_ev_snoop_dirty(mt_ev_snoop_dirty)
  );

endmodule
