module chl_l1d_regs (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_lr_hold,
    l1d_err,
    st_err_valid,
    st_err_line,
    ld0_ev_hit,
    ld0_ev_miss,
    ld0_ev_refused,
    ld1_ev_hit,
    ld1_ev_miss,
    ld1_ev_refused,
    st_ev_writes,
    ms_ev_getm,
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
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;
  output [REG_DATA_W-1:0] reg_lr_hold;
  output l1d_err;
  input st_err_valid;
  input [LINE_W-1:0] st_err_line;
  input ld0_ev_hit;
  input ld0_ev_miss;
  input ld0_ev_refused;
  input ld1_ev_hit;
  input ld1_ev_miss;
  input ld1_ev_refused;
  input [2-1:0] st_ev_writes;
  input ms_ev_getm;
  input mt_ev_fill;
  input mt_ev_writeback;
  input mt_ev_snoop;
  input mt_ev_snoop_dirty;

endmodule
