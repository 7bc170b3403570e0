module chl_l1d_store (
    clk,
    rst_n,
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
    st_look_valid,
    st_look_set,
    st_look_tag,
    mt_look_valid_m0,
    mt_look_set_m0,
    tag_sh_hit,
    tag_sh_way,
    tag_sh_state,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_install_we_m2,
    mt_install_set_m2,
    mt_ma_valid,
    mt_ma_set,
    mt_grant_m1,
    at_write_next,
    at_write_next_bank,
    st_acq_valid,
    st_acq_line,
    ms_st_own,
    ms_st_id,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    st_busy_valid,
    st_write_valid,
    st_write_set,
    st_write_way,
    st_write_bank,
    st_write_data,
    st_write_mask,
    st_err_valid,
    st_err_line,
    st_ev_writes
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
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
  output st_look_valid;
  output [SET_W-1:0] st_look_set;
  output [TAG_W-1:0] st_look_tag;
  input mt_look_valid_m0;
  input [SET_W-1:0] mt_look_set_m0;
  input tag_sh_hit;
  input [WAY_W-1:0] tag_sh_way;
  input [STATE_W-1:0] tag_sh_state;
  input mt_state_we_m1;
  input [SET_W-1:0] mt_state_set_m1;
  input mt_install_we_m2;
  input [SET_W-1:0] mt_install_set_m2;
  input mt_ma_valid;
  input [SET_W-1:0] mt_ma_set;
  input mt_grant_m1;
  input at_write_next;
  input [BANK_W-1:0] at_write_next_bank;
  output st_acq_valid;
  output [LINE_W-1:0] st_acq_line;
  input [OWN_W-1:0] ms_st_own;
  input [MSHR_TAG_W-1:0] ms_st_id;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  output [2-1:0] st_busy_valid;
  output [2-1:0] st_write_valid;
  output [2*SET_W-1:0] st_write_set;
  output [2*WAY_W-1:0] st_write_way;
  output [2*BANK_W-1:0] st_write_bank;
  output [2*DATA_W-1:0] st_write_data;
  output [2*DW_BYTES-1:0] st_write_mask;
  output st_err_valid;
  output [LINE_W-1:0] st_err_line;
  output [2-1:0] st_ev_writes;

endmodule
