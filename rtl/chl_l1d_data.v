module chl_l1d_data (
    clk,
    rst_n,
    ld0_bank_req_c1,
    ld0_look_set_c1,
    ld0_read_c1,
    ld0_read_way_c1,
    dat_ld0_grant_c1,
    ld1_bank_req_c1,
    ld1_look_set_c1,
    ld1_read_c1,
    ld1_read_way_c1,
    dat_ld1_grant_c1,
    mt_read_m1,
    mt_read_banks_m1,
    mt_read_set_m1,
    mt_read_way_m1,
    dat_rdata,
    mt_fill_we_m2,
    mt_fill_set_m2,
    mt_fill_way_m2,
    mt_fill_data_m2,
    at_write_valid,
    at_write_set,
    at_write_way,
    at_write_bank,
    at_write_data,
    at_write_mask,
    st_busy_valid,
    st_write_valid,
    st_write_set,
    st_write_way,
    st_write_bank,
    st_write_data,
    st_write_mask
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input [BANKS-1:0] ld0_bank_req_c1;
  input [SET_W-1:0] ld0_look_set_c1;
  input ld0_read_c1;
  input [WAY_W-1:0] ld0_read_way_c1;
  output dat_ld0_grant_c1;
  input [BANKS-1:0] ld1_bank_req_c1;
  input [SET_W-1:0] ld1_look_set_c1;
  input ld1_read_c1;
  input [WAY_W-1:0] ld1_read_way_c1;
  output dat_ld1_grant_c1;
  input mt_read_m1;
  input [BANKS-1:0] mt_read_banks_m1;
  input [SET_W-1:0] mt_read_set_m1;
  input [WAY_W-1:0] mt_read_way_m1;
  output [BANKS*DATA_W-1:0] dat_rdata;
  input mt_fill_we_m2;
  input [SET_W-1:0] mt_fill_set_m2;
  input [WAY_W-1:0] mt_fill_way_m2;
  input [LINE_DATA_W-1:0] mt_fill_data_m2;
  input at_write_valid;
  input [SET_W-1:0] at_write_set;
  input [WAY_W-1:0] at_write_way;
  input [BANK_W-1:0] at_write_bank;
  input [DATA_W-1:0] at_write_data;
  input [DW_BYTES-1:0] at_write_mask;
  input [2-1:0] st_busy_valid;
  input [2-1:0] st_write_valid;
  input [2*SET_W-1:0] st_write_set;
  input [2*WAY_W-1:0] st_write_way;
  input [2*BANK_W-1:0] st_write_bank;
  input [2*DATA_W-1:0] st_write_data;
  input [2*DW_BYTES-1:0] st_write_mask;

endmodule
