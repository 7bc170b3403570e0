module chl_l1d_maint (
    clk,
    rst_n,
    gnt_valid,
    gnt_ready,
    gnt_id,
    gnt_perm,
    gnt_err,
    gnt_data,
    ms_gnt_line,
    ms_gnt_kind,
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
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    l1fill_valid,
    l1fill_tag,
    at_step_valid,
    mt_at_accept,
    at_step_line,
    at_step_read,
    at_step_write,
    at_step_bank,
    mt_at_m1,
    mt_at_owned_m1,
    mt_at_way_m1,
    at_lr_hold,
    at_resv_line,
    mt_leave_valid_m1,
    mt_leave_line_m1,
    mt_ma_valid,
    mt_ma_set,
    mt_look_valid_m0,
    mt_look_set_m0,
    mt_look_tag_m0,
    tag_sh_hit,
    tag_sh_way,
    tag_sh_state,
    tag_sh_victim_way,
    tag_sh_victim_state,
    tag_sh_victim_tag,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_state_way_m1,
    mt_state_m1,
    mt_grant_m1,
    mt_read_m1,
    mt_read_banks_m1,
    mt_read_set_m1,
    mt_read_way_m1,
    dat_rdata,
    mt_install_we_m2,
    mt_install_set_m2,
    mt_install_way_m2,
    mt_install_tag_m2,
    mt_install_state_m2,
    mt_fill_we_m2,
    mt_fill_set_m2,
    mt_fill_way_m2,
    mt_fill_data_m2,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_wb_valid,
    mt_wb_line,
    mt_ev_fill,
    mt_ev_writeback,
    mt_ev_snoop,
    mt_ev_snoop_dirty
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input gnt_valid;
  output gnt_ready;
  input [MSHR_TAG_W-1:0] gnt_id;
  input gnt_perm;
  input gnt_err;
  input [LINE_DATA_W-1:0] gnt_data;
  input [LINE_W-1:0] ms_gnt_line;
  input ms_gnt_kind;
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
  output coh_valid;
  input coh_ready;
  output [LINE_W-1:0] coh_line;
  output coh_kind;
  output l1fill_valid;
  output [MSHR_TAG_W-1:0] l1fill_tag;
  input at_step_valid;
  output mt_at_accept;
  input [LINE_W-1:0] at_step_line;
  input at_step_read;
  input at_step_write;
  input [BANK_W-1:0] at_step_bank;
  output mt_at_m1;
  output mt_at_owned_m1;
  output [WAY_W-1:0] mt_at_way_m1;
  input at_lr_hold;
  input [LINE_W-1:0] at_resv_line;
  output mt_leave_valid_m1;
  output [LINE_W-1:0] mt_leave_line_m1;
  output mt_ma_valid;
  output [SET_W-1:0] mt_ma_set;
  output mt_look_valid_m0;
  output [SET_W-1:0] mt_look_set_m0;
  output [TAG_W-1:0] mt_look_tag_m0;
  input tag_sh_hit;
  input [WAY_W-1:0] tag_sh_way;
  input [STATE_W-1:0] tag_sh_state;
  input [WAY_W-1:0] tag_sh_victim_way;
  input [STATE_W-1:0] tag_sh_victim_state;
  input [TAG_W-1:0] tag_sh_victim_tag;
  output mt_state_we_m1;
  output [SET_W-1:0] mt_state_set_m1;
  output [WAY_W-1:0] mt_state_way_m1;
  output [STATE_W-1:0] mt_state_m1;
  output mt_grant_m1;
  output mt_read_m1;
  output [BANKS-1:0] mt_read_banks_m1;
  output [SET_W-1:0] mt_read_set_m1;
  output [WAY_W-1:0] mt_read_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output mt_install_we_m2;
  output [SET_W-1:0] mt_install_set_m2;
  output [WAY_W-1:0] mt_install_way_m2;
  output [TAG_W-1:0] mt_install_tag_m2;
  output [STATE_W-1:0] mt_install_state_m2;
  output mt_fill_we_m2;
  output [SET_W-1:0] mt_fill_set_m2;
  output [WAY_W-1:0] mt_fill_way_m2;
  output [LINE_DATA_W-1:0] mt_fill_data_m2;
  output mt_fill_valid_m2;
  output [MSHR_TAG_W-1:0] mt_fill_id_m2;
  output mt_fill_err_m2;
  output [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  output [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  output mt_ev_fill;
  output mt_ev_writeback;
  output mt_ev_snoop;
  output mt_ev_snoop_dirty;

endmodule
