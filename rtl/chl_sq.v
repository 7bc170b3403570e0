module chl_sq (
    clk,
    rst_n,
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_rob0,
    alloc_sq_op0,
    alloc_sq_pcidx0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_rob1,
    alloc_sq_op1,
    alloc_sq_pcidx1,
    alloc_sq_head,
    alloc_sq_commit,
    sa_valid,
    sa_ready,
    sa_idx,
    sa_addr,
    sa_ppn2,
    sa_fault,
    sa_cause,
    sd_valid,
    sd_ready,
    sd_idx,
    sd_data,
    sq_sd_fire,
    fl_valid,
    fl_rob,
    sq_kill,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_mask,
    lp0_s1_mask_lo,
    sq_lp0_s1_hit,
    sq_lp0_s1_hit_oh,
    sq_lp0_s1_unknown,
    lp0_s2_sq_sel,
    sq_lp0_s2_rob,
    sq_lp0_s2_kind,
    sq_lp0_s2_start,
    sq_lp0_s2_end,
    sq_lp0_s2_split,
    sq_lp0_s2_data,
    sq_lp0_s2_data_ready,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_mask,
    lp1_s1_mask_lo,
    sq_lp1_s1_hit,
    sq_lp1_s1_hit_oh,
    sq_lp1_s1_unknown,
    lp1_s2_sq_sel,
    sq_lp1_s2_rob,
    sq_lp1_s2_kind,
    sq_lp1_s2_start,
    sq_lp1_s2_end,
    sq_lp1_s2_split,
    sq_lp1_s2_data,
    sq_lp1_s2_data_ready,
    sq_addr_ready,
    sq_data_ready,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_end,
    sq_head0_split,
    sq_head0_data,
    sq_head1_op,
    sq_head1_rob,
    sq_head1_line,
    sq_head1_start,
    sq_head1_end,
    sq_head1_split,
    sq_head1_data,
    cpl0_valid,
    cpl0_rob,
    cpl0_exc,
    cpl0_cause,
    cpl0_data,
    cpl1_valid,
    cpl1_rob,
    cpl1_exc,
    cpl1_cause,
    cpl1_data
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // allocation
  input alloc_sq_we0;
  input [SQ_IDX_W-1:0] alloc_sq_idx0;
  input [ROB_POS_W-1:0] alloc_sq_rob0;
  input [OP_W-1:0] alloc_sq_op0;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  input alloc_sq_we1;
  input [SQ_IDX_W-1:0] alloc_sq_idx1;
  input [ROB_POS_W-1:0] alloc_sq_rob1;
  input [OP_W-1:0] alloc_sq_op1;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx1;
  input [SQ_PTR_W-1:0] alloc_sq_head;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;

  // store address and data
  input sa_valid;
  output sa_ready;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input [PPN_W-1:0] sa_ppn2;
  input sa_fault;
  input [CAUSE_W-1:0] sa_cause;
  input sd_valid;
  output sd_ready;
  input [SQ_IDX_W-1:0] sd_idx;
  input [DATA_W-1:0] sd_data;
  output sq_sd_fire;

  // flush
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  output [SQ_ENTRIES-1:0] sq_kill;

  // load pipe 0 search and read
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  output sq_lp0_s1_hit;
  output [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  output sq_lp0_s1_unknown;
  input [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  output [ROB_POS_W-1:0] sq_lp0_s2_rob;
  output [KIND_W-1:0] sq_lp0_s2_kind;
  output [LINE_OFF_W-1:0] sq_lp0_s2_start;
  output [LINE_OFF_W-1:0] sq_lp0_s2_end;
  output sq_lp0_s2_split;
  output [DATA_W-1:0] sq_lp0_s2_data;
  output sq_lp0_s2_data_ready;

  // load pipe 1 search and read
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  output sq_lp1_s1_hit;
  output [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  output sq_lp1_s1_unknown;
  input [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  output [ROB_POS_W-1:0] sq_lp1_s2_rob;
  output [KIND_W-1:0] sq_lp1_s2_kind;
  output [LINE_OFF_W-1:0] sq_lp1_s2_start;
  output [LINE_OFF_W-1:0] sq_lp1_s2_end;
  output sq_lp1_s2_split;
  output [DATA_W-1:0] sq_lp1_s2_data;
  output sq_lp1_s2_data_ready;

  // entry state
  output [SQ_ENTRIES-1:0] sq_addr_ready;
  output [SQ_ENTRIES-1:0] sq_data_ready;

  // head entry 0
  output [OP_W-1:0] sq_head0_op;
  output [ROB_POS_W-1:0] sq_head0_rob;
  output [LINE_W-1:0] sq_head0_line;
  output [LINE_OFF_W-1:0] sq_head0_start;
  output [LINE_OFF_W-1:0] sq_head0_end;
  output sq_head0_split;
  output [DATA_W-1:0] sq_head0_data;

  // head entry 1
  output [OP_W-1:0] sq_head1_op;
  output [ROB_POS_W-1:0] sq_head1_rob;
  output [LINE_W-1:0] sq_head1_line;
  output [LINE_OFF_W-1:0] sq_head1_start;
  output [LINE_OFF_W-1:0] sq_head1_end;
  output sq_head1_split;
  output [DATA_W-1:0] sq_head1_data;

  // completion 0
  output cpl0_valid;
  output [ROB_POS_W-1:0] cpl0_rob;
  output cpl0_exc;
  output [CAUSE_W-1:0] cpl0_cause;
  output [DATA_W-1:0] cpl0_data;

  // completion 1
  output cpl1_valid;
  output [ROB_POS_W-1:0] cpl1_rob;
  output cpl1_exc;
  output [CAUSE_W-1:0] cpl1_cause;
  output [DATA_W-1:0] cpl1_data;

endmodule
