module tb_atomic;
`ifdef CHL_REDUCED
  localparam int LQ_ENTRIES = 16;
  localparam int SQ_ENTRIES = 8;
  localparam int SB_ENTRIES = 4;
  localparam int MDP_ENTRIES = 64;
`else
  localparam int LQ_ENTRIES = 96;
  localparam int SQ_ENTRIES = 64;
  localparam int SB_ENTRIES = 16;
  localparam int MDP_ENTRIES = 1024;
`endif
  `include "chl_defs.vh"
  `include "chl_age.vh"

  localparam int OPS = 600;
  localparam int CYCLE_BUDGET = 60000;
  localparam int MAX_REPORTS = 20;
  localparam int LINES = 4;

  // dut ports
  logic clk;
  logic rst_n;
  logic [ROB_POS_W-1:0] rob_head;
  logic sb_empty;
  logic fl_valid;
  logic [ROB_POS_W-1:0] fl_rob;
  logic sq_at_ready;
  logic [OP_W-1:0] sq_head0_op;
  logic [ROB_POS_W-1:0] sq_head0_rob;
  logic [LINE_W-1:0] sq_head0_line;
  logic [LINE_OFF_W-1:0] sq_head0_start;
  logic [DATA_W-1:0] sq_head0_data;
  wire l1at_req_valid;
  logic l1at_req_ready;
  wire [ATOM_KIND_W-1:0] l1at_req_kind;
  wire [AMO_FN_W-1:0] l1at_req_fn;
  wire [PA_W-1:0] l1at_req_addr;
  wire [SIZE_W-1:0] l1at_req_size;
  wire [DATA_W-1:0] l1at_req_data;
  logic l1at_rsp_valid;
  logic [DATA_W-1:0] l1at_rsp_data;
  logic l1at_rsp_err;
  logic l1at_rsp_sc_fail;
  wire at_acq_valid;
  wire [ROB_POS_W-1:0] at_acq_rob;
  wire at_cpl_valid;
  wire at_cpl_exc;
  wire [CAUSE_W-1:0] at_cpl_cause;
  wire [DATA_W-1:0] at_cpl_data;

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

  // program, in order; the first op not yet committed is the head of both queues
  typedef struct {
    bit [KIND_W-1:0] kind;
    bit [SIZE_W-1:0] size;
    bit aq;
    bit rl;
    bit pred_w;
    bit succ_r;
    bit [AMO_FN_W-1:0] fn;
    bit [PA_W-1:0] addr;
    bit [DATA_W-1:0] data;
    bit [ROB_POS_W-1:0] rob;
  } op_t;

  op_t prog[OPS];

  // test settings
  string test_name;
  int seed;
  int pct_error;
  int pct_flush;
  int pct_lose_reservation;

  // bookkeeping
  longint cycle;
  int errors;
  int checks;
  int completed;
  int flushed;
  int sc_failures;
  string first_error;

  // head state
  int head;
  bit head_shown;
  longint show_at;
  longint addr_at;
  longint data_at;
  int lag;
  bit started;
  longint start_cycle;
  bit done;
  longint commit_at;
  bit prev_req_valid;
  longint acq_cycle;
  bit exc_flush;

  // l1d model
  bit [DATA_W-1:0] memory[bit [DW_W-1:0]];
  bit reserved;
  bit [LINE_W-1:0] reserved_line;
  bit pending;
  longint rsp_cycle;
  longint last_rsp_cycle;
  bit [ATOM_KIND_W-1:0] pending_kind;
  bit [AMO_FN_W-1:0] pending_fn;
  bit [PA_W-1:0] pending_addr;
  bit [SIZE_W-1:0] pending_size;
  bit [DATA_W-1:0] pending_data;
  bit rsp_next;
  bit [DATA_W-1:0] rsp_data_next;
  bit rsp_err_next;
  bit rsp_fail_next;

  // expected result of the head op
  bit expect_exc;
  bit [CAUSE_W-1:0] expect_cause;
  bit [DATA_W-1:0] expect_data;
  longint expect_cpl;

  bit [LINE_W-1:0] lines[LINES];

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= MAX_REPORTS) $display("[%0d] error: %s", cycle, message);
  endfunction

  function automatic void finish_test(string reason);
    if (reason == "" && errors == 0) $display("TEST PASSED %s", test_name);
    else if (reason != "") $display("TEST FAILED %s: %s", test_name, reason);
    else $display("TEST FAILED %s: %s", test_name, first_error);
    $finish;
  endfunction

  function automatic bit [DATA_W-1:0] extend(bit [DATA_W-1:0] value, bit [SIZE_W-1:0] size,
                                             bit signed_value);
    int bits = 8 << size;
    bit [DATA_W-1:0] mask = bits == DATA_W ? '1 : (64'd1 << bits) - 1;
    bit negative = value[bits-1];
    return (value & mask) | ((signed_value && negative) ? ~mask : '0);
  endfunction

  function automatic bit [DATA_W-1:0] read_value(bit [PA_W-1:0] addr, bit [SIZE_W-1:0] size);
    bit [DW_W-1:0] dw = addr[PA_W-1:DW_OFF_W];
    bit [DATA_W-1:0] word;
    if (!memory.exists(dw)) memory[dw] = {$urandom, $urandom};
    word = memory[dw] >> (8 * addr[DW_OFF_W-1:0]);
    return extend(word, size, 1'b0);
  endfunction

  function automatic void write_value(bit [PA_W-1:0] addr, bit [SIZE_W-1:0] size,
                                      bit [DATA_W-1:0] value);
    bit [DW_W-1:0] dw = addr[PA_W-1:DW_OFF_W];
    int shift = 8 * addr[DW_OFF_W-1:0];
    bit [DATA_W-1:0] mask = extend('1, size, 1'b0) << shift;
    void'(read_value(addr, size));
    memory[dw] = (memory[dw] & ~mask) | ((value << shift) & mask);
  endfunction

  function automatic bit [DATA_W-1:0] amo_result(bit [AMO_FN_W-1:0] fn, bit [DATA_W-1:0] old,
                                                 bit [DATA_W-1:0] operand, bit [SIZE_W-1:0] size);
    bit [DATA_W-1:0] a = extend(old, size, 1'b1);
    bit [DATA_W-1:0] b = extend(operand, size, 1'b1);
    bit [DATA_W-1:0] ua = extend(old, size, 1'b0);
    bit [DATA_W-1:0] ub = extend(operand, size, 1'b0);
    case (fn)
      AMO_SWAP: return operand;
      AMO_ADD: return old + operand;
      AMO_XOR: return old ^ operand;
      AMO_AND: return old & operand;
      AMO_OR: return old | operand;
      AMO_MIN: return $signed(a) < $signed(b) ? old : operand;
      AMO_MAX: return $signed(a) > $signed(b) ? old : operand;
      AMO_MINU: return ua < ub ? old : operand;
      default: return ua > ub ? old : operand;
    endcase
  endfunction

  function automatic bit is_access(op_t op);
    return op.kind == KIND_LR || op.kind == KIND_SC || op.kind == KIND_AMO;
  endfunction

  function automatic bit needs_drain(op_t op);
    return is_access(op) || (op.kind == KIND_FENCE && op.pred_w);
  endfunction

  function automatic bit is_acquire(op_t op);
    return op.kind == KIND_LR || op.kind == KIND_FENCE_TSO || (op.kind == KIND_FENCE && op.succ_r) ||
        ((op.kind == KIND_SC || op.kind == KIND_AMO) && op.aq);
  endfunction

  function automatic bit [OP_W-1:0] op_word(op_t op);
    bit [OP_W-1:0] word = {$urandom} & 16'h0020;
    word[OP_KIND_LSB+:KIND_W] = op.kind;
    word[OP_SIZE_LSB+:SIZE_W] = op.size;
    word[OP_AQ_BIT] = op.aq;
    word[OP_RL_BIT] = op.rl;
    word[OP_PRED_R_BIT] = $urandom_range(1);
    word[OP_PRED_W_BIT] = op.pred_w;
    word[OP_SUCC_R_BIT] = op.succ_r;
    word[OP_SUCC_W_BIT] = $urandom_range(1);
    word[OP_AMO_LSB+:AMO_FN_W] = op.fn;
    return word;
  endfunction

  function automatic void make_program();
    bit [ROB_POS_W-1:0] rob = ROB_POS_W'($urandom_range(511));
    for (int i = 0; i < OPS; i++) begin
      op_t op;
      int pick = $urandom_range(99);
      if (pick < 25) op.kind = KIND_LR;
      else if (pick < 50) op.kind = KIND_SC;
      else if (pick < 75) op.kind = KIND_AMO;
      else if (pick < 90) op.kind = KIND_FENCE;
      else op.kind = KIND_FENCE_TSO;
      op.size = $urandom_range(3);
      if ($urandom_range(1)) op.size = $urandom_range(2, 3);
      op.aq = $urandom_range(1);
      op.rl = $urandom_range(1);
      op.pred_w = $urandom_range(1);
      op.succ_r = $urandom_range(1);
      op.fn = op.kind == KIND_AMO ? AMO_FN_W'($urandom_range(8)) : AMO_FN_W'($urandom_range(15));
      op.addr = {lines[$urandom_range(LINES-1)], LINE_OFF_W'($urandom_range(63))};
      op.addr = op.addr & ~((PA_W'(1) << op.size) - 1);
      op.data = {$urandom, $urandom};
      op.rob = rob;
      prog[i] = op;
      rob = rob + ROB_POS_W'($urandom_range(1, 3));
    end
  endfunction

  // the op reaches the heads: its address and data arrive at random times, the rob head may
  // still be an older instruction without a memory op
  function automatic void show_head(int delay);
    head_shown = 0;
    show_at = cycle + delay;
    addr_at = show_at + $urandom_range(0, 3) - 1;
    data_at = show_at + $urandom_range(0, 4) - 1;
    lag = $urandom_range(3) == 0 ? $urandom_range(1, 4) : 0;
    started = 0;
    done = 0;
    exc_flush = 0;
  endfunction

  function automatic bit head_ready();
    op_t op = prog[head];
    if (!head_shown || done) return 0;
    if (is_access(op) && cycle <= addr_at) return 0;
    if ((op.kind == KIND_SC || op.kind == KIND_AMO) && cycle <= data_at) return 0;
    return 1;
  endfunction

  // the l1d performs the request in the cycle before its response
  function automatic void perform();
    bit [DATA_W-1:0] old;
    bit [LINE_W-1:0] line = pending_addr[PA_W-1:LINE_OFF_W];
    rsp_next = 1;
    rsp_err_next = $urandom_range(99) < pct_error;
    rsp_fail_next = $urandom;
    rsp_data_next = {$urandom, $urandom};
    if (rsp_err_next) return;
    old = read_value(pending_addr, pending_size);
    rsp_data_next = old | ($urandom_range(1) ? ~extend('1, pending_size, 1'b0) : '0);
    case (pending_kind)
      ATOM_LR: begin
        reserved = 1;
        reserved_line = line;
        expect_data = extend(old, pending_size, 1'b1);
      end
      ATOM_SC: begin
        rsp_fail_next = !(reserved && reserved_line == line);
        if (!rsp_fail_next) write_value(pending_addr, pending_size, pending_data);
        else sc_failures++;
        reserved = 0;
        expect_data = {63'd0, rsp_fail_next};
      end
      default: begin
        write_value(pending_addr, pending_size,
                    amo_result(pending_fn, old, pending_data, pending_size));
        expect_data = extend(old, pending_size, 1'b1);
      end
    endcase
  endfunction

  // one clock cycle, seen at the edge that ends it
  task automatic step();
    op_t op = prog[head];
    bit eligible;
    bit port_busy = pending || l1at_req_valid;
    bit kill = fl_valid && !rob_older(op.rob, fl_rob);

    eligible = sq_at_ready && rob_head == op.rob && !fl_valid && (sb_empty || !needs_drain(op)) &&
        !port_busy && !started;
    if (eligible) begin
      started = 1;
      start_cycle = cycle;
      expect_exc = 0;
      expect_cause = '0;
      expect_data = '0;
      expect_cpl = is_access(op) ? -1 : cycle + 2;
    end

    // request
    if (l1at_req_valid && !prev_req_valid) begin
      checks++;
      if (!(started && is_access(op) && start_cycle == cycle - 1))
        fail($sformatf("request for rob %h raised in cycle %0d, op started %b in %0d", op.rob,
                       cycle, started, start_cycle));
      else if (l1at_req_addr !== op.addr || l1at_req_size !== op.size ||
               l1at_req_kind !== (op.kind == KIND_LR ? ATOM_LR : op.kind == KIND_SC ? ATOM_SC : ATOM_AMO) ||
               l1at_req_fn !== (op.kind == KIND_AMO ? op.fn : '0) ||
               l1at_req_data !== (op.kind == KIND_LR ? '0 : op.data))
        fail($sformatf("request payload %h %0d %0d %0d %h for rob %h", l1at_req_addr, l1at_req_size,
                       l1at_req_kind, l1at_req_fn, l1at_req_data, op.rob));
    end
    if (started && is_access(op) && start_cycle == cycle - 1 && !(l1at_req_valid && !prev_req_valid))
      fail($sformatf("no request in the cycle after rob %h executed", op.rob));
    if (l1at_req_valid && l1at_req_ready) begin
      pending = 1;
      rsp_cycle = cycle + $urandom_range(1, 6);
      pending_kind = l1at_req_kind;
      pending_fn = l1at_req_fn;
      pending_addr = l1at_req_addr;
      pending_size = l1at_req_size;
      pending_data = l1at_req_data;
    end
    prev_req_valid = l1at_req_valid && !l1at_req_ready;

    // response
    rsp_next = 0;
    if (l1at_rsp_valid) begin
      pending = 0;
      last_rsp_cycle = cycle;
      if (started && !done) begin
        expect_cpl = cycle + 2;
        expect_exc = l1at_rsp_err;
        expect_cause = l1at_rsp_err ? (op.kind == KIND_LR ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS) : '0;
        if (l1at_rsp_err) expect_data = '0;
      end
    end
    if (pending && rsp_cycle == cycle + 1) perform();

    // acquire and completion
    if (at_acq_valid) begin
      checks++;
      acq_cycle = cycle;
      if (!started || !is_acquire(op) || at_acq_rob !== op.rob)
        fail($sformatf("acquire pulse for rob %h, head rob %h started %b acquire %b", at_acq_rob,
                       op.rob, started, is_acquire(op)));
    end
    if (at_cpl_valid && !kill) begin
      checks++;
      if (!started || done || cycle != expect_cpl)
        fail($sformatf("completion of rob %h in cycle %0d, expected in %0d", op.rob, cycle,
                       expect_cpl));
      else if (at_cpl_exc !== expect_exc || (expect_exc && at_cpl_cause !== expect_cause) ||
               at_cpl_data !== expect_data)
        fail($sformatf("rob %h kind %0d size %0d result exc %b cause %0d data %h, expected %b %0d %h",
                       op.rob, op.kind, op.size, at_cpl_exc, at_cpl_cause, at_cpl_data, expect_exc,
                       expect_cause, expect_data));
      if (is_acquire(op) != (acq_cycle == cycle - 1))
        fail($sformatf("rob %h completes without its acquire pulse in the cycle before", op.rob));
      done = 1;
      exc_flush = at_cpl_exc;
      commit_at = cycle + $urandom_range(1, 3);
      completed++;
    end else if (started && !done && expect_cpl >= 0 && cycle >= expect_cpl && !kill)
      fail($sformatf("rob %h did not complete in cycle %0d", op.rob, expect_cpl));

    // the head leaves by a flush or a commit
    if (kill) begin
      flushed++;
      if (exc_flush) begin
        head++;
        if (head < OPS) show_head($urandom_range(2, 4));
      end else show_head($urandom_range(2, 4));
    end else if (done && !exc_flush && cycle == commit_at) begin
      head++;
      if (head < OPS) show_head(1);
    end
    if (!head_shown && cycle + 1 >= show_at) head_shown = 1;
    if (lag > 0) lag--;
  endtask

  // inputs for the next cycle
  task automatic drive();
    op_t op = prog[head];
    bit may_flush;
    l1at_req_ready = $urandom_range(3) != 0;
    l1at_rsp_valid = rsp_next;
    l1at_rsp_data = rsp_data_next;
    l1at_rsp_err = rsp_err_next;
    l1at_rsp_sc_fail = rsp_fail_next;
    if (!pending || !rsp_next) begin
      l1at_rsp_data = {$urandom, $urandom};
      l1at_rsp_err = $urandom;
      l1at_rsp_sc_fail = $urandom;
    end
    if ($urandom_range(99) < pct_lose_reservation) reserved = 0;
    sb_empty = $urandom_range(3) != 0;
    sq_head0_op = op_word(op);
    sq_head0_rob = op.rob;
    sq_head0_line = op.addr[PA_W-1:LINE_OFF_W];
    sq_head0_start = op.addr[LINE_OFF_W-1:0];
    sq_head0_data = op.data;
    sq_at_ready = head_ready();
    rob_head = lag > 0 ? op.rob - ROB_POS_W'(lag) : op.rob;

    // an sc or amo at the rob head is never flushed unless it completed with an exception
    may_flush = head_shown && !(done && !exc_flush && cycle + 1 >= commit_at) &&
        (op.kind == KIND_LR || op.kind == KIND_FENCE || op.kind == KIND_FENCE_TSO || lag > 0);
    fl_valid = 0;
    fl_rob = {$urandom} % 512;
    if (exc_flush && done) begin
      fl_valid = 1;
      fl_rob = op.rob;
    end else if ($urandom_range(99) < pct_flush) begin
      fl_valid = 1;
      fl_rob = may_flush && $urandom_range(1) ? op.rob : op.rob + ROB_POS_W'($urandom_range(1, 3));
    end
  endtask

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      step();
      cycle++;
      if (head >= OPS) begin
        $display("%0d cycles, %0d checks, %0d completions, %0d flushes, %0d failed sc", cycle,
                 checks, completed, flushed, sc_failures);
        if (checks == 0 || completed < OPS / 2) finish_test("nothing was checked");
        finish_test("");
      end
      if (cycle > CYCLE_BUDGET) finish_test($sformatf("stuck at op %0d of %0d", head, OPS));
    end
  end

  always @(negedge clk) begin
    if (rst_n) drive();
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "atomic_unit";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    pct_error = 0;
    pct_flush = 4;
    pct_lose_reservation = 5;
    case (test_name)
      "atomic_unit": ;
      "atomic_errors": pct_error = 15;
      "atomic_flush": pct_flush = 15;
      default: finish_test($sformatf("unknown test %s", test_name));
    endcase
    for (int k = 0; k < LINES; k++) lines[k] = {$urandom, $urandom};
    make_program();

    cycle = 0;
    errors = 0;
    first_error = "";
    head = 0;
    pending = 0;
    rsp_next = 0;
    reserved = 0;
    prev_req_valid = 0;
    acq_cycle = -10;
    last_rsp_cycle = -10;
    rst_n = 0;
    sq_at_ready = 0;
    fl_valid = 0;
    l1at_rsp_valid = 0;
    l1at_req_ready = 0;
    sb_empty = 1;
    rob_head = '0;
    fl_rob = '0;
    sq_head0_op = '0;
    sq_head0_rob = '0;
    sq_head0_line = '0;
    sq_head0_start = '0;
    sq_head0_data = '0;
    l1at_rsp_data = '0;
    l1at_rsp_err = 0;
    l1at_rsp_sc_fail = 0;
    show_head(1);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  end
endmodule
