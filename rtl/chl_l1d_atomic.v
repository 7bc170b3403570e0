module chl_l1d_atomic (
    clk,
    rst_n,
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
    at_step_valid,
    mt_at_accept,
    at_step_line,
    at_step_read,
    at_step_write,
    at_step_bank,
    mt_at_m1,
    mt_at_owned_m1,
    mt_at_way_m1,
    dat_rdata,
    at_acq_valid,
    at_acq_line,
    ms_at_own,
    ms_at_id,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_leave_valid_m1,
    mt_leave_line_m1,
    at_write_valid,
    at_write_set,
    at_write_way,
    at_write_bank,
    at_write_data,
    at_write_mask,
    at_write_next,
    at_write_next_bank,
    reg_lr_hold,
    at_lr_hold,
    at_resv_line
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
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
  output at_step_valid;
  input mt_at_accept;
  output [LINE_W-1:0] at_step_line;
  output at_step_read;
  output at_step_write;
  output [BANK_W-1:0] at_step_bank;
  input mt_at_m1;
  input mt_at_owned_m1;
  input [WAY_W-1:0] mt_at_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output at_acq_valid;
  output [LINE_W-1:0] at_acq_line;
  input [OWN_W-1:0] ms_at_own;
  input [MSHR_TAG_W-1:0] ms_at_id;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input mt_leave_valid_m1;
  input [LINE_W-1:0] mt_leave_line_m1;
  output at_write_valid;
  output [SET_W-1:0] at_write_set;
  output [WAY_W-1:0] at_write_way;
  output [BANK_W-1:0] at_write_bank;
  output [DATA_W-1:0] at_write_data;
  output [DW_BYTES-1:0] at_write_mask;
  output at_write_next;
  output [BANK_W-1:0] at_write_next_bank;
  input [REG_DATA_W-1:0] reg_lr_hold;
  output at_lr_hold;
  output [LINE_W-1:0] at_resv_line;

endmodule
