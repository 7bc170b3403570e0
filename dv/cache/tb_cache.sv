module tb_cache;
  import tb_cache_pkg::*;

  logic clk;
  logic rst_n;

  // load ports and fills
  logic l1ld0_req_valid;
  logic l1ld0_req_ready;
  logic [PA_W-1:0] l1ld0_req_addr;
  logic [SIZE_W-1:0] l1ld0_req_size;
  logic l1ld0_rsp_valid;
  logic [L1_STATUS_W-1:0] l1ld0_rsp_status;
  logic [MSHR_TAG_W-1:0] l1ld0_rsp_tag;
  logic [DATA_W-1:0] l1ld0_rsp_data;
  logic l1ld1_req_valid;
  logic l1ld1_req_ready;
  logic [PA_W-1:0] l1ld1_req_addr;
  logic [SIZE_W-1:0] l1ld1_req_size;
  logic l1ld1_rsp_valid;
  logic [L1_STATUS_W-1:0] l1ld1_rsp_status;
  logic [MSHR_TAG_W-1:0] l1ld1_rsp_tag;
  logic [DATA_W-1:0] l1ld1_rsp_data;
  logic l1fill_valid;
  logic [MSHR_TAG_W-1:0] l1fill_tag;

  // store lanes
  logic l1st0_valid;
  logic l1st0_ready;
  logic [DW_W-1:0] l1st0_addr;
  logic [DATA_W-1:0] l1st0_data;
  logic [DW_BYTES-1:0] l1st0_mask;
  logic l1st1_valid;
  logic l1st1_ready;
  logic [DW_W-1:0] l1st1_addr;
  logic [DATA_W-1:0] l1st1_data;
  logic [DW_BYTES-1:0] l1st1_mask;

  // atomic port
  logic l1at_req_valid;
  logic l1at_req_ready;
  logic [ATOM_KIND_W-1:0] l1at_req_kind;
  logic [AMO_FN_W-1:0] l1at_req_fn;
  logic [PA_W-1:0] l1at_req_addr;
  logic [SIZE_W-1:0] l1at_req_size;
  logic [DATA_W-1:0] l1at_req_data;
  logic l1at_rsp_valid;
  logic [DATA_W-1:0] l1at_rsp_data;
  logic l1at_rsp_err;
  logic l1at_rsp_sc_fail;

  // coherence notices
  logic coh_valid;
  logic coh_ready;
  logic [LINE_W-1:0] coh_line;
  logic coh_kind;

  // l2 port
  logic acq_valid;
  logic acq_ready;
  logic [MSHR_TAG_W-1:0] acq_id;
  logic [LINE_W-1:0] acq_line;
  logic acq_kind;
  logic gnt_valid;
  logic gnt_ready;
  logic [MSHR_TAG_W-1:0] gnt_id;
  logic gnt_perm;
  logic gnt_err;
  logic [LINE_DATA_W-1:0] gnt_data;
  logic gack_valid;
  logic gack_ready;
  logic [MSHR_TAG_W-1:0] gack_id;
  logic snp_valid;
  logic snp_ready;
  logic [LINE_W-1:0] snp_line;
  logic snp_kind;
  logic srsp_valid;
  logic srsp_ready;
  logic srsp_held;
  logic srsp_dirty;
  logic [LINE_DATA_W-1:0] srsp_data;
  logic wb_valid;
  logic wb_ready;
  logic [LINE_W-1:0] wb_line;
  logic wb_kind;
  logic [LINE_DATA_W-1:0] wb_data;
  logic wback_valid;

  // registers
  logic reg_req_valid;
  logic reg_req_ready;
  logic [REG_ADDR_W-1:0] reg_req_addr;
  logic reg_req_write;
  logic [REG_DATA_W-1:0] reg_req_wdata;
  logic reg_rsp_valid;
  logic [REG_DATA_W-1:0] reg_rsp_rdata;
  logic l1d_err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  chl_l1d #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) u_dut (
      .*
  );

  tb_cache_load #(
      .PORT(0)
  ) u_load0 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(l1ld0_req_valid),
      .req_ready(l1ld0_req_ready),
      .req_addr(l1ld0_req_addr),
      .req_size(l1ld0_req_size),
      .rsp_valid(l1ld0_rsp_valid),
      .rsp_status(l1ld0_rsp_status),
      .rsp_tag(l1ld0_rsp_tag),
      .rsp_data(l1ld0_rsp_data),
      .l1fill_valid(l1fill_valid),
      .l1fill_tag(l1fill_tag)
  );

  tb_cache_load #(
      .PORT(1)
  ) u_load1 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(l1ld1_req_valid),
      .req_ready(l1ld1_req_ready),
      .req_addr(l1ld1_req_addr),
      .req_size(l1ld1_req_size),
      .rsp_valid(l1ld1_rsp_valid),
      .rsp_status(l1ld1_rsp_status),
      .rsp_tag(l1ld1_rsp_tag),
      .rsp_data(l1ld1_rsp_data),
      .l1fill_valid(l1fill_valid),
      .l1fill_tag(l1fill_tag)
  );

  tb_cache_store u_store (.*);
  tb_cache_atomic u_atomic (.*);
  tb_cache_home u_home (.*);
  tb_cache_chk u_chk (.*);

  // watchdog
  int stall_limit = 6000;

  task automatic watchdog();
    if (!live || finished) return;
    if (cyc > budget) fail($sformatf("watchdog: past the budget of %0d cycles", budget));
    if (u_load0.oldest() > stall_limit) fail($sformatf("watchdog: port 0 load stuck:%s", u_load0.describe()));
    if (u_load1.oldest() > stall_limit) fail($sformatf("watchdog: port 1 load stuck:%s", u_load1.describe()));
    if (u_store.oldest() > stall_limit)
      fail($sformatf("watchdog: store lane payload %h stuck", u_store.lane_q[0].dw));
    if (u_atomic.oldest() > stall_limit) fail("watchdog: atomic request stuck");
    if (u_home.oldest() > stall_limit) fail($sformatf("watchdog: home transaction stuck:%s", u_home.describe()));
    if (drop_due != NEVER && cyc >= drop_due) begin
      if (!l1d_err) fail("l1d_err low three cycles after a store was dropped");
      drop_due = NEVER;
    end
  endtask

  task automatic reset_models();
    u_load0.reset_state();
    u_load1.reset_state();
    u_store.reset_state();
    u_atomic.reset_state();
    u_home.reset_state();
    lib::reset_reference();
  endtask

  always @(negedge rst_n) begin
    live = 0;
    reset_models();
  end

  // models
  // The models share the reference through the package, so they run from one process per edge in a
  // fixed order: fills are matched first, the load ports sample the image of the cycle before the
  // stores, atomics and the home change it.
  always @(posedge clk) begin
    if (live && rst_n) begin
      u_home.note_fill();
      u_load0.at_rise();
      u_load1.at_rise();
      u_store.at_rise();
      u_atomic.at_rise();
      u_home.at_rise();
      watchdog();
    end
    live = rst_n;
    rng_stream = RNG_TEST;
  end

  always @(negedge clk) begin
    u_load0.at_fall();
    u_load1.at_fall();
    u_store.at_fall();
    u_atomic.at_fall();
    u_home.at_fall();
    coh_ready = live;
    rng_stream = RNG_TEST;
  end

`include "tb_cache_tests.svh"

  initial begin
    rst_n = 1'b1;
    coh_ready = 1'b0;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
    reg_req_addr = 0;
    reg_req_wdata = 0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    trace = $test$plusargs("TRACE");
    rng_seed(seed);
    $display("test %s seed %0d sets %0d ways %0d mshrs %0d wb entries %0d", test_name, seed, L1D_SETS, L1D_WAYS,
             L1D_MSHRS, L1D_WB_ENTRIES);
    #1 rst_n = 1'b0;
    run_test();
    pass();
  end

endmodule
