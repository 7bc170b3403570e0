module chl_l1d_ldpipe (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_addr,
    req_size,
    rsp_valid,
    rsp_status,
    rsp_tag,
    rsp_data,
    ld_look_set_c1,
    ld_look_tag_c1,
    ld_accept_c1,
    tag_hit_c1,
    tag_way_c1,
    ld_bank_req_c1,
    dat_grant_c1,
    ld_read_c1,
    ld_read_way_c1,
    dat_rdata,
    ld_miss_valid_c2,
    ld_miss_line_c2,
    ms_status_c2,
    ms_tag_c2,
    ld_ev_hit,
    ld_ev_miss,
    ld_ev_refused
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input req_valid;
  output req_ready;
  input [PA_W-1:0] req_addr;
  input [SIZE_W-1:0] req_size;
  output rsp_valid;
  output [L1_STATUS_W-1:0] rsp_status;
  output [MSHR_TAG_W-1:0] rsp_tag;
  output [DATA_W-1:0] rsp_data;
  output [SET_W-1:0] ld_look_set_c1;
  output [TAG_W-1:0] ld_look_tag_c1;
  output ld_accept_c1;
  input tag_hit_c1;
  input [WAY_W-1:0] tag_way_c1;
  output [BANKS-1:0] ld_bank_req_c1;
  input dat_grant_c1;
  output ld_read_c1;
  output [WAY_W-1:0] ld_read_way_c1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output ld_miss_valid_c2;
  output [LINE_W-1:0] ld_miss_line_c2;
  input [L1_STATUS_W-1:0] ms_status_c2;
  input [MSHR_TAG_W-1:0] ms_tag_c2;
  output ld_ev_hit;
  output ld_ev_miss;
  output ld_ev_refused;

endmodule
