module chl_l1d_mshr (
    clk,
    rst_n,
    ld0_miss_valid_c2,
    ld0_miss_line_c2,
    ms_ld0_status_c2,
    ms_ld0_tag_c2,
    ld1_miss_valid_c2,
    ld1_miss_line_c2,
    ms_ld1_status_c2,
    ms_ld1_tag_c2,
    st_acq_valid,
    st_acq_line,
    ms_st_own,
    ms_st_id,
    at_acq_valid,
    at_acq_line,
    ms_at_own,
    ms_at_id,
    acq_valid,
    acq_ready,
    acq_id,
    acq_line,
    acq_kind,
    gnt_id,
    ms_gnt_line,
    ms_gnt_kind,
    ms_gnt_waiting,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_wb_valid,
    mt_wb_line,
    ms_ev_getm
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input ld0_miss_valid_c2;
  input [LINE_W-1:0] ld0_miss_line_c2;
  output [L1_STATUS_W-1:0] ms_ld0_status_c2;
  output [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  input ld1_miss_valid_c2;
  input [LINE_W-1:0] ld1_miss_line_c2;
  output [L1_STATUS_W-1:0] ms_ld1_status_c2;
  output [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  input st_acq_valid;
  input [LINE_W-1:0] st_acq_line;
  output [OWN_W-1:0] ms_st_own;
  output [MSHR_TAG_W-1:0] ms_st_id;
  input at_acq_valid;
  input [LINE_W-1:0] at_acq_line;
  output [OWN_W-1:0] ms_at_own;
  output [MSHR_TAG_W-1:0] ms_at_id;
  output acq_valid;
  input acq_ready;
  output [MSHR_TAG_W-1:0] acq_id;
  output [LINE_W-1:0] acq_line;
  output acq_kind;
  input [MSHR_TAG_W-1:0] gnt_id;
  output [LINE_W-1:0] ms_gnt_line;
  output ms_gnt_kind;
  output ms_gnt_waiting;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  input [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  output ms_ev_getm;

endmodule
