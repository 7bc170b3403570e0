  task automatic test_lat_load_response();
    quiet();
    for (int i = 0; i < 24; i++) pool.push_back(fresh(urand(0, L1D_SETS - 1)));
    pct_load_idle = 0;
    retry_max = 2;
    gen_loads = 1;
    tick(3000);
    gen_loads = 0;
    wait_idle();
    require(st_hits > 100 && st_misses > 10, "too few hits or misses to measure");
    $display("load response: %0d requests accepted (%0d hits, %0d misses, %0d refused), each answered two cycles later",
             st_loads, st_hits, st_misses, st_refused);
    sweep();
  endtask

  // both pipes hit every cycle on different banks
  task automatic test_bw_load_hits();
    longint lines[$];
    int n = 200;
    int start;
    int both = 0;
    quiet();
    for (int i = 0; i < 4; i++) begin
      lines.push_back(fresh((i * 5) % L1D_SETS));
      bring(lines[i], i % 2 ? STATE_E : STATE_S);
    end
    start = cyc + 2;
    for (int c = 0; c < n; c++) begin
      int bank = c % 8;
      u_load0.push_at(start + c, addr_at(lines[c % 4], 8 * bank), SIZE_DOUBLE);
      u_load1.push_at(start + c, addr_at(lines[(c + 1) % 4], 8 * ((bank + 4) % 8)), SIZE_DOUBLE);
    end
    ld_log.delete();
    ld_logging = 1;
    wait_idle();
    ld_logging = 0;
    for (int c = start; c < start + n; c++) begin
      int hits = 0;
      foreach (ld_log[i]) if (ld_log[i].cyc == c && ld_log[i].status == L1_HIT) hits++;
      if (hits == 2) both++;
    end
    $display("load bandwidth: two hits in %0d of %0d cycles", both, n);
    if (both != n) fail($sformatf("two hits a cycle on different banks in only %0d of %0d cycles", both, n));
    sweep();
  endtask

  task automatic test_lat_misses_outstanding();
    longint lines[$];
    int tags[int];
    int extra = -1;
    quiet();
    u_home.gnt_hold = 1;
    ld_log.delete();
    ld_logging = 1;
    for (int i = 0; i <= L1D_MSHRS; i++) lines.push_back(fresh(i % L1D_SETS));
    for (int i = 0; i < L1D_MSHRS; i++) load(lines[i], 8 * (i % 8), SIZE_DOUBLE, i % 2);
    tick(L1D_MSHRS + 10);
    load(lines[L1D_MSHRS], 0);
    tick(10);
    // from reset every MSHR is free, so the misses take them lowest first, pipe 0 ahead of pipe 1
    foreach (ld_log[i])
      if (i < L1D_MSHRS && ld_log[i].status == L1_MISS && ld_log[i].tag != i)
        fail($sformatf("miss %0d (cycle %0d, pipe %0d) took MSHR %0d with every lower one in use", i, ld_log[i].cyc,
                       ld_log[i].port, ld_log[i].tag));
    foreach (ld_log[i]) begin
      longint line = longint'(ld_log[i].addr >> LINE_OFF_W);
      if (line == lines[L1D_MSHRS]) begin
        if (extra < 0) extra = ld_log[i].status;
      end else if (ld_log[i].status == L1_MISS) tags[ld_log[i].tag] = 1;
      else fail($sformatf("miss of line %h with %0d MSHRs in use answered status %0d", line, tags.size(),
                          ld_log[i].status));
    end
    $display("misses outstanding: %0d with distinct tags, %0d acquires sent; the next miss answered status %0d",
             tags.size(), u_home.acq_log.size(), extra);
    if (tags.size() != L1D_MSHRS) fail($sformatf("%0d distinct tags for %0d misses", tags.size(), L1D_MSHRS));
    if (u_home.acq_log.size() != L1D_MSHRS) fail($sformatf("%0d acquires for %0d misses", u_home.acq_log.size(), L1D_MSHRS));
    if (extra != L1_MISS_NO_MSHR) fail($sformatf("a miss with every MSHR busy answered status %0d", extra));
    ld_logging = 0;
    u_home.gnt_hold = 0;
    wait_idle();
    sweep();
  endtask

  // GetS in the cycle after the response of the load that missed
  task automatic test_lat_gets();
    int worst = -100;
    quiet();
    for (int i = 0; i < 16; i++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      longint y = fresh(urand(0, L1D_SETS - 1));
      int req = -1;
      int first = -1;
      ld_log.delete();
      ld_logging = 1;
      u_load0.push_at(cyc + 1, addr_at(x, 0), SIZE_DOUBLE);
      if (i % 2) u_load1.push_at(cyc + 1, addr_at(i % 4 == 1 ? x : y, 40), SIZE_DOUBLE);
      wait_idle();
      ld_logging = 0;
      foreach (ld_log[k]) if (req < 0 && ld_log[k].status == L1_MISS) req = ld_log[k].cyc;
      foreach (u_home.acq_log[k]) if (u_home.acq_log[k].line == x) first = u_home.acq_log[k].first_valid;
      if (req < 0 || first < 0) fail("no miss or no acquire");
      if (first - (req + 2) > worst) worst = first - (req + 2);
      // a lone miss sends its GetS in N+3, a second new MSHR of the same cycle may go first
      if (first != req + 3 && !(i % 4 == 3 && first == req + 4))
        fail($sformatf("GetS of line %h first valid in cycle %0d for a miss requested in %0d", x, first, req));
    end
    $display("GetS latency: at most %0d cycles after the load response (N+3 for a lone miss)", worst);
  endtask

  // fill port no later than three cycles after a grant with a clean victim
  task automatic test_lat_fill();
    int worst_clean = 0;
    int worst_dirty = 0;
    quiet();
    for (int v = 0; v < 4; v++) begin
      int set = urand(0, L1D_SETS - 1);
      longint lines[$];
      longint y;
      int since;
      if (v > 0) fill_set(set, v == 1 ? STATE_E : v == 2 ? STATE_S : STATE_M, lines);
      for (int r = 0; r < 3; r++) begin
        y = fresh(set);
        since = cyc;
        load(y, 0);
        wait_idle();
        foreach (u_home.grant_log[i])
          if (u_home.grant_log[i].line == y && u_home.grant_log[i].grant_cyc >= since) begin
            int lat = u_home.grant_log[i].fill_cyc - u_home.grant_log[i].grant_cyc;
            if (v == 3) begin
              if (lat > worst_dirty) worst_dirty = lat;
            end else begin
              if (lat > worst_clean) worst_clean = lat;
              if (lat > 3) fail($sformatf("fill %0d cycles after a grant with a clean victim", lat));
            end
          end
        if (v == 3) bring(fresh(set), STATE_M);
      end
    end
    $display("fill latency: at most %0d cycles after a grant with a clean victim, %0d with a dirty one", worst_clean,
             worst_dirty);
    sweep();
  endtask

  // snoop response no later than four cycles after the snoop
  task automatic test_lat_snoop();
    int worst = 0;
    quiet();
    for (int state = 0; state < 4; state++)
      for (int kind = 0; kind < 2; kind++)
        for (int r = 0; r < 3; r++) begin
          longint x = fresh(urand(0, L1D_SETS - 1));
          int seq;
          int i;
          if (state != STATE_I) bring(x, 2'(state));
          seq = u_home.probe_now(x, 1'(kind));
          wait_tx(seq);
          i = srsp_of(x, 0);
          if (u_home.srsp_log[i].latency > worst) worst = u_home.srsp_log[i].latency;
          if (u_home.srsp_log[i].latency > 4)
            fail($sformatf("snoop of a line in state %0d answered %0d cycles after it was taken", state,
                           u_home.srsp_log[i].latency));
          wait_idle();
        end
    $display("snoop response: at most %0d cycles after the snoop", worst);
    sweep();
  endtask

  // two misses in one cycle: one line shares an MSHR, two lines take two
  task automatic test_two_misses();
    quiet();
    for (int i = 0; i < 8; i++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      longint y = i % 2 ? fresh(urand(0, L1D_SETS - 1)) : x;
      int tags[2] = '{-1, -1};
      ld_log.delete();
      ld_logging = 1;
      u_load0.push_at(cyc + 1, addr_at(x, 0), SIZE_DOUBLE);
      u_load1.push_at(cyc + 1, addr_at(y, 32), SIZE_DOUBLE);
      wait_idle();
      ld_logging = 0;
      foreach (ld_log[k]) if (tags[ld_log[k].port] < 0 && ld_log[k].status == L1_MISS) tags[ld_log[k].port] = ld_log[k].tag;
      if (tags[0] < 0 || tags[1] < 0 || ld_log[0].cyc != ld_log[1].cyc) fail("the two loads did not miss in one cycle");
      if (x == y && (tags[0] != tags[1] || acquires(x) != 1))
        fail($sformatf("two misses of line %h in one cycle: tags %0d and %0d, %0d acquires", x, tags[0], tags[1],
                       acquires(x)));
      if (x != y && (tags[0] == tags[1] || acquires(x) != 1 || acquires(y) != 1))
        fail($sformatf("misses of two lines in one cycle: tags %0d and %0d", tags[0], tags[1]));
    end
    $display("two misses in one cycle: one MSHR for one line, two for two lines");
    sweep();
  endtask
