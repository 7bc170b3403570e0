  longint tag_base;
  int line_next = 0;

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // reset is released just after an edge, as a synchronizer output would be
  task automatic do_reset(int cycles = 4);
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    reset_count++;
  endtask

  // register port
  task automatic reg_write(bit [7:0] addr, bit [31:0] data);
    reg_req_valid = 1'b1;
    reg_req_write = 1'b1;
    reg_req_addr = addr;
    reg_req_wdata = data;
    @(negedge clk);
    while (!reg_req_ready) @(negedge clk);
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
  endtask

  task automatic reg_read(bit [7:0] addr, output bit [31:0] data);
    reg_req_valid = 1'b1;
    reg_req_write = 1'b0;
    reg_req_addr = addr;
    @(negedge clk);
    while (!reg_req_ready) @(negedge clk);
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    @(negedge clk);
    if (!reg_rsp_valid) fail($sformatf("no read data for offset %h in the cycle after the read", addr));
    data = reg_rsp_rdata;
    @(posedge clk);
    #1;
  endtask

  task automatic reg_expect(bit [7:0] addr, bit [31:0] want, string what);
    bit [31:0] got;
    reg_read(addr, got);
    if (got !== want) fail($sformatf("%s: offset %h reads %h, expected %h", what, addr, got, want));
  endtask

  // lines and addresses
  function automatic longint fresh(int set);
    line_next++;
    return make_line(set, tag_base + line_next);
  endfunction

  function automatic bit [PA_W-1:0] addr_at(longint line, int offset);
    return {line[LINE_W-1:0], 6'(offset)};
  endfunction

  function automatic bit [DW_W-1:0] dw_at(longint line, int index);
    return {line[LINE_W-1:0], 3'(index)};
  endfunction

  // a quiet system, in which the directed tests place every event
  function automatic void quiet();
    gen_loads = 0;
    gen_stores = 0;
    gen_atomics = 0;
    gen_harts = 0;
    retry_max = 0;
    lane_delay_max = 0;
    u_home.grant_min = 1;
    u_home.grant_max = 2;
    u_home.hart_delay_max = 0;
    u_home.snoop_gap_max = 0;
    u_home.wback_min = 1;
    u_home.wback_max = 2;
    u_home.pct_acq_stall = 0;
    u_home.pct_gnt_gap = 0;
    u_home.pct_gack_stall = 0;
    u_home.pct_srsp_stall = 0;
    u_home.pct_wb_stall = 0;
    u_home.pct_shared = 0;
    u_home.pml_err_grant = 0;
  endfunction

  function automatic bit all_idle();
    return u_load0.idle() && u_load1.idle() && u_store.idle() && u_atomic.idle() && u_home.idle();
  endfunction

  task automatic wait_idle(int limit = 6000);
    int start = cyc;
    while (!all_idle()) begin
      tick();
      if (cyc - start > limit)
        fail($sformatf("not idle after %0d cycles: loads%s /%s home%s lanes %0d atomic %0d", limit, u_load0.describe(),
                       u_load1.describe(), u_home.describe(), u_store.lane_q.size(), !u_atomic.idle()));
    end
    tick(3);
  endtask

  task automatic wait_tx(int seq, int limit = 3000);
    int start = cyc;
    while (!u_home.done(seq)) begin
      tick();
      if (cyc - start > limit) fail($sformatf("home transaction %0d not done after %0d cycles", seq, limit));
    end
  endtask

  task automatic load(longint line, int offset = 0, bit [1:0] size = SIZE_DOUBLE, int port = 0);
    if (port == 0) u_load0.push(addr_at(line, offset), size);
    else u_load1.push(addr_at(line, offset), size);
  endtask

  task automatic store(longint line, int index, bit [63:0] data, bit [7:0] mask = 8'hff);
    u_store.push(dw_at(line, index), data, mask);
  endtask

  // bring a line in S, E or M and wait until the system is idle
  task automatic bring(longint line, bit [1:0] state);
    if (state == STATE_S) u_home.share_line[line] = 1;
    else u_home.exclusive_line[line] = 1;
    if (state == STATE_M) store(line, urand(0, 7), urand64(), 8'(rand32()) | 8'h01);
    else load(line, 8 * urand(0, 7));
    wait_idle();
    u_home.share_line.delete(line);
    u_home.exclusive_line.delete(line);
    if (!held(line)) fail($sformatf("line %h is not held after it was brought in", line));
  endtask

  // fill a set way by way, so the first line is the pseudo-LRU victim
  task automatic fill_set(int set, bit [1:0] state, output longint lines[$]);
    lines.delete();
    for (int w = 0; w < L1D_WAYS; w++) begin
      lines.push_back(fresh(set));
      bring(lines[w], state);
    end
  endtask

  function automatic int notice_of(longint line, int since, bit kind);
    foreach (u_home.notice_log[i])
      if (u_home.notice_log[i].cyc >= since && u_home.notice_log[i].line == line && u_home.notice_log[i].kind == kind)
        return u_home.notice_log[i].cyc;
    return -1;
  endfunction

  // load new lines of the set until the line leaves it, which tree pseudo-LRU can put off past one round of the ways
  task automatic evict(longint line);
    int since = cyc;
    for (int k = 0; k < 4 * L1D_WAYS && held(line); k++) begin
      load(fresh(set_of(line)));
      wait_idle();
    end
    if (notice_of(line, since, COH_EVICT) < 0) fail($sformatf("line %h was never chosen as a victim", line));
  endtask

  function automatic int srsp_of(longint line, int since);
    foreach (u_home.srsp_log[i]) if (u_home.srsp_log[i].cyc >= since && u_home.srsp_log[i].line == line) return i;
    return -1;
  endfunction

  function automatic int wb_of(longint line, int since);
    foreach (u_home.wb_log[i]) if (u_home.wb_log[i].cyc >= since && u_home.wb_log[i].line == line) return i;
    return -1;
  endfunction

  function automatic int grant_of(longint line, int since);
    foreach (u_home.grant_log[i])
      if (u_home.grant_log[i].grant_cyc >= since && u_home.grant_log[i].line == line) return u_home.grant_log[i].grant_cyc;
    return -1;
  endfunction

  function automatic int acquires(longint line);
    return u_home.acq_count.exists(line) ? u_home.acq_count[line] : 0;
  endfunction

  // wait until the home has the grant of a line ready and holds it
  task automatic wait_grant_ready(longint line, int limit = 2000);
    int start = cyc;
    bit ready = 0;
    while (!ready) begin
      foreach (u_home.gnt_q[k]) if (u_home.txs[u_home.find(u_home.gnt_q[k])].line == line) ready = 1;
      if (!ready) tick();
      if (cyc - start > limit) fail($sformatf("no grant of line %h ready after %0d cycles", line, limit));
    end
  endtask

  // every dirty line goes to the home through a snoop, then every line is loaded once
  task automatic sweep();
    longint lines[$];
    int seqs[$];
    gen_loads = 0;
    gen_stores = 0;
    gen_atomics = 0;
    gen_harts = 0;
    wait_idle(20000);
    foreach (gmem[line]) lines.push_back(line);
    foreach (lines[i]) if (owner_of(lines[i]) == OWN_CACHE) seqs.push_back(u_home.hart(lines[i], 0));
    wait_idle(40000);
    foreach (lines[i]) load(lines[i], 8 * urand(0, 7), SIZE_DOUBLE, i % 2);
    wait_idle(80000);
    if (miss_pend.size() > 0)
      fail($sformatf("miss of line %h with tag %0d in cycle %0d never saw its fill", miss_pend[0].line,
                     miss_pend[0].tag, miss_pend[0].cyc));
    if (deferred.size() > 0) fail("a load overlapping an atomic was never checked");
  endtask

  function automatic void stats();
    $display("loads %0d (hits %0d, misses %0d, refused %0d), stores %0d, atomics %0d (sc failed %0d)", st_loads,
             st_hits, st_misses, st_refused, st_stores, st_atomics, st_sc_fail);
    $display("grants %0d (errors %0d), snoops %0d, writebacks %0d (stale %0d), notices %0d, other harts %0d, drops %0d",
             st_grants, st_err_grants, st_snoops, st_wbs, st_stale, st_notices, st_hart_ops, drops);
    $display("fill latency max %0d, snoop response latency max %0d, home transactions max %0d, cycles %0d",
             u_home.fill_latency_max, u_home.snoop_latency_max, u_home.open_max, cyc);
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition) fail(what);
  endfunction

`include "tb_cache_tests_review.svh"
`include "tb_cache_tests_race.svh"
`include "tb_cache_tests_perf.svh"
`include "tb_cache_tests_misc.svh"
`include "tb_cache_tests_model.svh"
`include "tb_cache_tests_repair.svh"

  task automatic run_test();
    rng_stream = RNG_TEST;
    tag_base = longint'(rand32() & 32'h00ff_ffff) << 8;
    do_reset();
    case (test_name)
      "smoke": test_smoke();
      "review_l1_fill_window": test_l1_fill_window();
      "review_l2_grant_store": test_l2_grant_store();
      "review_l2_snoop_store": test_l2_snoop_store();
      "review_l3_silent_evict": test_l3_silent_evict();
      "review_l5_store_bandwidth": test_l5_store_bandwidth();
      "race_snoop_acquire": test_race_snoop_acquire();
      "race_snoop_s_getm": test_race_snoop_s_getm();
      "race_snoop_writeback": test_race_snoop_writeback();
      "race_acquire_writeback": test_race_acquire_writeback();
      "race_grant_stages": test_race_grant_stages();
      "race_silent_evict_s": test_race_silent_evict_s();
      "lat_load_response": test_lat_load_response();
      "bw_load_hits": test_bw_load_hits();
      "lat_misses_outstanding": test_lat_misses_outstanding();
      "lat_gets": test_lat_gets();
      "lat_fill": test_lat_fill();
      "lat_snoop": test_lat_snoop();
      "two_misses": test_two_misses();
      "random": test_random(0);
      "random_errors": test_random(1);
      "random_stalls": test_random(2);
      "random_dense": test_random(3);
      "err_grant": test_err_grant();
      "err_no_mshr": test_err_no_mshr();
      "err_wb_full": test_err_wb_full();
      "err_stalled_channels": test_err_stalled_channels();
      "regs_reset": test_regs_reset();
      "regs_counters": test_regs_counters();
      "reset_mid_traffic": test_reset_mid_traffic();
      "reset_first_access": test_reset_first_access();
      "atomic_ops": test_atomic_ops();
      "atomic_lr_hold": test_atomic_lr_hold();
      "model_msg_snoop_before_gack": test_model_msg_snoop_before_gack();
      "model_msg_gets_shared": test_model_msg_gets_shared();
      "model_msg_stale_writeback": test_model_msg_stale_writeback();
      "model_msg_error_grant": test_model_msg_error_grant();
      "model_msg_grant_to_sharer": test_model_msg_grant_to_sharer();
      "reset_snoop_first_cycle": test_reset_snoop_first_cycle();
      "err_drop_clear_same_cycle": test_err_drop_clear_same_cycle();
      "repair_err_record_taken": test_repair_err_record_taken();
      "repair_err_record_boundary": test_repair_err_record_boundary();
      "repair_getm_snoop_hold": test_repair_getm_hold(0);
      "repair_getm_grant_hold": test_repair_getm_hold(1);
      "repair_getm_atomic_bank": test_repair_getm_atomic_bank();
      "repair_getm_atomic_starve": test_repair_getm_atomic_starve();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    stats();
  endtask
