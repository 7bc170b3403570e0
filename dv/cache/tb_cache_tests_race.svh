  // a line in S that the cache dropped silently, so the directory still lists it as a sharer
  task automatic silent_sharer(output longint x);
    x = fresh(urand(0, L1D_SETS - 1));
    bring(x, STATE_S);
    for (int w = 1; w < L1D_WAYS; w++) bring(fresh(set_of(x)), STATE_E);
    evict(x);
    if (!cache_sharer(x)) fail($sformatf("directory no longer lists the cache as a sharer of %h", x));
  endtask

  // a snoop meets an acquire of the same line, with no copy in the cache: not held
  task automatic test_race_snoop_acquire();
    quiet();
    for (int variant = 0; variant < 2; variant++) begin
      longint x;
      int seq;
      int since;
      int r;
      silent_sharer(x);
      since = cyc;
      if (variant == 0) begin
        // the GetS waits in the cache while the snoop is answered
        u_home.acq_hold = 1;
        load(x, 8);
        tick(6);
        seq = u_home.hart(x, 1);
        wait_tx(seq);
        u_home.acq_hold = 0;
      end else begin
        // the GetS reaches the home behind the other hart's write
        u_home.hart_delay_max = 12;
        seq = u_home.hart(x, 1);
        tick(2);
        load(x, 8);
        wait_tx(seq);
        u_home.hart_delay_max = 0;
      end
      wait_idle();
      r = srsp_of(x, since);
      if (r < 0) fail($sformatf("no snoop of line %h", x));
      if (u_home.srsp_log[r].held || u_home.srsp_log[r].dirty)
        fail($sformatf("snoop of line %h with its GetS outstanding answered held %0d dirty %0d", x,
                       u_home.srsp_log[r].held, u_home.srsp_log[r].dirty));
      if (acquires(x) < 2) fail($sformatf("line %h was not acquired again", x));
      $display("variant %0d: snoop of %h with the GetS outstanding answered not held", variant, x);
    end
    sweep();
  endtask

  // a line in S with a GetM outstanding is snooped: the copy goes, the grant brings the other hart's data
  task automatic test_race_snoop_s_getm();
    quiet();
    u_store.logging = 1;
    for (int variant = 0; variant < 2; variant++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int seq;
      int since;
      int r;
      bring(x, STATE_S);
      since = cyc;
      if (variant == 0) begin
        u_home.acq_hold = 1;
        store(x, 2, urand64(), 8'h3c);
        tick(6);
        seq = u_home.hart(x, 1);
        wait_tx(seq);
        u_home.acq_hold = 0;
      end else begin
        u_home.hart_delay_max = 12;
        seq = u_home.hart(x, 1);
        tick(2);
        store(x, 2, urand64(), 8'h3c);
        wait_tx(seq);
        u_home.hart_delay_max = 0;
      end
      wait_idle();
      r = srsp_of(x, since);
      if (r < 0) fail($sformatf("no snoop of line %h", x));
      if (!u_home.srsp_log[r].held || u_home.srsp_log[r].dirty)
        fail($sformatf("snoop of line %h in S with a GetM outstanding answered held %0d dirty %0d", x,
                       u_home.srsp_log[r].held, u_home.srsp_log[r].dirty));
      if (notice_of(x, since, COH_INVALIDATE) < 0) fail($sformatf("no invalidation notice for line %h", x));
      if (u_store.xfer_log.size() == 0 || !u_store.xfer_log[$].written) fail("the store was not written");
      $display("variant %0d: line %h in S invalidated with its GetM outstanding, store written in cycle %0d", variant,
               x, u_store.xfer_log[$].cyc);
    end
    sweep();
  endtask

  // snoops of a line that sits in the writeback buffer, which the home has not taken yet
  task automatic test_race_snoop_writeback();
    quiet();
    for (int variant = 0; variant < 4; variant++) begin
      bit dirty = variant % 2 == 0;
      bit kind = variant / 2;
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int r;
      int seq;
      bring(x, dirty ? STATE_M : STATE_E);
      for (int w = 1; w < L1D_WAYS; w++) bring(fresh(set_of(x)), STATE_S);
      u_home.wb_hold = 1;
      since = cyc;
      load(fresh(set_of(x)));
      while (notice_of(x, since, COH_EVICT) < 0) begin
        tick();
        if (u_load0.idle() && notice_of(x, since, COH_EVICT) < 0) load(fresh(set_of(x)));
        if (cyc - since > 3000) fail($sformatf("line %h was never evicted", x));
      end
      tick(4);
      seq = u_home.probe_now(x, kind);
      wait_tx(seq);
      r = srsp_of(x, since);
      if (!u_home.srsp_log[r].held || u_home.srsp_log[r].dirty != dirty)
        fail($sformatf("%s of line %h in the writeback buffer (%s) answered held %0d dirty %0d", kind ? "ToI" : "ToS",
                       x, dirty ? "PutM" : "PutE", u_home.srsp_log[r].held, u_home.srsp_log[r].dirty));
      seq = u_home.probe_now(x, SNP_TOI);
      wait_tx(seq);
      r = srsp_of(x, u_home.srsp_log[r].cyc + 1);
      $display("%s of %s entry: held 1 dirty %0d, a second ToI answered held %0d dirty %0d", kind ? "ToI" : "ToS",
               dirty ? "PutM" : "PutE", dirty, u_home.srsp_log[r].held, u_home.srsp_log[r].dirty);
      if (!u_home.srsp_log[r].held || u_home.srsp_log[r].dirty != dirty)
        fail($sformatf("second snoop of line %h, whose writeback entry waits for its WbAck, not answered from the entry", x));
      u_home.wb_hold = 0;
      wait_idle();
      r = wb_of(x, since);
      if (r < 0) fail($sformatf("no writeback of line %h", x));
      if (!u_home.wb_log[r].stale) fail($sformatf("writeback of line %h after the snoop was not stale", x));
    end
    sweep();
  endtask

  // an acquire of a line whose writeback is not acknowledged waits for the WbAck
  task automatic test_race_acquire_writeback();
    quiet();
    for (int variant = 0; variant < 3; variant++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int earlier;
      bring(x, variant == 1 ? STATE_E : STATE_M);
      for (int w = 1; w < L1D_WAYS; w++) bring(fresh(set_of(x)), STATE_S);
      u_home.wback_hold = 1;
      since = cyc;
      load(fresh(set_of(x)));
      while (wb_of(x, since) < 0) begin
        tick();
        if (u_load0.idle() && wb_of(x, since) < 0) load(fresh(set_of(x)));
        if (cyc - since > 3000) fail($sformatf("line %h was never written back", x));
      end
      earlier = acquires(x);
      if (variant == 2) store(x, 5, urand64());
      else load(x, 16);
      tick(40);
      if (acquires(x) != earlier) fail($sformatf("line %h acquired earlier its WbAck", x));
      u_home.wback_hold = 0;
      wait_idle();
      if (acquires(x) != earlier + 1) fail($sformatf("line %h acquired %0d times after its WbAck", x, acquires(x) - earlier));
      $display("variant %0d: acquire of %h held until its WbAck", variant, x);
    end
    sweep();
  endtask

  // a grant and its fill against loads and store lanes of its set in every stage
  task automatic test_race_grant_stages();
    quiet();
    for (int k = -2; k <= 6; k++) begin
      int set = urand(0, L1D_SETS - 1);
      longint lines[$];
      longint y;
      int p;
      fill_set(set, k % 2 == 0 ? STATE_M : STATE_E, lines);
      y = fresh(set);
      u_home.gnt_hold_line[y] = 1;
      load(y, 0);
      wait_grant_ready(y);
      p = cyc + 4;
      for (int c = p - 2; c <= p + 8; c++) begin
        u_load0.push_at(c, addr_at(lines[urand(0, L1D_WAYS - 1)], 8 * urand(0, 3)), 2'(urand(0, 3)));
        u_load1.push_at(c, addr_at(lines[urand(0, L1D_WAYS - 1)], 32 + 8 * urand(0, 3)), 2'(urand(0, 3)));
      end
      while (cyc <= p + 8) begin
        if (cyc == p + k) for (int w = 0; w < L1D_WAYS; w++) store(lines[w], urand(0, 7), urand64(), 8'(rand32()) | 8'h80);
        if (cyc == p) u_home.gnt_hold_line.delete(y);
        tick();
      end
      wait_idle();
    end
    sweep();
  endtask

  // a line in S leaves silently, and the home still lists the cache as a sharer
  task automatic test_race_silent_evict_s();
    longint x;
    int since;
    int r;
    int seq;
    quiet();
    silent_sharer(x);
    if (wb_of(x, 0) >= 0) fail($sformatf("line %h in S was written back", x));
    since = cyc;
    seq = u_home.hart(x, 1);
    wait_tx(seq);
    r = srsp_of(x, since);
    if (r < 0 || u_home.srsp_log[r].held) fail($sformatf("snoop of line %h evicted in S was not answered not held", x));
    silent_sharer(x);
    load(x, 24);
    wait_idle();
    if (!held(x)) fail($sformatf("GetS of line %h from a listed sharer was not served", x));
    $display("line %h: snoop after the silent eviction answered not held, GetS from a listed sharer served", x);
    sweep();
  endtask
