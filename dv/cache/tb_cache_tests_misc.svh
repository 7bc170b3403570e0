  // lines of two crowded sets first, then lines spread over the cache
  function automatic void make_pool(int spread);
    int a = urand(0, L1D_SETS - 1);
    int b = (a + 1 + urand(0, L1D_SETS - 2)) % L1D_SETS;
    pool.delete();
    for (int i = 0; i < L1D_WAYS + 2; i++) begin
      pool.push_back(fresh(a));
      pool.push_back(fresh(b));
    end
    pool_hot = pool.size();
    for (int i = 0; i < spread; i++) pool.push_back(fresh(urand(0, L1D_SETS - 1)));
  endfunction

  function automatic void traffic();
    gen_loads = 1;
    gen_stores = 1;
    gen_atomics = 1;
    gen_harts = 1;
    pct_load_idle = 30;
    pct_store_gen = 25;
    pml_atomic_gen = 30;
    pml_hart = 25;
    retry_max = 3;
    lane_delay_max = 2;
    u_home.grant_min = 1;
    u_home.grant_max = 10;
    u_home.hart_delay_max = 6;
    u_home.snoop_gap_max = 3;
    u_home.wback_min = 1;
    u_home.wback_max = 10;
    u_home.pct_acq_stall = 15;
    u_home.pct_gnt_gap = 10;
    u_home.pct_gack_stall = 15;
    u_home.pct_srsp_stall = 15;
    u_home.pct_wb_stall = 15;
    u_home.pct_shared = 30;
    u_home.pct_chase = 30;
  endfunction

  // mode 1 adds error grants, mode 2 long stalls of single channels, mode 3 crowds two sets with every kind of access
  task automatic test_random(int mode);
    int cycles = 12000;
    make_pool(mode == 3 ? 0 : L1D_SETS > 8 ? 24 : 8);
    traffic();
    if (mode == 1) u_home.pml_err_grant = 60;
    if (mode == 3) begin
      pct_store_gen = 50;
      pml_atomic_gen = 150;
      pml_hart = 80;
      u_home.pct_chase = 60;
    end
    for (int t = 0; t < cycles; t += 100) begin
      if (mode == 2 && t % 400 == 0) begin
        int pick = urand(0, 5);
        u_home.gack_hold = pick == 0;
        u_home.srsp_hold = pick == 1;
        u_home.wb_hold = pick == 2;
        u_home.acq_hold = pick == 3;
        u_home.wback_hold = pick == 4;
        u_home.snp_hold = pick == 5;
      end
      if (mode == 2 && t % 400 == 200) begin
        u_home.gack_hold = 0;
        u_home.srsp_hold = 0;
        u_home.wb_hold = 0;
        u_home.acq_hold = 0;
        u_home.wback_hold = 0;
        u_home.snp_hold = 0;
      end
      tick(100);
    end
    {u_home.gack_hold, u_home.srsp_hold, u_home.wb_hold, u_home.acq_hold, u_home.wback_hold, u_home.snp_hold} = '0;
    sweep();
    require(st_hits > 0 && st_misses > 0 && st_stores > 0 && st_atomics > 0 && st_snoops > 0 && st_wbs > 0,
            "random traffic left a kind of operation out");
    if (mode == 1) require(st_err_grants > 0, "no error grant was given");
  endtask

  task automatic test_err_grant();
    longint x;
    longint y;
    longint z;
    int earlier;
    quiet();
    u_atomic.results.delete();
    ld_log.delete();
    ld_logging = 1;

    // loads of a line whose grant failed
    x = fresh(urand(0, L1D_SETS - 1));
    u_home.err_grant_line[x] = 1;
    load(x, 8);
    wait_idle();
    load(x, 0);
    load(x, 48, SIZE_WORD, 1);
    wait_idle();
    foreach (ld_log[i])
      if (i >= ld_log.size() - 2 && ld_log[i].status != L1_ERROR)
        fail($sformatf("load of the error line %h answered status %0d", x, ld_log[i].status));
    if (ld_log[ld_log.size()-3].status != L1_ERROR) fail("retry after the error grant did not answer status 3");
    if (acquires(x) != 1) fail($sformatf("error line %h acquired %0d times", x, acquires(x)));

    // atomics
    u_atomic.push(ATOM_AMO, AMO_ADD, addr_at(x, 16), SIZE_DOUBLE, 64'd5);
    u_atomic.push(ATOM_LR, 0, addr_at(x, 24), SIZE_WORD, 0);
    wait_idle();
    foreach (u_atomic.results[i]) if (!u_atomic.results[i].err) fail("atomic on the error line did not answer err");
    if (u_atomic.results.size() != 2) fail("atomics on the error line not answered");

    // stores are taken and dropped
    reg_expect(L1R_ERR_STATUS, 0, "error status before any drop");
    if (l1d_err) fail("l1d_err high before any drop");
    store(x, 1, urand64());
    wait_idle();
    if (!l1d_err) fail("l1d_err low after a store was dropped");
    reg_expect(L1R_ERR_STATUS, 32'h1, "error status after one drop");
    reg_expect(L1R_ERR_LINE_LO, 32'(x), "line of the first drop, low");
    reg_expect(L1R_ERR_LINE_HI, 32'(x >> 32), "line of the first drop, high");
    y = fresh(urand(0, L1D_SETS - 1));
    u_home.err_grant_line[y] = 1;
    store(y, 4, urand64());
    wait_idle();
    reg_expect(L1R_ERR_STATUS, 32'h3, "error status after a second drop");
    reg_expect(L1R_ERR_LINE_LO, 32'(x), "line of the first drop kept, low");
    reg_write(L1R_ERR_STATUS, 32'h3);
    if (l1d_err) fail("l1d_err high in the cycle after the clearing write");
    reg_expect(L1R_ERR_STATUS, 0, "error status after the clear");
    if (drops != 2) fail($sformatf("%0d drops, expected 2", drops));

    // an upgrade of a line in S that fails keeps the copy for loads and drops the store
    z = fresh(urand(0, L1D_SETS - 1));
    bring(z, STATE_S);
    u_home.err_grant_line[z] = 1;
    store(z, 6, urand64());
    wait_idle();
    if (!held(z)) fail("the copy in S left with the failed upgrade");
    reg_expect(L1R_ERR_STATUS, 32'h1, "error status after the failed upgrade");
    reg_expect(L1R_ERR_LINE_LO, 32'(z), "line of the failed upgrade");
    load(z, 8);
    wait_idle();
    if (ld_log[$].status != L1_HIT) fail("load of the line in S after the failed upgrade did not hit");
    reg_write(L1R_ERR_STATUS, 32'h1);
    ld_logging = 0;
    earlier = drops;
    $display("error grant: loads status 3, atomics err, %0d stores dropped with l1d_err and the error registers", earlier);
    sweep();
  endtask

  task automatic test_err_no_mshr();
    int nomshr = 0;
    longint s;
    quiet();
    u_home.gnt_hold = 1;
    ld_log.delete();
    ld_logging = 1;
    for (int i = 0; i < L1D_MSHRS + 4; i++) load(fresh(urand(0, L1D_SETS - 1)), 8 * (i % 8), SIZE_DOUBLE, i % 2);
    s = fresh(urand(0, L1D_SETS - 1));
    tick(L1D_MSHRS + 12);
    store(s, 0, urand64());
    u_atomic.push(ATOM_AMO, AMO_OR, addr_at(fresh(urand(0, L1D_SETS - 1)), 8), SIZE_DOUBLE, urand64());
    tick(30);
    foreach (ld_log[i]) if (ld_log[i].status == L1_MISS_NO_MSHR) nomshr++;
    if (nomshr < 4) fail($sformatf("%0d misses answered no MSHR with every MSHR busy", nomshr));
    if (u_store.transfers != 0 || u_atomic.results.size() != 0) fail("store or atomic done with every MSHR busy");
    u_home.gnt_hold = 0;
    wait_idle();
    ld_logging = 0;
    $display("all MSHRs busy: %0d answers status 2, every load, store and atomic done after the fills", nomshr);
    sweep();
  endtask

  // a full writeback buffer stops the grants that need an entry
  task automatic test_err_wb_full();
    int set;
    longint lines[$];
    int since;
    int evictions = 0;
    int grants = 0;
    quiet();
    set = urand(0, L1D_SETS - 1);
    fill_set(set, STATE_M, lines);
    u_home.wb_hold = 1;
    since = cyc;
    for (int i = 0; i < L1D_WAYS; i++) load(fresh(set), 8 * i, SIZE_DOUBLE, i % 2);
    tick(300);
    foreach (u_home.notice_log[i]) if (u_home.notice_log[i].cyc >= since) evictions++;
    foreach (u_home.grant_log[i]) if (u_home.grant_log[i].grant_cyc >= since) grants++;
    $display("writeback buffer full: %0d dirty evictions and %0d grants while the channel was stalled", evictions,
             grants);
    if (evictions != L1D_WB_ENTRIES || grants != L1D_WB_ENTRIES)
      fail($sformatf("%0d evictions and %0d grants with %0d writeback entries", evictions, grants, L1D_WB_ENTRIES));
    u_home.wb_hold = 0;
    wait_idle();
    sweep();
  endtask

  task automatic test_err_stalled_channels();
    make_pool(L1D_SETS > 8 ? 16 : 6);
    traffic();
    for (int phase = 0; phase < 7; phase++) begin
      int granted = st_grants;
      u_home.gack_hold = phase == 0 || phase == 6;
      u_home.srsp_hold = phase == 1 || phase == 6;
      u_home.wb_hold = phase == 2 || phase == 6;
      u_home.acq_hold = phase == 3 || phase == 6;
      u_home.wback_hold = phase == 4 || phase == 6;
      u_home.snp_hold = phase == 5;
      tick(300);
      {u_home.gack_hold, u_home.srsp_hold, u_home.wb_hold, u_home.acq_hold, u_home.wback_hold, u_home.snp_hold} = '0;
      tick(300);
      $display("phase %0d: %0d grants", phase, st_grants - granted);
    end
    sweep();
  endtask

  task automatic test_regs_reset();
    bit [7:0] offsets[6] = '{8'h14, 8'h18, 8'h1c, 8'h44, 8'h80, 8'hfc};
    bit [31:0] build = 0;
    build[L1D_BUILD_SETS_LSB+:8] = 8'(L1D_SETS);
    build[L1D_BUILD_WAYS_LSB+:8] = 8'(L1D_WAYS);
    build[L1D_BUILD_MSHRS_LSB+:8] = 8'(L1D_MSHRS);
    build[L1D_BUILD_WB_LSB+:4] = 4'(L1D_WB_ENTRIES);
    build[L1D_BUILD_VERSION_LSB+:4] = L1D_BUILD_VERSION;
    quiet();
    reg_expect(L1R_LR_HOLD, LR_HOLD_RESET, "LR_HOLD after reset");
    reg_expect(L1R_ERR_STATUS, 0, "ERR_STATUS after reset");
    reg_expect(L1R_ERR_LINE_LO, 0, "ERR_LINE_LO after reset");
    reg_expect(L1R_ERR_LINE_HI, 0, "ERR_LINE_HI after reset");
    reg_expect(L1R_BUILD, build, "BUILD");
    for (int a = L1R_CNT_LOAD_HITS; a <= L1R_CNT_SNOOP_DIRTY; a += 4) reg_expect(8'(a), 0, "counter after reset");
    foreach (offsets[i]) begin
      reg_write(offsets[i], 32'hffff_ffff);
      reg_expect(offsets[i], 0, "offset outside the map");
    end
    reg_write(L1R_LR_HOLD, 32'd200);
    reg_expect(L1R_LR_HOLD, 32'd200, "LR_HOLD after a write");
    reg_write(L1R_BUILD, 32'h1234_5678);
    reg_expect(L1R_BUILD, build, "BUILD after a write");
    reg_write(L1R_ERR_STATUS, 32'hffff_ffff);
    reg_expect(L1R_ERR_STATUS, 0, "ERR_STATUS after clearing nothing");
    if (l1d_err) fail("l1d_err high after reset");
  endtask

  task automatic check_counters(longint base[EV_COUNT], bit [31:0] start[EV_COUNT], string what);
    for (int e = 0; e < EV_COUNT; e++) reg_expect(8'(L1R_CNT_LOAD_HITS + 4 * e), start[e] + 32'(events[e] - base[e]),
                                                  $sformatf("%s, counter %0d", what, e));
  endtask

  task automatic test_regs_counters();
    longint base[EV_COUNT];
    bit [31:0] start[EV_COUNT];
    make_pool(L1D_SETS > 8 ? 16 : 6);
    traffic();
    tick(3000);
    sweep();
    tick(4);
    for (int e = 0; e < EV_COUNT; e++) begin
      base[e] = 0;
      start[e] = 0;
    end
    check_counters(base, start, "after traffic");
    for (int e = 0; e < EV_COUNT; e++) begin
      start[e] = 32'hffff_fff0 + 32'(e);
      reg_write(8'(L1R_CNT_LOAD_HITS + 4 * e), start[e]);
    end
    for (int e = 0; e < EV_COUNT; e++) base[e] = events[e];
    traffic();
    tick(2000);
    sweep();
    tick(4);
    check_counters(base, start, "after a write and more traffic");
    $display("counters: hits %0d misses %0d refused %0d stores %0d getm %0d fills %0d writebacks %0d snoops %0d dirty %0d",
             events[EV_HIT], events[EV_MISS], events[EV_REFUSED], events[EV_STORE], events[EV_GETM], events[EV_FILL],
             events[EV_WB], events[EV_SNOOP], events[EV_SNOOP_DIRTY]);
  endtask

  task automatic test_reset_mid_traffic();
    make_pool(L1D_SETS > 8 ? 16 : 6);
    traffic();
    for (int r = 0; r < 3; r++) begin
      tick(urand(400, 1500));
      do_reset(urand(1, 5));
      $display("reset in mid traffic in cycle %0d", cyc);
    end
    tick(1500);
    sweep();
    require(st_hits > 0 && st_stores > 0, "no traffic after the resets");
  endtask

  // every port takes an access in the first cycle after reset
  task automatic test_reset_first_access();
    longint x;
    longint y;
    longint z;
    longint w;
    int first;
    bit reg_ready;
    int seq;
    quiet();
    x = fresh(urand(0, L1D_SETS - 1));
    y = fresh(urand(0, L1D_SETS - 1));
    z = fresh(urand(0, L1D_SETS - 1));
    w = fresh(urand(0, L1D_SETS - 1));
    bring(x, STATE_M);
    ld_log.delete();
    ld_logging = 1;
    do_reset(3);
    first = cyc;
    u_load0.push_at(first, addr_at(x, 0), SIZE_DOUBLE);
    u_load1.push_at(first, addr_at(y, 32), SIZE_DOUBLE);
    u_atomic.push(ATOM_LR, 0, addr_at(z, 8), SIZE_DOUBLE, 0);
    seq = u_home.probe_now(w, SNP_TOI);
    reg_req_valid = 1'b1;
    reg_req_write = 1'b0;
    reg_req_addr = L1R_LR_HOLD;
    @(negedge clk);
    reg_ready = reg_req_ready;
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    @(negedge clk);
    if (!reg_ready || !reg_rsp_valid || reg_rsp_rdata != LR_HOLD_RESET)
      fail("register read in the first cycle after reset not taken");
    wait_idle();
    ld_logging = 0;
    if (ld_log.size() < 2 || ld_log[0].cyc != first || ld_log[1].cyc != first)
      fail("loads in the first cycle after reset were not accepted");
    if (ld_log[0].status == L1_HIT || ld_log[1].status == L1_HIT) fail("hit in the first cycle after reset");
    if (u_atomic.results.size() == 0 || u_atomic.results[$].t_req != first)
      fail("atomic request in the first cycle after reset not accepted");
    if (u_home.snp_log.size() == 0 || u_home.snp_log[$].cyc != first)
      fail("snoop in the first cycle after reset not accepted");
    if (u_home.srsp_log[$].held) fail("snoop after reset answered held");
    $display("first cycle after reset (%0d): loads, atomic, snoop and register read accepted", first);
    sweep();
  endtask

  task automatic test_atomic_ops();
    quiet();
    u_atomic.results.delete();
    for (int state = 0; state < 4; state++)
      for (int fn = 0; fn <= 8; fn++)
        for (int size = SIZE_WORD; size <= SIZE_DOUBLE; size++) begin
          longint x = fresh(urand(0, L1D_SETS - 1));
          bit [PA_W-1:0] addr;
          if (state != STATE_I) bring(x, 2'(state));
          addr = addr_at(x, urand(0, 63)) & ~PA_W'(nbytes(2'(size)) - 1);
          u_atomic.push(ATOM_AMO, 4'(fn), addr, 2'(size), pct(50) ? urand64() : {32'h0, rand32()});
          u_load0.push_at(cyc + 2, addr, 2'(size));
          u_load1.push_at(cyc + 4, addr & ~PA_W'(7), SIZE_DOUBLE);
          wait_idle();
        end

    // lr and sc
    begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      longint y = fresh(urand(0, L1D_SETS - 1));
      int n;
      u_atomic.push(ATOM_LR, 0, addr_at(x, 8), SIZE_DOUBLE, 0);
      u_atomic.push(ATOM_SC, 0, addr_at(x, 8), SIZE_DOUBLE, urand64());
      u_atomic.push(ATOM_SC, 0, addr_at(x, 8), SIZE_DOUBLE, urand64());
      u_atomic.push(ATOM_SC, 0, addr_at(y, 0), SIZE_WORD, urand64());
      u_atomic.push(ATOM_LR, 0, addr_at(x, 16), SIZE_WORD, 0);
      u_atomic.push(ATOM_LR, 0, addr_at(y, 16), SIZE_WORD, 0);
      u_atomic.push(ATOM_SC, 0, addr_at(x, 16), SIZE_WORD, urand64());
      wait_idle();
      n = u_atomic.results.size();
      if (u_atomic.results[n-6].sc_fail) fail("SC right after its LR failed");
      if (!u_atomic.results[n-5].sc_fail) fail("second SC succeeded");
      if (!u_atomic.results[n-4].sc_fail) fail("SC without an LR succeeded");
      if (!u_atomic.results[n-1].sc_fail) fail("SC after an LR of another line succeeded");

      // a store of this hart between LR and SC leaves the reservation
      u_atomic.push(ATOM_LR, 0, addr_at(x, 32), SIZE_DOUBLE, 0);
      wait_idle();
      store(x, 4, urand64());
      wait_idle();
      u_atomic.push(ATOM_SC, 0, addr_at(x, 32), SIZE_DOUBLE, urand64());
      wait_idle();
      if (u_atomic.results[$].sc_fail) fail("SC after a store of this hart to the line failed");

      // an eviction clears it
      u_atomic.push(ATOM_LR, 0, addr_at(x, 40), SIZE_DOUBLE, 0);
      wait_idle();
      evict(x);
      u_atomic.push(ATOM_SC, 0, addr_at(x, 40), SIZE_DOUBLE, urand64());
      wait_idle();
      if (!u_atomic.results[$].sc_fail) fail("SC after the eviction of its line succeeded");
    end
    $display("atomics: %0d answered, %0d SC failures", u_atomic.results.size(), st_sc_fail);
    sweep();
  endtask

  // a snoop of the reserved line waits for the LR hold
  task automatic test_atomic_lr_hold();
    longint x;
    int seq;
    int lr;
    int s = -1;
    quiet();
    x = fresh(urand(0, L1D_SETS - 1));
    bring(x, STATE_M);
    u_atomic.push(ATOM_LR, 0, addr_at(x, 0), SIZE_DOUBLE, 0);
    wait_idle();
    seq = u_home.hart(x, 1);
    tick(20);
    u_atomic.push(ATOM_SC, 0, addr_at(x, 0), SIZE_DOUBLE, urand64());
    wait_idle();
    if (u_atomic.results[$].sc_fail) fail("SC 20 cycles after its LR failed with LR_HOLD at 64");
    foreach (u_home.snp_log[i]) if (u_home.snp_log[i].line == x) s = u_home.snp_log[i].cyc;
    if (s < u_atomic.results[$].t_req) fail("snoop of the reserved line taken during the LR hold");
    $display("LR hold 64: snoop taken in cycle %0d, SC answered in %0d", s, u_atomic.results[$].t_rsp);

    reg_write(L1R_LR_HOLD, 32'd8);
    bring(x, STATE_M);
    u_atomic.push(ATOM_LR, 0, addr_at(x, 0), SIZE_DOUBLE, 0);
    wait_idle();
    lr = u_atomic.results[$].t_rsp;
    seq = u_home.hart(x, 1);
    wait_tx(seq);
    foreach (u_home.snp_log[i]) if (u_home.snp_log[i].line == x) s = u_home.snp_log[i].cyc;
    $display("LR hold 8: LR answered in cycle %0d, snoop taken in %0d", lr, s);
    if (s > lr + 16) fail($sformatf("snoop taken %0d cycles after the LR with LR_HOLD at 8", s - lr));
    u_atomic.push(ATOM_SC, 0, addr_at(x, 0), SIZE_DOUBLE, urand64());
    wait_idle();
    if (!u_atomic.results[$].sc_fail) fail("SC after the snoop of its line succeeded");
    sweep();
  endtask
