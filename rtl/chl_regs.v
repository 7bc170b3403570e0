module chl_regs (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_conservative,
    reg_mdp_disable,
    reg_coalesce_disable,
    reg_mdp_clear_interval,
    sb_cm_fire,
    cm_ld_cnt,
    sb_ev_stores,
    lp0_ev_forward,
    lp0_ev_replay,
    lp0_ev_wait,
    lp1_ev_forward,
    lp1_ev_replay,
    lp1_ev_wait,
    rp_ev_flush_store_load,
    rp_ev_flush_order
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

  // register port
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;

  // control
  output reg_conservative;
  output reg_mdp_disable;
  output reg_coalesce_disable;
  output [REG_DATA_W-1:0] reg_mdp_clear_interval;

  // events
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] sb_ev_stores;
  input lp0_ev_forward;
  input lp0_ev_replay;
  input [WAIT_W-1:0] lp0_ev_wait;
  input lp1_ev_forward;
  input lp1_ev_replay;
  input [WAIT_W-1:0] lp1_ev_wait;
  input rp_ev_flush_store_load;
  input rp_ev_flush_order;

endmodule
