  function automatic string offset(int d);
    return d < 0 ? $sformatf("-%0d", -d) : $sformatf("+%0d", d);
  endfunction

  task automatic test_smoke();
    quiet();
    for (int i = 0; i < 12; i++) pool.push_back(fresh(urand(0, L1D_SETS - 1)));
    gen_loads = 1;
    gen_stores = 1;
    tick(400);
    sweep();
    require(st_hits > 0 && st_stores > 0, "smoke: no hit or no store transfer");
  endtask

  // loads of a line in every cycle around its grant: one acquire, and every miss names that acquire's MSHR
  task automatic l1_case(string name, bit [1:0] victim_state, bit shared, bit getm);
    int set = urand(0, L1D_SETS - 1);
    longint lines[$];
    longint x;
    int p;
    int g;
    int tag = -1;
    string row = "";
    if (victim_state != STATE_I) fill_set(set, victim_state, lines);
    x = fresh(set);
    if (shared) u_home.share_line[x] = 1;
    u_home.gnt_hold_line[x] = 1;
    if (getm) store(x, 0, urand64());
    else load(x, 0);
    wait_grant_ready(x);
    ld_log.delete();
    ld_logging = 1;
    p = cyc + 3;
    for (int k = -2; k <= 7; k++) begin
      u_load0.push_at(p + k, addr_at(x, 8 * ((k + 8) % 4)), SIZE_DOUBLE);
      u_load1.push_at(p + k, addr_at(x, 32 + 8 * ((k + 8) % 4)), SIZE_DOUBLE);
    end
    while (cyc < p) tick();
    u_home.gnt_hold_line.delete(x);
    wait_idle();
    ld_logging = 0;
    u_home.share_line.delete(x);
    g = grant_of(x, p - 1);
    foreach (u_home.acq_log[i]) if (u_home.acq_log[i].line == x) tag = u_home.acq_log[i].id;
    if (acquires(x) != 1) fail($sformatf("%s: line %h was acquired %0d times", name, x, acquires(x)));
    if (g < 0) fail($sformatf("%s: no grant of line %h", name, x));
    foreach (ld_log[i])
      if (longint'(ld_log[i].addr >> LINE_OFF_W) == x && ld_log[i].status == L1_MISS && ld_log[i].tag != tag)
        fail($sformatf("%s: load of cycle %0d missed with tag %0d, the acquire of the line has id %0d", name,
                       ld_log[i].cyc, ld_log[i].tag, tag));
    for (int c = g - 1; c <= g + 5; c++) begin
      string entry = "refused";
      string stage = c == g ? "MA" : c == g + 1 ? "M0" : c == g + 2 ? "M1" : c == g + 3 ? "M2" : c == g + 4 ? "M2+1" :
          $sformatf("G%s%0d", c < g ? "-" : "+", c < g ? g - c : c - g);
      foreach (ld_log[i])
        if (ld_log[i].cyc == c && longint'(ld_log[i].addr >> LINE_OFF_W) == x)
          entry = ld_log[i].status == L1_HIT ? "hit" : ld_log[i].status == L1_MISS ? $sformatf("miss %0d", ld_log[i].tag) :
              $sformatf("status %0d", ld_log[i].status);
      row = {row, $sformatf(" %s:%s", stage, entry)};
    end
    $display("%s: one acquire (id %0d), grant in %0d;%s", name, tag, g, row);
  endtask

  task automatic test_l1_fill_window();
    quiet();
    l1_case("GetS granted E, invalid victim", STATE_I, 0, 0);
    l1_case("GetS granted S, invalid victim", STATE_I, 1, 0);
    l1_case("GetS, clean victim in E", STATE_E, 0, 0);
    l1_case("GetS, victim in S", STATE_S, 0, 0);
    l1_case("GetS, dirty victim", STATE_M, 0, 0);
    l1_case("GetM of a store, dirty victim", STATE_M, 0, 1);
    sweep();
  endtask

  // a store to the victim's set presented in each cycle around the grant that evicts it
  task automatic test_l2_grant_store();
    quiet();
    u_store.logging = 1;
    for (int k = -3; k <= 5; k++) begin
      int set = urand(0, L1D_SETS - 1);
      longint lines[$];
      longint y;
      longint victim = -1;
      int p;
      int g;
      int t = -1;
      fill_set(set, STATE_E, lines);
      y = fresh(set);
      u_home.gnt_hold_line[y] = 1;
      load(y, 0);
      wait_grant_ready(y);
      u_store.xfer_log.delete();
      p = cyc + 4;
      while (cyc <= p + 6) begin
        if (cyc == p + k) foreach (lines[w]) store(lines[w], urand(0, 7), urand64(), 8'(rand32()) | 8'h10);
        if (cyc == p) u_home.gnt_hold_line.delete(y);
        tick();
      end
      wait_idle();
      g = grant_of(y, p - 1);
      foreach (lines[w]) if (notice_of(lines[w], p - 1, COH_EVICT) >= 0) victim = lines[w];
      foreach (u_store.xfer_log[i])
        if (victim >= 0 && longint'(u_store.xfer_log[i].dw >> DW_IN_LINE_W) == victim && t < 0)
          t = u_store.xfer_log[i].cyc;
      $display("store presented at G%s, grant in %0d, victim %h (first filled way %0s), its store transferred at G%s",
               offset(p + k - g), g, victim, victim == lines[0] ? "yes" : "no", offset(t - g));
      if (victim < 0) fail($sformatf("grant of line %h evicted no line of the full set %0d", y, set));
    end
    sweep();
  endtask

  // a store to a line in E or M presented in each cycle around a snoop of that line
  task automatic test_l2_snoop_store();
    quiet();
    u_store.logging = 1;
    for (int kind = 0; kind < 2; kind++)
      for (int k = -3; k <= 5; k++) begin
        longint v = fresh(urand(0, L1D_SETS - 1));
        int p;
        int s = -1;
        int t = -1;
        int r;
        bring(v, k % 2 == 0 ? STATE_E : STATE_M);
        u_store.xfer_log.delete();
        p = cyc + 4;
        while (cyc <= p + 6) begin
          if (cyc == p + k) store(v, urand(0, 7), urand64(), 8'(rand32()) | 8'h01);
          if (cyc == p) void'(u_home.probe_now(v, 1'(kind)));
          tick();
        end
        wait_idle();
        foreach (u_home.snp_log[i]) if (u_home.snp_log[i].line == v && u_home.snp_log[i].cyc >= p && s < 0) s = u_home.snp_log[i].cyc;
        foreach (u_store.xfer_log[i]) if (t < 0) t = u_store.xfer_log[i].cyc;
        r = srsp_of(v, p);
        if (s < 0 || r < 0) fail($sformatf("snoop of line %h was not answered", v));
        $display("%s, store presented at S%s, transferred at S%s, response held %0d dirty %0d", kind ? "ToI" : "ToS",
                 offset(p + k - s), offset(t - s), u_home.srsp_log[r].held, u_home.srsp_log[r].dirty);
      end
    sweep();
  endtask

  // a line in S with its GetM outstanding is evicted by the grant of another line, then the GetM is served
  task automatic test_l3_silent_evict();
    int set;
    longint x;
    int since;
    int g;
    quiet();
    u_store.logging = 1;
    set = urand(0, L1D_SETS - 1);
    x = fresh(set);
    bring(x, STATE_S);
    for (int w = 1; w < L1D_WAYS; w++) bring(fresh(set), STATE_E);
    u_home.gnt_hold_line[x] = 1;
    store(x, 3, urand64());
    wait_grant_ready(x);
    since = cyc;
    for (int k = 0; k < 4 * L1D_WAYS && held(x); k++) begin
      int start = cyc;
      load(fresh(set));
      while (!u_load0.idle()) begin
        tick();
        if (cyc - start > 2000) fail("load of a new line of the set did not complete");
      end
    end
    if (notice_of(x, since, COH_EVICT) < 0) fail($sformatf("line %h in S was never evicted", x));
    if (wb_of(x, since) >= 0) fail($sformatf("line %h in S was written back when it was evicted", x));
    $display("line %h in S evicted silently in cycle %0d with its GetM outstanding; directory sharer %0d",
             x, notice_of(x, since, COH_EVICT), cache_sharer(x));
    u_home.gnt_hold_line.delete(x);
    wait_idle();
    g = grant_of(x, since);
    if (g < 0) fail("the GetM was not granted");
    if (u_store.xfer_log.size() == 0 || !u_store.xfer_log[$].written)
      fail("the store was not written after the GetM was served");
    $display("GetM served in cycle %0d, store transferred in cycle %0d", g, u_store.xfer_log[$].cyc);
    sweep();
  endtask

  // stores to lines held exclusively: one doubleword a cycle
  task automatic test_l5_store_bandwidth();
    longint lines[$];
    int n = 256;
    int span;
    quiet();
    for (int i = 0; i < 4; i++) begin
      lines.push_back(fresh((i * 3) % L1D_SETS));
      bring(lines[i], STATE_M);
    end
    u_store.first_transfer = -1;
    u_store.transfers = 0;
    u_store.two_lane = 0;
    for (int i = 0; i < n; i++) store(lines[(i / 8) % 4], i % 8, urand64(), i % 5 == 0 ? 8'h0f : 8'hff);
    wait_idle();
    span = u_store.last_transfer - u_store.first_transfer + 1;
    $display("store lanes: %0d doublewords in %0d cycles, %0d cycles with two transfers", u_store.transfers, span,
             u_store.two_lane);
    if (u_store.transfers != n) fail($sformatf("%0d of %0d doublewords transferred", u_store.transfers, n));
    if (span > n + 4) fail($sformatf("store lanes took %0d cycles for %0d doublewords to exclusive lines", span, n));
    sweep();
  endtask
