module tb;
  import tb_pkg::*;

  logic clk;
  logic rst_n;

  // dispatch
  logic dp_valid;
  logic dp_ready;
  logic dp_ld0_valid;
  logic [ROB_POS_W-1:0] dp_ld0_rob;
  logic [PC_W-1:0] dp_ld0_pc;
  logic [OP_W-1:0] dp_ld0_op;
  logic dp_ld1_valid;
  logic [ROB_POS_W-1:0] dp_ld1_rob;
  logic [PC_W-1:0] dp_ld1_pc;
  logic [OP_W-1:0] dp_ld1_op;
  logic dp_sq0_valid;
  logic [ROB_POS_W-1:0] dp_sq0_rob;
  logic [PC_W-1:0] dp_sq0_pc;
  logic [OP_W-1:0] dp_sq0_op;
  logic dp_sq1_valid;
  logic [ROB_POS_W-1:0] dp_sq1_rob;
  logic [PC_W-1:0] dp_sq1_pc;
  logic [OP_W-1:0] dp_sq1_op;
  logic [LQ_IDX_W-1:0] dp_ld0_idx;
  logic [LQ_IDX_W-1:0] dp_ld1_idx;
  logic [SQ_IDX_W-1:0] dp_sq0_idx;
  logic [SQ_IDX_W-1:0] dp_sq1_idx;

  // load address
  logic la0_valid;
  logic la0_ready;
  logic [LQ_IDX_W-1:0] la0_idx;
  logic [PA_W-1:0] la0_addr;
  logic [PPN_W-1:0] la0_ppn2;
  logic la0_fault;
  logic [CAUSE_W-1:0] la0_cause;
  logic la1_valid;
  logic la1_ready;
  logic [LQ_IDX_W-1:0] la1_idx;
  logic [PA_W-1:0] la1_addr;
  logic [PPN_W-1:0] la1_ppn2;
  logic la1_fault;
  logic [CAUSE_W-1:0] la1_cause;

  // store address and data
  logic sa_valid;
  logic sa_ready;
  logic [SQ_IDX_W-1:0] sa_idx;
  logic [PA_W-1:0] sa_addr;
  logic [PPN_W-1:0] sa_ppn2;
  logic sa_fault;
  logic [CAUSE_W-1:0] sa_cause;
  logic sd_valid;
  logic sd_ready;
  logic [SQ_IDX_W-1:0] sd_idx;
  logic [DATA_W-1:0] sd_data;

  // load writeback
  logic wb0_valid;
  logic [ROB_POS_W-1:0] wb0_rob;
  logic [LQ_IDX_W-1:0] wb0_idx;
  logic [DATA_W-1:0] wb0_data;
  logic wb0_exc;
  logic [CAUSE_W-1:0] wb0_cause;
  logic wb1_valid;
  logic [ROB_POS_W-1:0] wb1_rob;
  logic [LQ_IDX_W-1:0] wb1_idx;
  logic [DATA_W-1:0] wb1_data;
  logic wb1_exc;
  logic [CAUSE_W-1:0] wb1_cause;

  // sq completion
  logic cpl0_valid;
  logic [ROB_POS_W-1:0] cpl0_rob;
  logic cpl0_exc;
  logic [CAUSE_W-1:0] cpl0_cause;
  logic [DATA_W-1:0] cpl0_data;
  logic cpl1_valid;
  logic [ROB_POS_W-1:0] cpl1_rob;
  logic cpl1_exc;
  logic [CAUSE_W-1:0] cpl1_cause;
  logic [DATA_W-1:0] cpl1_data;

  // flush request, flush, commit
  logic fr_valid;
  logic [ROB_POS_W-1:0] fr_rob;
  logic [FLUSH_CAUSE_W-1:0] fr_cause;
  logic fl_valid;
  logic [ROB_POS_W-1:0] fl_rob;
  logic cm_valid;
  logic cm_ready;
  logic [CNT2_W-1:0] cm_ld_cnt;
  logic [CNT2_W-1:0] cm_sq_cnt;
  logic [ROB_POS_W-1:0] rob_head;

  // l1d load ports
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

  // l1d store lanes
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

  // l1d atomic port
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

  // coherence
  logic coh_valid;
  logic coh_ready;
  logic [LINE_W-1:0] coh_line;
  logic coh_kind;

  // registers
  logic reg_req_valid;
  logic reg_req_ready;
  logic [REG_ADDR_W-1:0] reg_req_addr;
  logic reg_req_write;
  logic [REG_DATA_W-1:0] reg_req_wdata;
  logic reg_rsp_valid;
  logic [REG_DATA_W-1:0] reg_rsp_rdata;


  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

`ifdef CHL_NETLIST
  // a netlist has its sizes built in and takes no parameters
  chl_lsq u_dut (.*);
`else
  chl_lsq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES),
      .MDP_EN(MDP_EN),
      .SB_COALESCE(SB_COALESCE)
  ) u_dut (.*);
`endif

  tb_rob u_rob (.*);
  tb_agu u_agu (.*);
  tb_l1d u_l1d (.*);
  tb_coh u_coh (.*);

  // watchdog
  int budget = 200000;
  int stall_limit = 3000;

  task automatic watchdog();
    if (rst_n && reset_applied && !finished) begin
      if (ret_seq < gen_seq && cyc - last_progress > stall_limit)
        fail($sformatf("watchdog: no commit for %0d cycles, oldest is %s", stall_limit, op_state(ret_seq)));
      if (cyc > budget) fail($sformatf("watchdog: past the budget of %0d cycles", budget));
    end
  endtask

  // models
  // The models share state through the package with blocking assignments, so they run from one process
  // per edge in a fixed order rather than from processes of their own, whose order the simulator picks.
  always @(posedge clk) begin
    u_rob.at_rise();
    u_agu.at_rise();
    u_l1d.at_rise();
    u_coh.at_rise();
    watchdog();
    if (!rst_n) reset_applied = 1'b1;
    rng_stream = RNG_TEST;
  end

  always @(negedge clk) begin
    u_rob.at_fall();
    u_agu.at_fall();
    u_l1d.at_fall();
    u_coh.at_fall();
    rng_stream = RNG_TEST;
  end

`include "tb_tests.svh"
`include "tb_tests_atomic.svh"
`include "tb_tests_mdp.svh"
`include "tb_tests_sb.svh"
`include "tb_tests_ctrl.svh"

  initial begin
    rst_n = 1'b1;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
    reg_req_addr = 0;
    reg_req_wdata = 0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(seed);
    mem_salt = urand64();
    $display("test %s seed %0d lq %0d sq %0d sb %0d mdp_en %0d sb_coalesce %0d", test_name, seed, LQ_ENTRIES, SQ_ENTRIES,
             SB_ENTRIES, MDP_EN, SB_COALESCE);
    #1 rst_n = 1'b0;
    run_test();
    pass();
  end

endmodule
