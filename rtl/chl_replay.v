module chl_replay (
    clk,
    rst_n,
    alloc_lq_head,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    lq_older_addr_known,
    sq_addr_ready,
    sq_data_ready,
    sq_sd_fire,
    sd_idx,
    fill_valid,
    fill_tag,
    sb_valid,
    fl_valid,
    rp_lp0_pick,
    rp_lp0_pick_idx,
    rp_lp1_pick,
    rp_lp1_pick_idx,
    rp_lp0_s0_valid,
    rp_lp0_s0_idx,
    rp_lp1_s0_valid,
    rp_lp1_s0_idx,
    fr_valid,
    fr_rob,
    fr_cause,
    rp_ev_flush_store_load,
    rp_ev_flush_order
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // wait state
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_link_mask;
  input [LQ_ENTRIES-1:0] lq_older_addr_known;

  // wake-up sources
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] sq_data_ready;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  input [SB_ENTRIES-1:0] sb_valid;
  input fl_valid;

  // reissue
  output rp_lp0_pick;
  output [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  output rp_lp1_pick;
  output [LQ_IDX_W-1:0] rp_lp1_pick_idx;
  output rp_lp0_s0_valid;
  output [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  output rp_lp1_s0_valid;
  output [LQ_IDX_W-1:0] rp_lp1_s0_idx;

  // flush request
  output fr_valid;
  output [ROB_POS_W-1:0] fr_rob;
  output [FLUSH_CAUSE_W-1:0] fr_cause;
  output rp_ev_flush_store_load;
  output rp_ev_flush_order;

endmodule
