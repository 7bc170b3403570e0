module chl_l1d_atomic_chk (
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
  input at_step_valid;
  input mt_at_accept;
  input [LINE_W-1:0] at_step_line;
  input at_step_read;
  input at_step_write;
  input [BANK_W-1:0] at_step_bank;
  input mt_at_m1;
  input mt_at_owned_m1;
  input [WAY_W-1:0] mt_at_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  input at_acq_valid;
  input [LINE_W-1:0] at_acq_line;
  input [OWN_W-1:0] ms_at_own;
  input [MSHR_TAG_W-1:0] ms_at_id;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input mt_leave_valid_m1;
  input [LINE_W-1:0] mt_leave_line_m1;
  input at_write_valid;
  input [SET_W-1:0] at_write_set;
  input [WAY_W-1:0] at_write_way;
  input [BANK_W-1:0] at_write_bank;
  input [DATA_W-1:0] at_write_data;
  input [DW_BYTES-1:0] at_write_mask;
  input at_write_next;
  input [BANK_W-1:0] at_write_next_bank;
  input [REG_DATA_W-1:0] reg_lr_hold;
  input at_lr_hold;
  input [LINE_W-1:0] at_resv_line;

  localparam HALF_W = DATA_W / 2;

  // reference amo, from the definition of each instruction
  function automatic logic [DATA_W-1:0] amo_reference(
      input logic [AMO_FN_W-1:0] function_code, input logic doubleword,
      input logic [DATA_W-1:0] memory, input logic [DATA_W-1:0] source);
    longint signed memory_signed;
    longint signed source_signed;
    int signed word_signed;
    int signed source_word_signed;
    logic [HALF_W-1:0] word;
    logic [HALF_W-1:0] source_word;
    logic [HALF_W-1:0] result_word;
    if (doubleword) begin
      memory_signed = memory;
      source_signed = source;
      case (function_code)
        AMO_SWAP: return source;
        AMO_ADD:  return memory + source;
        AMO_XOR:  return memory ^ source;
        AMO_AND:  return memory & source;
        AMO_OR:   return memory | source;
        AMO_MIN:  return memory_signed < source_signed ? memory : source;
        AMO_MAX:  return memory_signed > source_signed ? memory : source;
        AMO_MINU: return memory < source ? memory : source;
        AMO_MAXU: return memory > source ? memory : source;
        default:  return memory;
      endcase
    end
    word = memory[HALF_W-1:0];
    source_word = source[HALF_W-1:0];
    word_signed = word;
    source_word_signed = source_word;
    case (function_code)
      AMO_SWAP: result_word = source_word;
      AMO_ADD:  result_word = word + source_word;
      AMO_XOR:  result_word = word ^ source_word;
      AMO_AND:  result_word = word & source_word;
      AMO_OR:   result_word = word | source_word;
      AMO_MIN:  result_word = word_signed < source_word_signed ? word : source_word;
      AMO_MAX:  result_word = word_signed > source_word_signed ? word : source_word;
      AMO_MINU: result_word = word < source_word ? word : source_word;
      AMO_MAXU: result_word = word > source_word ? word : source_word;
      default:  result_word = word;
    endcase
    return {{HALF_W{1'b0}}, result_word};
  endfunction

  function automatic logic [DATA_W-1:0] extend_from_size(input logic [DATA_W-1:0] value,
                                                         input logic [SIZE_W-1:0] access_size);
    case (access_size)
      SIZE_BYTE: return DATA_W'(signed'(value[7:0]));
      SIZE_HALF: return DATA_W'(signed'(value[15:0]));
      SIZE_WORD: return DATA_W'(signed'(value[31:0]));
      default:   return value;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] bytes_to_bits(input logic [DW_BYTES-1:0] mask);
    logic [DATA_W-1:0] bits;
    for (int index = 0; index < DW_BYTES; index++) bits[index*8+:8] = {8{mask[index]}};
    return bits;
  endfunction

  // request outstanding from its transfer through its response cycle
  logic request_fire;
  logic pending;
  logic after_first_edge;

  always_comb request_fire = l1at_req_valid && l1at_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      after_first_edge <= 1'b0;
    end else begin
      after_first_edge <= 1'b1;
      if (request_fire) pending <= 1'b1;
      else if (l1at_rsp_valid) pending <= 1'b0;
    end
  end

  // request as taken
  logic [ATOM_KIND_W-1:0] kind;
  logic [AMO_FN_W-1:0] fn;
  logic [PA_W-1:0] addr;
  logic [SIZE_W-1:0] size;
  logic [DATA_W-1:0] operand;

  always_ff @(posedge clk) begin
    if (request_fire) begin
      kind <= l1at_req_kind;
      fn <= l1at_req_fn;
      addr <= l1at_req_addr;
      size <= l1at_req_size;
      operand <= l1at_req_data;
    end
  end

  logic [  LINE_W-1:0] line;
  logic [  BANK_W-1:0] bank;
  logic [DW_OFF_W-1:0] offset;
  logic [DW_BYTES-1:0] access_mask;

  always_comb begin
    line = addr[PA_W-1:LINE_OFF_W];
    bank = addr[LINE_OFF_W-1:DW_OFF_W];
    offset = addr[DW_OFF_W-1:0];
    access_mask = DW_BYTES'((1 << (1 << size)) - 1) << offset;
  end

  // reservation as the ports show it
  logic model_resv_valid;
  logic [LINE_W-1:0] model_resv_line;
  logic step_m1;

  always_comb step_m1 = pending && mt_at_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_resv_valid <= 1'b0;
      model_resv_line  <= '0;
    end else if (step_m1 && mt_at_owned_m1 && kind == ATOM_LR) begin
      model_resv_valid <= 1'b1;
      model_resv_line  <= line;
    end else if ((step_m1 && kind == ATOM_SC) ||
                 (mt_leave_valid_m1 && mt_leave_line_m1 == model_resv_line)) begin
      model_resv_valid <= 1'b0;
    end
  end

  // writes and reads of the request
  logic wrote;
  logic [DATA_W-1:0] read_data;
  logic [WAY_W-1:0] way;
  logic read_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote   <= 1'b0;
      read_m2 <= 1'b0;
    end else begin
      if (request_fire) wrote <= 1'b0;
      else if (at_write_valid) wrote <= 1'b1;
      read_m2 <= step_m1 && mt_at_owned_m1 && at_step_read;
    end
  end

  always_ff @(posedge clk) begin
    if (step_m1) way <= mt_at_way_m1;
    if (read_m2) read_data <= dat_rdata[bank*DATA_W+:DATA_W];
  end

  // awaited fill and the causes of an error response
  logic [MSHR_TAG_W-1:0] awaited_id;
  logic error_seen;

  always_ff @(posedge clk) begin
    if (at_acq_valid && ms_at_own == OWN_TAKEN) awaited_id <= ms_at_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_seen <= 1'b0;
    else if (request_fire) error_seen <= 1'b0;
    else if ((at_acq_valid && ms_at_own == OWN_ERROR) ||
             (mt_fill_valid_m2 && mt_fill_err_m2 && mt_fill_id_m2 == awaited_id))
      error_seen <= 1'b1;
  end

  // fills of this and the previous cycle
  logic fill_last_valid;
  logic [MSHR_TAG_W-1:0] fill_last_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_last_valid <= 1'b0;
    else fill_last_valid <= mt_fill_valid_m2;
  end

  always_ff @(posedge clk) fill_last_id <= mt_fill_id_m2;

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !l1at_req_ready && !l1at_rsp_valid && !at_step_valid && !at_acq_valid && !at_write_valid &&
      !at_write_next && !at_lr_hold)
  else $error("chl_l1d_atomic: ready or valid output high in reset");

  // request port
  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_req_ready |-> !pending)
  else $error("chl_l1d_atomic: request ready while a request is outstanding");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      after_first_edge && !pending |-> l1at_req_ready)
  else $error("chl_l1d_atomic: request ready low with nothing outstanding");

  a_request_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_req_valid |-> l1at_req_kind != 2'd3 &&
      (l1at_req_size == SIZE_WORD || l1at_req_size == SIZE_DOUBLE) &&
      (l1at_req_addr & PA_W'((1 << l1at_req_size) - 1)) == '0 &&
      (l1at_req_kind != ATOM_AMO || l1at_req_fn <= AMO_MAXU))
  else
    $error(
        "chl_l1d_atomic: request kind %0d fn %0d size %0d addr %h is not defined",
        $sampled(
            l1at_req_kind
        ),
        $sampled(
            l1at_req_fn
        ),
        $sampled(
            l1at_req_size
        ),
        $sampled(
            l1at_req_addr
        )
    );

  a_response_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid |-> pending)
  else $error("chl_l1d_atomic: response with no request outstanding");

  a_response_single :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid |=> !l1at_rsp_valid)
  else $error("chl_l1d_atomic: two responses for one request");

  // step offered to the maintenance pipeline
  a_step_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) at_step_valid |-> pending)
  else $error("chl_l1d_atomic: step offered with no request");

  a_step_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_step_valid |-> at_step_line == line && at_step_bank == bank &&
      at_step_read == (kind != ATOM_SC) &&
      at_step_write == (kind == ATOM_AMO ||
      (kind == ATOM_SC && model_resv_valid && model_resv_line == line)))
  else $error("chl_l1d_atomic: step line, bank, read or write differs from the request");

  a_step_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_step_valid && !mt_at_accept |=> at_step_valid)
  else $error("chl_l1d_atomic: step withdrawn before it was accepted");

  a_accept_offered :
  assert property (@(posedge clk) disable iff (!rst_n) mt_at_accept |-> at_step_valid)
  else $error("chl_l1d_atomic: step accepted that was not offered");

  a_m1_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) mt_at_m1 |-> $past(
      at_step_valid && mt_at_accept, 2
  ))
  else $error("chl_l1d_atomic: step in M1 without its accept two cycles before");

  a_no_offer_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_step_valid && mt_at_accept |=> !at_step_valid ##1 !at_step_valid)
  else $error("chl_l1d_atomic: step offered again before its M1");

  // ownership
  a_acquire_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_acq_valid |-> pending && kind != ATOM_SC && at_acq_line == line)
  else $error("chl_l1d_atomic: ownership asked without an LR or AMO outstanding");

  a_acquire_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) step_m1 && mt_at_owned_m1 |-> !at_acq_valid)
  else $error("chl_l1d_atomic: ownership asked for a step that found the line owned");

  // a taken answer for an entry already filled would wait for a fill that came before
  a_taken_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_acq_valid && ms_at_own == OWN_TAKEN |->
      !(mt_fill_valid_m2 && mt_fill_id_m2 == ms_at_id) &&
      !(fill_last_valid && fill_last_id == ms_at_id))
  else
    $error(
        "chl_l1d_atomic: ownership taken on mshr %0d, which has filled already", $sampled(ms_at_id)
    );

  // array writes
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) at_write_next |-> $past(
      step_m1 && mt_at_owned_m1 && at_step_write
  ))
  else $error("chl_l1d_atomic: write announced for a step that did not own its line");

  a_write_follows_next :
  assert property (@(posedge clk) disable iff (!rst_n) at_write_next |=> at_write_valid)
  else $error("chl_l1d_atomic: at_write_next not followed by at_write_valid");

  a_write_after_next :
  assert property (@(posedge clk) disable iff (!rst_n) at_write_valid |-> $past(at_write_next))
  else $error("chl_l1d_atomic: write without at_write_next in the cycle before");

  a_write_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_write_valid |-> at_write_set == line[SET_W-1:0] && at_write_way == way &&
      at_write_bank == bank && at_write_bank == $past(
      at_write_next_bank
  ) && at_write_mask == access_mask)
  else $error("chl_l1d_atomic: write set, way, bank or mask differs from the step");

  a_write_sc_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_write_valid && kind == ATOM_SC |->
      (at_write_data & bytes_to_bits(
      access_mask
  )) == ((operand << (offset * 8)) & bytes_to_bits(
      access_mask
  )))
  else $error("chl_l1d_atomic: sc wrote %h, operand %h", $sampled(at_write_data), operand);

  a_write_amo_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_write_valid && kind == ATOM_AMO |->
      (at_write_data & bytes_to_bits(
      access_mask
  )) == ((amo_reference(
      fn, size == SIZE_DOUBLE, read_data >> (offset * 8), operand
  ) << (offset * 8)) & bytes_to_bits(
      access_mask
  )))
  else
    $error(
        "chl_l1d_atomic: amo fn %0d wrote %h, memory %h operand %h",
        fn,
        $sampled(
            at_write_data
        ),
        read_data,
        operand
    );

  // responses
  a_response_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_m1 && mt_at_owned_m1 && (kind != ATOM_SC || at_step_write) |-> ##3 l1at_rsp_valid)
  else $error("chl_l1d_atomic: no response three cycles after an owned step");

  a_response_error_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && l1at_rsp_err |-> !wrote && kind != ATOM_SC)
  else $error("chl_l1d_atomic: error response for a request that wrote or for an sc");

  a_response_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid && l1at_rsp_err |-> error_seen)
  else $error("chl_l1d_atomic: error response without an error answer or an error fill");

  a_response_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && !l1at_rsp_err |->
      wrote == (kind == ATOM_AMO || (kind == ATOM_SC && !l1at_rsp_sc_fail)))
  else $error("chl_l1d_atomic: response outcome does not match the writes of the request");

  a_response_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && !l1at_rsp_err && kind != ATOM_SC |->
      l1at_rsp_data == extend_from_size(
      read_data >> (offset * 8), size
  ))
  else $error("chl_l1d_atomic: response data %h, read %h", $sampled(l1at_rsp_data), read_data);

  a_sc_success_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_m1 && kind == ATOM_SC && at_step_write |-> model_resv_valid &&
      model_resv_line == line)
  else $error("chl_l1d_atomic: sc writes without a reservation of its line");

  // reservation
  a_hold_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_lr_hold |-> model_resv_valid && at_resv_line == model_resv_line)
  else $error("chl_l1d_atomic: lr hold without the reservation of line %h", model_resv_line);

  a_hold_after_lr :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_m1 && mt_at_owned_m1 && kind == ATOM_LR && reg_lr_hold != '0 |=> at_lr_hold)
  else $error("chl_l1d_atomic: no lr hold after an lr with LR_HOLD set");

  // cases worth seeing
  c_sc_success :
  cover property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && kind == ATOM_SC && !l1at_rsp_sc_fail);

  c_sc_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      l1at_rsp_valid && kind == ATOM_SC && l1at_rsp_sc_fail);

  c_acquire_retry :
  cover property (@(posedge clk) disable iff (!rst_n) at_acq_valid && ms_at_own == OWN_RETRY);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid && l1at_rsp_err);

  c_reservation_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      at_lr_hold && mt_leave_valid_m1 && mt_leave_line_m1 == at_resv_line);

endmodule

bind chl_l1d_atomic chl_l1d_atomic_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_atomic_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .at_step_valid(at_step_valid),
    .mt_at_accept(mt_at_accept),
    .at_step_line(at_step_line),
    .at_step_read(at_step_read),
    .at_step_write(at_step_write),
    .at_step_bank(at_step_bank),
    .mt_at_m1(mt_at_m1),
    .mt_at_owned_m1(mt_at_owned_m1),
    .mt_at_way_m1(mt_at_way_m1),
    .dat_rdata(dat_rdata),
    .at_acq_valid(at_acq_valid),
    .at_acq_line(at_acq_line),
    .ms_at_own(ms_at_own),
    .ms_at_id(ms_at_id),
    .mt_fill_valid_m2(mt_fill_valid_m2),
    .mt_fill_id_m2(mt_fill_id_m2),
    .mt_fill_err_m2(mt_fill_err_m2),
    .mt_leave_valid_m1(mt_leave_valid_m1),
    .mt_leave_line_m1(mt_leave_line_m1),
    .at_write_valid(at_write_valid),
    .at_write_set(at_write_set),
    .at_write_way(at_write_way),
    .at_write_bank(at_write_bank),
    .at_write_data(at_write_data),
    .at_write_mask(at_write_mask),
    .at_write_next(at_write_next),
    .at_write_next_bank(at_write_next_bank),
    .reg_lr_hold(reg_lr_hold),
    .at_lr_hold(at_lr_hold),
    .at_resv_line(at_resv_line)
);
