module atomic_port (
    input clk,
    input [8:0] rob_head,
    input sb_empty,
    input fl_valid,
    input [8:0] fl_rob,
    input sq_at_ready,
    input [15:0] sq_head0_op,
    input [8:0] sq_head0_rob,
    input [49:0] sq_head0_line,
    input [5:0] sq_head0_start,
    input [63:0] sq_head0_data,
    input l1at_req_ready,
    input l1at_rsp_valid,
    input [63:0] l1at_rsp_data,
    input l1at_rsp_err,
    input l1at_rsp_sc_fail
);
  localparam LQ_ENTRIES = 8;
  localparam SQ_ENTRIES = 4;
  localparam SB_ENTRIES = 4;
  localparam MDP_ENTRIES = 64;

  `include "chl_defs.vh"

  wire l1at_req_valid;
  wire [ATOM_KIND_W-1:0] l1at_req_kind;
  wire [AMO_FN_W-1:0] l1at_req_fn;
  wire [PA_W-1:0] l1at_req_addr;
  wire [SIZE_W-1:0] l1at_req_size;
  wire [DATA_W-1:0] l1at_req_data;
  wire at_acq_valid;
  wire [ROB_POS_W-1:0] at_acq_rob;
  wire at_cpl_valid;
  wire at_cpl_exc;
  wire [CAUSE_W-1:0] at_cpl_cause;
  wire [DATA_W-1:0] at_cpl_data;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_atomic #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_head        (rob_head),
      .sb_empty        (sb_empty),
      .fl_valid        (fl_valid),
      .fl_rob          (fl_rob),
      .sq_at_ready     (sq_at_ready),
      .sq_head0_op     (sq_head0_op),
      .sq_head0_rob    (sq_head0_rob),
      .sq_head0_line   (sq_head0_line),
      .sq_head0_start  (sq_head0_start),
      .sq_head0_data   (sq_head0_data),
      .l1at_req_valid  (l1at_req_valid),
      .l1at_req_ready  (l1at_req_ready),
      .l1at_req_kind   (l1at_req_kind),
      .l1at_req_fn     (l1at_req_fn),
      .l1at_req_addr   (l1at_req_addr),
      .l1at_req_size   (l1at_req_size),
      .l1at_req_data   (l1at_req_data),
      .l1at_rsp_valid  (l1at_rsp_valid),
      .l1at_rsp_data   (l1at_rsp_data),
      .l1at_rsp_err    (l1at_rsp_err),
      .l1at_rsp_sc_fail(l1at_rsp_sc_fail),
      .at_acq_valid    (at_acq_valid),
      .at_acq_rob      (at_acq_rob),
      .at_cpl_valid    (at_cpl_valid),
      .at_cpl_exc      (at_cpl_exc),
      .at_cpl_cause    (at_cpl_cause),
      .at_cpl_data     (at_cpl_data)
  );

  // request taken and not yet answered, up to and including the response cycle
  reg outstanding;
  reg answered;

  always @(posedge clk) begin
    if (init) begin
      outstanding <= 1'b0;
      answered <= 1'b0;
    end else begin
      outstanding <= (outstanding & ~l1at_rsp_valid) | (l1at_req_valid & l1at_req_ready);
      answered <= l1at_rsp_valid;
    end
  end

  // head op of the cycle before
  wire [KIND_W-1:0] head_kind = sq_head0_op[OP_KIND_LSB+:KIND_W];
  wire head_sc_amo = (head_kind == KIND_SC) | (head_kind == KIND_AMO);
  wire head_ready = sq_at_ready & (sq_head0_rob == rob_head) & sb_empty & ~fl_valid;
  reg was_ready_sc_amo;
  reg [ATOM_KIND_W-1:0] was_kind;
  reg request_held;

  always @(posedge clk) begin
    was_ready_sc_amo <= head_ready & head_sc_amo;
    was_kind <= (head_kind == KIND_SC) ? ATOM_SC : ATOM_AMO;
    request_held <= ~init & l1at_req_valid & ~l1at_req_ready;
  end

  wire request_new = l1at_req_valid & ~request_held;
  wire request_sc_amo = (l1at_req_kind == ATOM_SC) | (l1at_req_kind == ATOM_AMO);

  // a response only for a request taken in an earlier cycle
  always @(*) begin
    if (!outstanding) assume (!l1at_rsp_valid);
  end

  always @(posedge clk) begin
    if (!init) begin
      // one request at a time
      assert (!(l1at_req_valid && outstanding));
      assert (!(request_new && answered));

      // sc and amo start at the rob head with the store buffer empty
      if (request_new && request_sc_amo) begin
        assert (was_ready_sc_amo && l1at_req_kind == was_kind);
      end

      // helper
      assert (dut.at_outstanding == outstanding);
    end
  end

  // antecedents are reachable
  always @(posedge clk) begin
    if (!init) begin
      cover (request_new && l1at_req_kind == ATOM_SC);
      cover (request_new && l1at_req_kind == ATOM_AMO);
      cover (l1at_req_valid && !l1at_req_ready);
      cover (l1at_rsp_valid && dut.at_killed);
    end
  end

endmodule
