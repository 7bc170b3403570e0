module chl_atomic (
    clk,
    rst_n,
    rob_head,
    sb_empty,
    fl_valid,
    fl_rob,
    sq_at_ready,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_data,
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
    at_acq_valid,
    at_acq_rob,
    at_cpl_valid,
    at_cpl_exc,
    at_cpl_cause,
    at_cpl_data
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // ordering state
  input [ROB_POS_W-1:0] rob_head;
  input sb_empty;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;

  // sq head
  input sq_at_ready;
  input [OP_W-1:0] sq_head0_op;
  input [ROB_POS_W-1:0] sq_head0_rob;
  input [LINE_W-1:0] sq_head0_line;
  input [LINE_OFF_W-1:0] sq_head0_start;
  input [DATA_W-1:0] sq_head0_data;

  // l1d atomic port
  output l1at_req_valid;
  input l1at_req_ready;
  output [ATOM_KIND_W-1:0] l1at_req_kind;
  output [AMO_FN_W-1:0] l1at_req_fn;
  output [PA_W-1:0] l1at_req_addr;
  output [SIZE_W-1:0] l1at_req_size;
  output [DATA_W-1:0] l1at_req_data;
  input l1at_rsp_valid;
  input [DATA_W-1:0] l1at_rsp_data;
  input l1at_rsp_err;
  input l1at_rsp_sc_fail;

  // acquire check
  output at_acq_valid;
  output [ROB_POS_W-1:0] at_acq_rob;

  // completion through the sq
  output at_cpl_valid;
  output at_cpl_exc;
  output [CAUSE_W-1:0] at_cpl_cause;
  output [DATA_W-1:0] at_cpl_data;

  `include "chl_age.vh"

  function [DATA_W-1:0] sign_extend;
    input [DATA_W-1:0] value;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: sign_extend = {{(DATA_W - 8) {value[7]}}, value[7:0]};
        SIZE_HALF: sign_extend = {{(DATA_W - 16) {value[15]}}, value[15:0]};
        SIZE_WORD: sign_extend = {{(DATA_W - 32) {value[31]}}, value[31:0]};
        default:   sign_extend = value;
      endcase
    end
  endfunction

  reg l1at_req_valid;
  reg [ATOM_KIND_W-1:0] l1at_req_kind;
  reg [AMO_FN_W-1:0] l1at_req_fn;
  reg [PA_W-1:0] l1at_req_addr;
  reg [SIZE_W-1:0] l1at_req_size;
  reg [DATA_W-1:0] l1at_req_data;

  reg at_acq_valid;
  reg at_cpl_valid;
  reg at_cpl_exc;
  reg [CAUSE_W-1:0] at_cpl_cause;
  reg [DATA_W-1:0] at_cpl_data;

  // op in flight
  reg at_outstanding;
  reg at_killed;
  reg at_fin_valid;
  reg [ROB_POS_W-1:0] at_rob;
  reg at_lr;
  reg at_sc;
  reg at_acquire;

  assign at_acq_rob = at_rob;

  // head op
  wire [KIND_W-1:0] head_kind = sq_head0_op[OP_KIND_LSB+:KIND_W];
  wire head_lr = head_kind == KIND_LR;
  wire head_sc = head_kind == KIND_SC;
  wire head_amo = head_kind == KIND_AMO;
  wire head_fence = head_kind == KIND_FENCE;
  wire head_tso = head_kind == KIND_FENCE_TSO;
  wire head_access = head_lr | head_sc | head_amo;
  wire head_drain = head_access | (head_fence & sq_head0_op[OP_PRED_W_BIT]);
  wire head_acquire = head_lr | head_tso | (head_fence & sq_head0_op[OP_SUCC_R_BIT]) |
      ((head_sc | head_amo) & sq_head0_op[OP_AQ_BIT]);

  // release needs no action here, because every older op has retired once the op is at the rob
  // head and the older stores have drained
  wire at_unused_op = ^{
    sq_head0_op[OP_SIGNED_BIT],
    sq_head0_op[OP_RL_BIT],
    sq_head0_op[OP_PRED_R_BIT],
    sq_head0_op[OP_SUCC_W_BIT]
  };

  wire [ATOM_KIND_W-1:0] head_atom_kind = head_lr ? ATOM_LR : (head_sc ? ATOM_SC : ATOM_AMO);
  wire [AMO_FN_W-1:0] head_fn = head_amo ? sq_head0_op[OP_AMO_LSB+:AMO_FN_W] : {AMO_FN_W{1'b0}};
  wire [DATA_W-1:0] head_operand = head_lr ? {DATA_W{1'b0}} : sq_head0_data;

  // execute
  wire at_busy = l1at_req_valid | at_outstanding | at_fin_valid | at_cpl_valid;
  wire at_start = sq_at_ready & ~at_busy & ~fl_valid & (sq_head0_rob == rob_head) &
      (sb_empty | ~head_drain);
  wire at_start_fence = at_start & ~head_access;
  wire at_start_access = at_start & head_access;

  wire req_fire = l1at_req_valid & l1at_req_ready;
  wire at_kill = fl_valid & ~rob_older(at_rob, fl_rob);

  // a flushed lr keeps its request until it is taken and waits for the response, which is
  // dropped, so the port never has two requests outstanding
  wire rsp_keep = l1at_rsp_valid & at_outstanding & ~at_killed & ~at_kill;
  wire fin_set = at_start_fence | rsp_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1at_req_valid <= 1'b0;
      at_outstanding <= 1'b0;
      at_killed <= 1'b0;
      at_fin_valid <= 1'b0;
      at_acq_valid <= 1'b0;
      at_cpl_valid <= 1'b0;
    end else begin
      l1at_req_valid <= (l1at_req_valid & ~l1at_req_ready) | at_start_access;
      at_outstanding <= (at_outstanding & ~l1at_rsp_valid) | req_fire;
      at_killed <= (at_killed | (at_kill & (l1at_req_valid | at_outstanding))) & ~l1at_rsp_valid;
      at_fin_valid <= fin_set;
      at_acq_valid <= at_start_fence ? head_acquire : rsp_keep & at_acquire;
      at_cpl_valid <= at_fin_valid & ~at_kill;
    end
  end

  // request and op state
  always @(posedge clk) begin
    if (at_start) begin
      at_rob <= sq_head0_rob;
      at_lr <= head_lr;
      at_sc <= head_sc;
      at_acquire <= head_acquire;
    end
    if (at_start_access) begin
      l1at_req_kind <= head_atom_kind;
      l1at_req_fn   <= head_fn;
      l1at_req_addr <= {sq_head0_line, sq_head0_start};
      l1at_req_size <= sq_head0_op[OP_SIZE_LSB+:SIZE_W];
      l1at_req_data <= head_operand;
    end
  end

  // result
  wire [CAUSE_W-1:0] access_cause = at_lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
  wire [ DATA_W-1:0] sc_result = {{(DATA_W - 1) {1'b0}}, l1at_rsp_sc_fail};
  wire [ DATA_W-1:0] old_value = sign_extend(l1at_rsp_data, l1at_req_size);

  always @(posedge clk) begin
    if (at_start_fence) begin
      at_cpl_exc   <= 1'b0;
      at_cpl_cause <= {CAUSE_W{1'b0}};
      at_cpl_data  <= {DATA_W{1'b0}};
    end else if (l1at_rsp_valid) begin
      at_cpl_exc   <= l1at_rsp_err;
      at_cpl_cause <= l1at_rsp_err ? access_cause : {CAUSE_W{1'b0}};
      at_cpl_data  <= l1at_rsp_err ? {DATA_W{1'b0}} : (at_sc ? sc_result : old_value);
    end
  end

endmodule
