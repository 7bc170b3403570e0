module chl_l1d_atomic (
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
    at_step_granted,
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
  output l1at_req_ready;
  input [ATOM_KIND_W-1:0] l1at_req_kind;
  input [AMO_FN_W-1:0] l1at_req_fn;
  input [PA_W-1:0] l1at_req_addr;
  input [SIZE_W-1:0] l1at_req_size;
  input [DATA_W-1:0] l1at_req_data;
  output l1at_rsp_valid;
  output [DATA_W-1:0] l1at_rsp_data;
  output l1at_rsp_err;
  output l1at_rsp_sc_fail;
  output at_step_valid;
  output at_step_granted;
  input mt_at_accept;
  output [LINE_W-1:0] at_step_line;
  output at_step_read;
  output at_step_write;
  output [BANK_W-1:0] at_step_bank;
  input mt_at_m1;
  input mt_at_owned_m1;
  input [WAY_W-1:0] mt_at_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output at_acq_valid;
  output [LINE_W-1:0] at_acq_line;
  input [OWN_W-1:0] ms_at_own;
  input [MSHR_TAG_W-1:0] ms_at_id;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input mt_leave_valid_m1;
  input [LINE_W-1:0] mt_leave_line_m1;
  output at_write_valid;
  output [SET_W-1:0] at_write_set;
  output [WAY_W-1:0] at_write_way;
  output [BANK_W-1:0] at_write_bank;
  output [DATA_W-1:0] at_write_data;
  output [DW_BYTES-1:0] at_write_mask;
  output at_write_next;
  output [BANK_W-1:0] at_write_next_bank;
  input [REG_DATA_W-1:0] reg_lr_hold;
  output at_lr_hold;
  output [LINE_W-1:0] at_resv_line;

  localparam HALF_W = DATA_W / 2;
  localparam [DW_BYTES-1:0] MASK_BYTE = 8'h01;
  localparam [DW_BYTES-1:0] MASK_HALF = 8'h03;
  localparam [DW_BYTES-1:0] MASK_WORD = 8'h0f;
  localparam [DW_BYTES-1:0] MASK_DOUBLE = 8'hff;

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

  function [DW_BYTES-1:0] size_mask;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: size_mask = MASK_BYTE;
        SIZE_HALF: size_mask = MASK_HALF;
        SIZE_WORD: size_mask = MASK_WORD;
        default:   size_mask = MASK_DOUBLE;
      endcase
    end
  endfunction

  reg l1at_rsp_valid;
  reg [DATA_W-1:0] l1at_rsp_data;
  reg l1at_rsp_err;
  reg l1at_rsp_sc_fail;
  reg at_step_valid;
  reg at_write_valid;
  reg [WAY_W-1:0] at_write_way;
  reg [DW_BYTES-1:0] at_write_mask;
  reg at_write_next;

  // request
  reg at_run;
  reg at_busy;
  reg [ATOM_KIND_W-1:0] at_kind;
  reg [AMO_FN_W-1:0] at_fn;
  reg [PA_W-1:0] at_addr;
  reg [SIZE_W-1:0] at_size;
  reg [DATA_W-1:0] at_operand;
  reg at_double;
  reg at_signed;

  // step and ownership
  reg at_flight;
  reg at_wait;
  reg [MSHR_TAG_W-1:0] at_wait_id;
  reg at_step_m2;
  reg at_step_a3;

  // reservation
  reg at_resv_valid;
  reg [LINE_W-1:0] at_resv_line;
  reg [REG_DATA_W-1:0] at_hold_count;

  // read data of M2, as read and as the alu takes it
  reg [DATA_W-1:0] at_old;
  reg [DATA_W-1:0] at_memory;

  wire at_lr = at_kind == ATOM_LR;
  wire at_sc = at_kind == ATOM_SC;
  wire at_amo = ~at_lr & ~at_sc;
  wire [LINE_W-1:0] at_line = at_addr[PA_W-1:LINE_OFF_W];
  wire [BANK_W-1:0] at_bank = at_addr[LINE_OFF_W-1:DW_OFF_W];
  wire [DW_OFF_W-1:0] at_offset = at_addr[DW_OFF_W-1:0];
  wire at_resv_hit = at_resv_valid & (at_resv_line == at_line);

  assign l1at_req_ready = at_run & ~at_busy;
  assign at_step_line = at_line;
  assign at_step_read = ~at_sc;
  assign at_step_write = at_amo | (at_sc & at_resv_hit);
  assign at_step_bank = at_bank;
  assign at_write_set = at_line[SET_W-1:0];
  assign at_write_bank = at_bank;
  assign at_write_next_bank = at_bank;
  assign at_lr_hold = at_resv_valid & (at_hold_count != {REG_DATA_W{1'b0}});

  wire req_fire = l1at_req_valid & l1at_req_ready;

  // a word operand is extended to 64 bits when it is taken, signed for MIN and MAX, to keep
  // that step out of the alu cycle
  wire req_double = l1at_req_size == SIZE_DOUBLE;
  wire req_signed = (l1at_req_fn == AMO_MIN) | (l1at_req_fn == AMO_MAX);
  wire [DATA_W-1:0] req_operand = req_double ? l1at_req_data :
      {{HALF_W{req_signed & l1at_req_data[HALF_W-1]}}, l1at_req_data[HALF_W-1:0]};

  // outcome of M1
  wire step_m1 = mt_at_m1 & at_flight;
  wire step_done_m1 = step_m1 & mt_at_owned_m1 & (~at_sc | at_step_write);
  wire sc_fail_m1 = step_m1 & at_sc & ~(mt_at_owned_m1 & at_step_write);
  wire own_m1 = step_m1 & ~mt_at_owned_m1 & ~at_sc;

  // ownership through the mshrs. a retry runs the whole step again, because the line may have
  // arrived in the meantime and must not be acquired while it is present
  assign at_acq_valid = own_m1;
  assign at_acq_line  = at_line;

  wire own_taken = at_acq_valid & (ms_at_own == OWN_TAKEN);
  wire own_error = at_acq_valid & (ms_at_own == OWN_ERROR);
  wire own_retry = at_acq_valid & ~own_taken & ~own_error;
  wire fill_seen = at_wait & mt_fill_valid_m2 & (mt_fill_id_m2 == at_wait_id);
  wire fill_error = fill_seen & mt_fill_err_m2;
  wire fill_ready = fill_seen & ~mt_fill_err_m2;

  assign at_step_granted = fill_ready;

  wire rsp_set = at_step_a3 | sc_fail_m1 | own_error | fill_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_run <= 1'b0;
      at_busy <= 1'b0;
      at_step_valid <= 1'b0;
      at_flight <= 1'b0;
      at_wait <= 1'b0;
      at_step_m2 <= 1'b0;
      at_write_next <= 1'b0;
      at_step_a3 <= 1'b0;
      at_write_valid <= 1'b0;
      l1at_rsp_valid <= 1'b0;
    end else begin
      at_run <= 1'b1;
      at_busy <= (at_busy & ~l1at_rsp_valid) | req_fire;
      at_step_valid <= (at_step_valid & ~mt_at_accept) | req_fire | fill_ready | own_retry;
      at_flight <= (at_flight & ~mt_at_m1) | (at_step_valid & mt_at_accept);
      at_wait <= (at_wait & ~fill_seen) | own_taken;
      at_step_m2 <= step_done_m1;
      at_write_next <= step_done_m1 & at_step_write;
      at_step_a3 <= at_step_m2;
      at_write_valid <= at_write_next;
      l1at_rsp_valid <= rsp_set;
    end
  end

  // request fields, reset where they drive the step, the mshr and the array ports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_kind <= ATOM_LR;
      at_addr <= {PA_W{1'b0}};
      at_size <= SIZE_BYTE;
      at_write_mask <= {DW_BYTES{1'b0}};
      at_write_way <= {WAY_W{1'b0}};
    end else begin
      if (req_fire) begin
        at_kind <= l1at_req_kind;
        at_addr <= l1at_req_addr;
        at_size <= l1at_req_size;
        at_write_mask <= size_mask(l1at_req_size) << l1at_req_addr[DW_OFF_W-1:0];
      end
      if (step_done_m1) at_write_way <= mt_at_way_m1;
    end
  end

  // the word of a 32-bit amo is picked and extended as the read data is taken, so the alu of A3
  // starts from a register
  wire [DATA_W-1:0] read_m2 = dat_rdata[at_bank*DATA_W+:DATA_W];
  wire [HALF_W-1:0] read_word_m2 = at_offset[2] ? read_m2[DATA_W-1:HALF_W] : read_m2[HALF_W-1:0];

  always @(posedge clk) begin
    if (req_fire) begin
      at_fn <= l1at_req_fn;
      at_double <= req_double;
      at_signed <= req_signed;
      at_operand <= req_operand;
    end
    if (own_taken) at_wait_id <= ms_at_id;
    if (at_step_m2 & ~at_sc) begin
      at_old <= read_m2;
      at_memory <= at_double ? read_m2 :
          {{HALF_W{at_signed & read_word_m2[HALF_W-1]}}, read_word_m2};
    end
  end

  // reservation and lr hold
  wire lr_set_m1 = step_done_m1 & at_lr;
  wire resv_leave = mt_leave_valid_m1 & (mt_leave_line_m1 == at_resv_line);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_resv_valid <= 1'b0;
      at_resv_line  <= {LINE_W{1'b0}};
      at_hold_count <= {REG_DATA_W{1'b0}};
    end else begin
      at_resv_valid <= lr_set_m1 | (at_resv_valid & ~(step_m1 & at_sc) & ~resv_leave);
      if (lr_set_m1) at_resv_line <= at_line;
      if (lr_set_m1) at_hold_count <= reg_lr_hold;
      else if (at_hold_count != {REG_DATA_W{1'b0}}) at_hold_count <= at_hold_count - 1'b1;
    end
  end

  // amo alu, in A3 on the registered read data, because a 64-bit add or compare after the
  // bank read would not fit in M2
  wire [DATA_W-1:0] amo_memory = at_memory;
  wire [DATA_W-1:0] amo_operand = at_operand;
  wire [DATA_W:0] amo_difference = {at_signed & amo_memory[DATA_W-1], amo_memory} -
      {at_signed & amo_operand[DATA_W-1], amo_operand};
  wire amo_less = amo_difference[DATA_W];
  reg [DATA_W-1:0] amo_result;

  always @* begin
    case (at_fn)
      AMO_SWAP: amo_result = amo_operand;
      AMO_ADD: amo_result = amo_memory + amo_operand;
      AMO_XOR: amo_result = amo_memory ^ amo_operand;
      AMO_AND: amo_result = amo_memory & amo_operand;
      AMO_OR: amo_result = amo_memory | amo_operand;
      AMO_MIN, AMO_MINU: amo_result = amo_less ? amo_memory : amo_operand;
      AMO_MAX, AMO_MAXU: amo_result = amo_less ? amo_operand : amo_memory;
      default: amo_result = amo_memory;
    endcase
  end

  // a word result goes to both halves, the byte mask picks the one at addr[2]
  wire [DATA_W-1:0] amo_write_data = at_double ? amo_result :
      {amo_result[HALF_W-1:0], amo_result[HALF_W-1:0]};
  wire [DATA_W-1:0] sc_write_data = at_operand << {at_offset, 3'b000};

  assign at_write_data = at_sc ? sc_write_data : amo_write_data;

  // response
  wire [DATA_W-1:0] old_value = sign_extend(at_old >> {at_offset, 3'b000}, at_size);

  always @(posedge clk) begin
    if (rsp_set) begin
      l1at_rsp_data <= (at_step_a3 & ~at_sc) ? old_value : {DATA_W{1'b0}};
      l1at_rsp_err <= own_error | fill_error;
      l1at_rsp_sc_fail <= sc_fail_m1;
    end
  end

endmodule
