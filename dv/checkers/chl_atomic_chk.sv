module chl_atomic_chk (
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
    at_cpl_data,
    at_killed,
    at_fin_valid,
    at_acquire,
    at_lr,
    at_sc
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input clk;
  input rst_n;
  input [ROB_POS_W-1:0] rob_head;
  input sb_empty;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input sq_at_ready;
  input [OP_W-1:0] sq_head0_op;
  input [ROB_POS_W-1:0] sq_head0_rob;
  input [LINE_W-1:0] sq_head0_line;
  input [LINE_OFF_W-1:0] sq_head0_start;
  input [DATA_W-1:0] sq_head0_data;
  input l1at_req_valid;
  input l1at_req_ready;
  input [ATOM_KIND_W-1:0] l1at_req_kind;
  input [AMO_FN_W-1:0] l1at_req_fn;
  input [PA_W-1:0] l1at_req_addr;
  input [SIZE_W-1:0] l1at_req_size;
  input [DATA_W-1:0] l1at_req_data;
  input l1at_rsp_valid;
  input [DATA_W-1:0] l1at_rsp_data;
  input l1at_rsp_err;
  input l1at_rsp_sc_fail;
  input at_acq_valid;
  input [ROB_POS_W-1:0] at_acq_rob;
  input at_cpl_valid;
  input at_cpl_exc;
  input [CAUSE_W-1:0] at_cpl_cause;
  input [DATA_W-1:0] at_cpl_data;

  // op state inside the unit
  input at_killed;
  input at_fin_valid;
  input at_acquire;
  input at_lr;
  input at_sc;

  // requests taken and not yet answered
  logic outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (l1at_req_valid && l1at_req_ready) outstanding <= 1'b1;
    else if (l1at_rsp_valid) outstanding <= 1'b0;
  end

  // head op as the queue shows it
  logic [KIND_W-1:0] head_kind;
  logic head_access;
  logic head_fence;
  logic head_needs_drain;
  logic head_at_rob_head;
  logic [ATOM_KIND_W-1:0] head_atom_kind;
  logic [AMO_FN_W-1:0] head_fn;
  logic [DATA_W-1:0] head_operand;
  logic op_killed;

  always_comb begin
    head_kind = sq_head0_op[OP_KIND_LSB+:KIND_W];
    head_access = head_kind == KIND_LR || head_kind == KIND_SC || head_kind == KIND_AMO;
    head_fence = head_kind == KIND_FENCE || head_kind == KIND_FENCE_TSO;
    head_needs_drain = head_access || (head_kind == KIND_FENCE && sq_head0_op[OP_PRED_W_BIT]);
    head_at_rob_head = sq_at_ready && sq_head0_rob == rob_head && !fl_valid;
    case (head_kind)
      KIND_LR: head_atom_kind = ATOM_LR;
      KIND_SC: head_atom_kind = ATOM_SC;
      default: head_atom_kind = ATOM_AMO;
    endcase
    head_fn = head_kind == KIND_AMO ? sq_head0_op[OP_AMO_LSB+:AMO_FN_W] : '0;
    head_operand = head_kind == KIND_LR ? '0 : sq_head0_data;
    op_killed = fl_valid && !rob_older(at_acq_rob, fl_rob);
  end

  // request handshake
  req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_req_valid && !l1at_req_ready |=> l1at_req_valid && $stable(l1at_req_kind) &&
      $stable(l1at_req_fn) && $stable(l1at_req_addr) && $stable(l1at_req_size) &&
      $stable(l1at_req_data))
  else $error("chl_atomic: request changed or dropped before it was taken");

  one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_req_valid |-> !outstanding)
  else $error("chl_atomic: second request while one is outstanding");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid |-> outstanding)
  else $error("chl_atomic: response with no request outstanding");

  // head rule
  request_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(l1at_req_valid) |-> $past(head_at_rob_head && head_access && sb_empty))
  else $error("chl_atomic: request for an op that is not the sq head at the rob head with the store buffer empty");

  request_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(l1at_req_valid) |-> l1at_req_kind == $past(head_atom_kind) &&
      l1at_req_fn == $past(head_fn) && l1at_req_addr == $past({sq_head0_line, sq_head0_start}) &&
      l1at_req_size == $past(sq_head0_op[OP_SIZE_LSB+:SIZE_W]) &&
      l1at_req_data == $past(head_operand))
  else $error("chl_atomic: request payload differs from the head op");

  fence_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_fin_valid && !$past(l1at_rsp_valid) |->
      $past(head_at_rob_head && head_fence && (sb_empty || !head_needs_drain)))
  else $error("chl_atomic: fence executed away from the heads or with the store buffer busy");

  // results
  response_finishes :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && !at_killed && !op_killed |=> at_fin_valid)
  else $error("chl_atomic: response of a live op was lost");

  flushed_response_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && (at_killed || op_killed) |=> !at_fin_valid)
  else $error("chl_atomic: response of a flushed op was kept");

  completion_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) at_cpl_valid |-> $past(at_fin_valid))
  else $error("chl_atomic: completion without a finished op in the cycle before");

  finish_completes :
  assert property (@(posedge clk) disable iff (!rst_n) at_fin_valid && !op_killed |=> at_cpl_valid)
  else $error("chl_atomic: finished op not handed to the completion port");

  killed_not_completed :
  assert property (@(posedge clk) disable iff (!rst_n) at_fin_valid && op_killed |=> !at_cpl_valid)
  else $error("chl_atomic: flushed op completed");

  sc_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_cpl_valid && at_sc && !at_cpl_exc |-> at_cpl_data[DATA_W-1:1] == '0)
  else $error("chl_atomic: sc result %h is not 0 or 1", at_cpl_data);

  error_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_cpl_valid && at_cpl_exc |->
      at_cpl_cause == (at_lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS) && at_cpl_data == '0)
  else $error("chl_atomic: access fault with cause %0d data %h", at_cpl_cause, at_cpl_data);

  // acquire check two cycles ahead of the completion port
  acquire_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) at_acq_valid |=> !at_acq_valid)
  else $error("chl_atomic: acquire pulse longer than one cycle");

  acquire_with_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_fin_valid |-> at_acq_valid == at_acquire)
  else $error("chl_atomic: acquire pulse %b for an op whose acquire bit is %b", at_acq_valid,
              at_acquire);

  acquire_only_with_finish :
  assert property (@(posedge clk) disable iff (!rst_n) at_acq_valid |-> at_fin_valid)
  else $error("chl_atomic: acquire pulse without a finished op");

  // cases worth seeing
  flushed_lr_response :
  cover property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid && at_killed);

  request_held :
  cover property (@(posedge clk) disable iff (!rst_n) l1at_req_valid && !l1at_req_ready);

  fence_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      at_acq_valid && !$past(l1at_rsp_valid));

  sc_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      at_cpl_valid && at_sc && !at_cpl_exc && at_cpl_data[0]);

  access_fault :
  cover property (@(posedge clk) disable iff (!rst_n) at_cpl_valid && at_cpl_exc);

  waits_for_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_at_rob_head && head_needs_drain && !sb_empty);

  // port order and the head rule for every new request
  logic request_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_waiting <= 1'b0;
    else request_waiting <= l1at_req_valid && !l1at_req_ready;
  end

  request_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid |=> !(l1at_req_valid && !request_waiting))
  else $error("chl_atomic: request raised in the cycle after a response");

  sc_amo_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_req_valid && !request_waiting &&
      (l1at_req_kind == ATOM_SC || l1at_req_kind == ATOM_AMO) |->
      $past(head_at_rob_head && sb_empty &&
            (head_kind == KIND_SC || head_kind == KIND_AMO)))
  else $error("chl_atomic: sc or amo started away from the rob head or with the store buffer busy");

endmodule

bind chl_atomic chl_atomic_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_atomic_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rob_head(rob_head),
    .sb_empty(sb_empty),
    .fl_valid(fl_valid),
    .fl_rob(fl_rob),
    .sq_at_ready(sq_at_ready),
    .sq_head0_op(sq_head0_op),
    .sq_head0_rob(sq_head0_rob),
    .sq_head0_line(sq_head0_line),
    .sq_head0_start(sq_head0_start),
    .sq_head0_data(sq_head0_data),
    .l1at_req_valid(l1at_req_valid),
    .l1at_req_ready(l1at_req_ready),
    .l1at_req_kind(l1at_req_kind),
    .l1at_req_fn(l1at_req_fn),
    .l1at_req_addr(l1at_req_addr),
    .l1at_req_size(l1at_req_size),
    .l1at_req_data(l1at_req_data),
    .l1at_rsp_valid(l1at_rsp_valid),
    .l1at_rsp_data(l1at_rsp_data),
    .l1at_rsp_err(l1at_rsp_err),
    .l1at_rsp_sc_fail(l1at_rsp_sc_fail),
    .at_acq_valid(at_acq_valid),
    .at_acq_rob(at_acq_rob),
    .at_cpl_valid(at_cpl_valid),
    .at_cpl_exc(at_cpl_exc),
    .at_cpl_cause(at_cpl_cause),
    .at_cpl_data(at_cpl_data),
    .at_killed(at_killed),
    .at_fin_valid(at_fin_valid),
    .at_acquire(at_acquire),
    .at_lr(at_lr),
    .at_sc(at_sc)
);
