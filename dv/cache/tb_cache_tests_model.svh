  // grant, GrantAck and WbAck handshakes
  typedef struct {
    int cyc;
    int id;
    bit perm;
    bit err;
  } model_grant_t;

  typedef struct {
    int cyc;
    int id;
  } model_gack_t;

  model_grant_t model_grants[$];
  model_gack_t model_gacks[$];
  int model_wbacks[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (gnt_valid && gnt_ready) model_grants.push_back('{cyc, int'(gnt_id), gnt_perm, gnt_err});
      if (gack_valid && gack_ready) model_gacks.push_back('{cyc, int'(gack_id)});
      if (wback_valid) model_wbacks.push_back(cyc);
    end
  end

  function automatic int model_grant_index(longint line, int since);
    foreach (u_home.grant_log[k])
      if (u_home.grant_log[k].grant_cyc >= since && u_home.grant_log[k].line == line)
        foreach (model_grants[g]) if (model_grants[g].cyc == u_home.grant_log[k].grant_cyc) return g;
    return -1;
  endfunction

  function automatic int model_gack_after(int g);
    foreach (model_gacks[k])
      if (model_gacks[k].cyc > model_grants[g].cyc && model_gacks[k].id == model_grants[g].id) return model_gacks[k].cyc;
    return -1;
  endfunction

  function automatic int model_snoop_of(longint line, int since);
    foreach (u_home.snp_log[k]) if (u_home.snp_log[k].cyc >= since && u_home.snp_log[k].line == line) return k;
    return -1;
  endfunction

  function automatic int model_acquire_of(longint line, int since);
    foreach (u_home.acq_log[k]) if (u_home.acq_log[k].cyc >= since && u_home.acq_log[k].line == line) return k;
    return -1;
  endfunction

  // every doubleword of a line, checked against the reference by the load ports
  task automatic model_read_line(longint line);
    for (int i = 0; i < 8; i++) load(line, 8 * i, SIZE_DOUBLE, i % 2);
    wait_idle();
  endtask

  task automatic model_wait_acquire(longint line, int earlier, int limit = 500);
    int start = cyc;
    while (acquires(line) == earlier) begin
      tick();
      if (cyc - start > limit) fail($sformatf("no acquire of line %h after %0d cycles", line, limit));
    end
  endtask

  task automatic model_evict_silently(longint line);
    int start;
    for (int k = 0; k < 4 * L1D_WAYS && held(line); k++) begin
      start = cyc;
      load(fresh(set_of(line)));
      while (!u_load0.idle()) begin
        tick();
        if (cyc - start > 2000) fail("load of a new line of the set did not complete");
      end
    end
    if (held(line)) fail($sformatf("line %h in S was never evicted", line));
  endtask

  // R18: the other hart's GetS reaches the cache only after the GrantAck of its E grant
  task automatic test_model_msg_snoop_before_gack();
    quiet();
    for (int variant = 0; variant < 2; variant++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since = cyc;
      int seq;
      int g;
      int gack;
      int s;
      int r;
      u_home.exclusive_line[x] = 1;
      u_home.gnt_hold_line[x] = 1;
      u_home.gack_hold = 1;
      load(x, 8 * urand(0, 7), SIZE_DOUBLE, variant);
      model_wait_acquire(x, 0);

      // the other hart's GetS arrives before the grant or between the grant and its GrantAck
      if (variant == 0) begin
        seq = u_home.hart(x, 0);
        tick(4);
      end
      wait_grant_ready(x);
      u_home.gnt_hold_line.delete(x);
      while (grant_of(x, since) < 0) begin
        tick();
        if (cyc - since > 1000) fail($sformatf("line %h was not granted", x));
      end
      if (variant == 1) seq = u_home.hart(x, 0);
      tick(24);
      if (model_snoop_of(x, since) >= 0)
        fail($sformatf("snoop of line %h in cycle %0d while its GrantAck is held", x,
                       u_home.snp_log[model_snoop_of(x, since)].cyc));
      u_home.gack_hold = 0;
      wait_tx(seq);
      wait_idle();
      u_home.exclusive_line.delete(x);

      g = model_grant_index(x, since);
      if (g < 0 || model_grants[g].err || model_grants[g].perm != PERM_E)
        fail($sformatf("GetS of line %h was not granted E", x));
      gack = model_gack_after(g);
      s = model_snoop_of(x, since);
      r = srsp_of(x, since);
      if (gack < 0) fail($sformatf("no GrantAck of the grant of line %h", x));
      if (s < 0 || r < 0) fail($sformatf("the other hart's GetS did not snoop line %h", x));
      if (u_home.snp_log[s].kind != SNP_TOS) fail($sformatf("snoop of line %h for a GetS is not ToS", x));
      if (u_home.snp_log[s].cyc <= gack)
        fail($sformatf("snoop of line %h in cycle %0d, its GrantAck in %0d", x, u_home.snp_log[s].cyc, gack));
      if (!u_home.srsp_log[r].held || u_home.srsp_log[r].dirty)
        fail($sformatf("ToS of line %h in E answered held %0d dirty %0d", x, u_home.srsp_log[r].held,
                       u_home.srsp_log[r].dirty));
      if (!held(x)) fail($sformatf("line %h left the cache on a ToS", x));
      $display("variant %0d: grant E in cycle %0d, GrantAck in %0d, ToS in %0d answered held and clean", variant,
               model_grants[g].cyc, gack, u_home.snp_log[s].cyc);
      model_read_line(x);
    end
    sweep();
  endtask

  // R17: a GetS while the other hart holds the line in S is granted S, and a store to it sends GetM
  task automatic test_model_msg_gets_shared();
    quiet();
    u_store.logging = 1;
    for (int round = 0; round < 3; round++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int seq;
      int g;
      int a;
      seq = u_home.hart(x, 0);
      wait_tx(seq);
      if (!other_sharer(x)) fail($sformatf("the other hart is not listed as a sharer of line %h", x));
      since = cyc;
      load(x, 8 * urand(0, 7));
      wait_idle();
      g = model_grant_index(x, since);
      if (g < 0 || model_grants[g].err || model_grants[g].perm == PERM_E)
        fail($sformatf("GetS of line %h beside a sharer was not granted S", x));
      if (!held(x)) fail($sformatf("line %h was not installed", x));
      model_read_line(x);

      since = cyc;
      store(x, urand(0, 7), urand64(), 8'(rand32()) | 8'h01);
      wait_idle();
      a = model_acquire_of(x, since);
      if (a < 0 || u_home.acq_log[a].kind != ACQ_GETM)
        fail($sformatf("store to line %h in S did not send GetM", x));
      if (u_store.xfer_log.size() == 0 || !u_store.xfer_log[$].written || u_store.xfer_log[$].cyc < u_home.acq_log[a].cyc)
        fail($sformatf("store to line %h was not written after its GetM", x));
      model_read_line(x);
      $display("round %0d: line %h granted S in cycle %0d, GetM in %0d, store written in %0d", round, x,
               model_grants[g].cyc, u_home.acq_log[a].cyc, u_store.xfer_log[$].cyc);
    end
    sweep();
  endtask

  // R20: a PutM after a ToI answered from the writeback entry is stale, and the held GetS brings the new data
  task automatic test_model_msg_stale_writeback();
    quiet();
    for (int variant = 0; variant < 2; variant++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int earlier;
      int seq;
      int r;
      int w;
      int a;
      bring(x, STATE_M);
      for (int k = 1; k < L1D_WAYS; k++) bring(fresh(set_of(x)), STATE_S);

      // PutM waits in the writeback channel
      u_home.wb_hold = 1;
      since = cyc;
      load(fresh(set_of(x)));
      while (notice_of(x, since, COH_EVICT) < 0) begin
        tick();
        if (u_load0.idle() && notice_of(x, since, COH_EVICT) < 0) load(fresh(set_of(x)));
        if (cyc - since > 3000) fail($sformatf("line %h was never evicted", x));
      end
      tick(4);

      // the miss again and the other hart's GetM, in either order
      earlier = acquires(x);
      if (variant == 0) load(x, 8 * urand(0, 7));
      seq = u_home.hart(x, 1);
      if (variant == 1) begin
        tick(2);
        load(x, 8 * urand(0, 7));
      end
      wait_tx(seq);
      r = srsp_of(x, since);
      if (r < 0) fail($sformatf("no snoop of line %h", x));
      if (u_home.srsp_log[r].kind != SNP_TOI || !u_home.srsp_log[r].held || !u_home.srsp_log[r].dirty)
        fail($sformatf("ToI of line %h in the writeback buffer (PutM) answered held %0d dirty %0d", x,
                       u_home.srsp_log[r].held, u_home.srsp_log[r].dirty));
      tick(30);
      if (acquires(x) != earlier) fail($sformatf("line %h acquired while its PutM waits in the channel", x));

      u_home.wb_hold = 0;
      wait_idle();
      w = wb_of(x, since);
      a = model_acquire_of(x, since);
      if (w < 0) fail($sformatf("no writeback of line %h", x));
      if (u_home.wb_log[w].kind != WB_PUTM || !u_home.wb_log[w].stale)
        fail($sformatf("writeback of line %h after the ToI: kind %0d stale %0d", x, u_home.wb_log[w].kind,
                       u_home.wb_log[w].stale));
      if (a < 0 || u_home.acq_log[a].kind != ACQ_GETS) fail($sformatf("no GetS of line %h after the writeback", x));
      if (u_home.acq_log[a].first_valid <= u_home.wb_log[w].cyc)
        fail($sformatf("GetS of line %h raised in cycle %0d, its PutM taken in %0d", x, u_home.acq_log[a].first_valid,
                       u_home.wb_log[w].cyc));
      if (acquires(x) != earlier + 1) fail($sformatf("line %h acquired %0d times", x, acquires(x) - earlier));
      model_read_line(x);
      $display("variant %0d: ToI of %h answered dirty from the entry, stale PutM in cycle %0d, GetS in %0d", variant,
               x, u_home.wb_log[w].cyc, u_home.acq_log[a].cyc);
    end
    sweep();
  endtask

  // R19: an error grant of a GetM for a copy that left in S is acknowledged, and the other hart's GetM gets past it
  task automatic test_model_msg_error_grant();
    quiet();
    u_store.logging = 1;
    ld_log.delete();
    ld_logging = 1;
    for (int round = 0; round < 2; round++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int seq;
      int g;
      int gack;
      int r;
      int earlier;
      int loads;
      bring(x, STATE_S);
      for (int k = 1; k < L1D_WAYS; k++) bring(fresh(set_of(x)), STATE_E);
      u_home.gnt_hold_line[x] = 1;
      u_home.err_grant_line[x] = 1;
      since = cyc;
      store(x, urand(0, 7), urand64(), 8'(rand32()) | 8'h01);
      wait_grant_ready(x);
      model_evict_silently(x);
      if (wb_of(x, since) >= 0) fail($sformatf("line %h in S was written back", x));
      u_home.gnt_hold_line.delete(x);
      wait_idle();
      g = model_grant_index(x, since);
      if (g < 0 || !model_grants[g].err) fail($sformatf("GetM of line %h did not get its error grant", x));
      gack = model_gack_after(g);
      if (gack < 0) fail($sformatf("no GrantAck of the error grant of line %h", x));
      if (u_store.xfer_log.size() == 0 || u_store.xfer_log[$].written) fail("store after the error grant was written");
      if (!l1d_err) fail("l1d_err low after the store was dropped");

      // the load of the line and the other hart's GetM, which snoops the listed sharer
      earlier = acquires(x);
      loads = ld_log.size();
      since = cyc;
      load(x, 8 * urand(0, 7));
      seq = u_home.hart(x, 1);
      wait_tx(seq);
      wait_idle();
      r = srsp_of(x, since);
      if (r < 0) fail($sformatf("the other hart's GetM did not snoop line %h, a listed sharer", x));
      if (u_home.srsp_log[r].kind != SNP_TOI || u_home.srsp_log[r].held || u_home.srsp_log[r].dirty)
        fail($sformatf("snoop of line %h after the error grant: kind %0d held %0d dirty %0d", x,
                       u_home.srsp_log[r].kind, u_home.srsp_log[r].held, u_home.srsp_log[r].dirty));
      if (ld_log.size() <= loads || ld_log[loads].status != L1_ERROR)
        fail($sformatf("load of line %h with its error record did not answer status 3", x));
      if (acquires(x) != earlier) fail($sformatf("line %h acquired while its error record stands", x));
      $display("round %0d: error grant of %h in cycle %0d, GrantAck in %0d, ToI answered not held, load status %0d",
               round, x, model_grants[g].cyc, gack, ld_log[loads].status);
    end
    ld_logging = 0;
    sweep();
  endtask

  // R16: a GetM from a listed sharer whose copy left silently is granted the whole line
  task automatic test_model_msg_grant_to_sharer();
    quiet();
    u_store.logging = 1;
    for (int round = 0; round < 2; round++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      int since;
      int g;
      int seq;
      bring(x, STATE_S);
      for (int k = 1; k < L1D_WAYS; k++) bring(fresh(set_of(x)), STATE_E);

      // a write of the other hart gives the home data that the copy never had
      if (round == 1) begin
        seq = u_home.hart(x, 1);
        wait_tx(seq);
        bring(x, STATE_S);
      end
      u_home.gnt_hold_line[x] = 1;
      since = cyc;
      store(x, urand(0, 7), urand64(), 8'(rand32()) | 8'h01);
      wait_grant_ready(x);
      model_evict_silently(x);
      if (!cache_sharer(x)) fail($sformatf("the cache is not listed as a sharer of line %h", x));
      u_home.gnt_hold_line.delete(x);
      wait_idle();
      g = model_grant_index(x, since);
      if (g < 0 || model_grants[g].err || model_grants[g].perm != PERM_E)
        fail($sformatf("GetM of line %h was not granted E", x));
      if (u_store.xfer_log.size() == 0 || !u_store.xfer_log[$].written) fail("the store was not written after the grant");
      model_read_line(x);
      $display("round %0d: GetM of %h from a listed sharer granted in cycle %0d, all eight doublewords read back", round,
               x, model_grants[g].cyc);
    end
    sweep();
  endtask

  // snoops in the first cycle after reset are answered not held at M2+1
  task automatic test_reset_snoop_first_cycle();
    quiet();
    for (int round = 0; round < 8; round++) begin
      longint x = round % 2 == 0 ? make_line(0, 0) : fresh(urand(0, L1D_SETS - 1));
      bit kind = (round / 2) % 2;
      bit busy = round >= 4;
      int first;
      int seq;
      int s;
      int r;
      if (busy) begin
        make_pool(L1D_SETS > 8 ? 16 : 6);
        pool.push_back(make_line(0, 0));
        traffic();
        tick(urand(300, 900));
        quiet();
      end else bring(x, round < 2 ? STATE_M : STATE_E);
      do_reset(urand(1, 4));
      first = cyc;
      seq = u_home.probe_now(x, kind);
      wait_tx(seq, 100);
      s = model_snoop_of(x, first);
      r = srsp_of(x, first);
      if (s < 0 || u_home.snp_log[s].cyc != first)
        fail($sformatf("snoop of line %h shown in the first cycle after reset (%0d) not taken then", x, first));
      if (r < 0 || u_home.srsp_log[r].held || u_home.srsp_log[r].dirty)
        fail($sformatf("snoop of line %h after reset answered held", x));
      if (u_home.srsp_log[r].latency > 4)
        fail($sformatf("snoop of line %h in cycle %0d answered %0d cycles later", x, first, u_home.srsp_log[r].latency));
      $display("round %0d: %s of %h in the first cycle after a reset%s, answered not held after %0d cycles", round,
               kind ? "ToI" : "ToS", x, busy ? " in traffic" : "", u_home.srsp_log[r].latency);
      wait_idle();
    end
    sweep();
  endtask

  // place a register write in the current cycle, or fail
  task automatic reg_write_now(bit [7:0] addr, bit [31:0] data, output int at);
    at = cyc;
    reg_req_valid = 1'b1;
    reg_req_write = 1'b1;
    reg_req_addr = addr;
    reg_req_wdata = data;
    @(negedge clk);
    if (!reg_req_ready) fail($sformatf("register write to offset %h not taken in cycle %0d", addr, at));
    @(posedge clk);
    #1;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
  endtask

  // a store dropped in the cycle of the write that clears STORE_DROPPED sets it again
  task automatic test_err_drop_clear_same_cycle();
    quiet();
    u_store.logging = 1;
    for (int round = 0; round < 2; round++) begin
      longint y = fresh(urand(0, L1D_SETS - 1));
      int written_at = -1;
      int dropped_at;
      bit [31:0] status;
      u_home.err_grant_line[y] = 1;
      load(y, 0);
      wait_idle();

      // the first drop sets the bit
      store(y, 1, urand64());
      wait_idle();
      reg_expect(L1R_ERR_STATUS, 32'h1, "error status after one drop");

      // the write goes with the transfer of the last payload, so no later drop can set the bit
      if (round == 1) store(y, 2, urand64());
      store(y, 7, urand64());
      for (int k = 0; k < 400 && written_at < 0; k++) begin
        tick();
        if (u_store.lane_q.size() == 1 && l1st0_valid && l1st0_ready ||
            u_store.lane_q.size() == 2 && l1st0_valid && l1st0_ready && l1st1_valid && l1st1_ready)
          reg_write_now(L1R_ERR_STATUS, 32'h1, written_at);
      end
      if (written_at < 0) fail("the store to the error line was never taken");
      wait_idle();
      dropped_at = u_store.xfer_log[$].cyc;
      if (dropped_at != written_at || u_store.xfer_log[$].written)
        fail($sformatf("register write in cycle %0d, store transferred in %0d (written %0d)", written_at, dropped_at,
                       u_store.xfer_log[$].written));
      reg_read(L1R_ERR_STATUS, status);
      $display("round %0d: ERR_STATUS write in the drop cycle %0d, then reads %h, l1d_err %0d", round, written_at,
               status, l1d_err);
      if (!status[0]) fail($sformatf("STORE_DROPPED clear after a drop in the cycle of its clearing write (%h)", status));
      if (!l1d_err) fail("l1d_err low after a drop in the cycle of the clearing write");

      // a write with no drop clears every bit
      reg_write(L1R_ERR_STATUS, 32'h3);
      tick();
      reg_expect(L1R_ERR_STATUS, 32'h0, "error status after a write without a drop");
      if (l1d_err) fail("l1d_err high after ERR_STATUS was cleared");
    end
    sweep();
  endtask
