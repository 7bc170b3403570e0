  function automatic bit atomic_test_owns(string name);
    case (name)
      "amo_functions", "lr_sc", "sc_reservation_loss", "atomic_exceptions", "amo_load_wait", "fence_acquire",
          "fence_litmus_sb", "rand_atomic_spec", "rand_atomic_local_spec", "model_fence_forward", "model_lr_load",
          "model_amo_head_flush", "model_sc_remote", "model_fence_mark", "model_drain_invalidate":
        return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit atomic_test_speculative(string name);
    return 1;
  endfunction

  // ops
  function automatic int push_lr(bit [PA_W-1:0] addr, bit [1:0] size, bit aq = 0, bit rl = 0);
    return push_atomic(KIND_LR, addr, size, urand64(), 4'(rand32()), aq, rl);
  endfunction

  function automatic int push_sc(bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] data, bit aq = 0, bit rl = 0);
    return push_atomic(KIND_SC, addr, size, data, 4'(rand32()), aq, rl);
  endfunction

  function automatic int push_amo(bit [3:0] fn, bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] data, bit aq = 0,
                                  bit rl = 0);
    return push_atomic(KIND_AMO, addr, size, data, fn, aq, rl);
  endfunction

  function automatic bit [PA_W-1:0] remote_at(int k, int offset);
    return PA_W'((remote_pool[k] <<< 6) + offset);
  endfunction

  // value of memory as the reference image holds it now
  function automatic bit [63:0] image_value(bit [PA_W-1:0] addr, bit [1:0] size);
    bit [63:0] v = 0;
    for (int i = 0; i < nbytes(size); i++) v[8*i+:8] = ref_byte(longint'(addr) + i);
    return v;
  endfunction

  function automatic int requests_at(bit [PA_W-1:0] addr, bit [1:0] kind);
    int n = 0;
    foreach (atom_log[i]) if (atom_log[i].addr == addr && atom_log[i].kind == kind) n++;
    return n;
  endfunction

  function automatic void expect_result(int s, bit [63:0] want, string what);
    if (prog[slot(s)].res !== want)
      fail($sformatf("%s: %s returned %h, expected %h", what, op_text(s), prog[slot(s)].res, want));
  endfunction

  function automatic string op_text(int s);
    return $sformatf("op %0d (%s rob %0d addr %h size %0d)", s, kind_name(s), prog[slot(s)].rob, prog[slot(s)].addr,
                     nbytes(prog[slot(s)].size));
  endfunction

  task automatic print_atomic_stats();
    $display("stats: atomic requests %0d, sc failures %0d, flushes held back at an SC or AMO %0d, acquire flush requests %0d, loads checked after an acquire %0d",
             st_atomics, st_sc_fail, st_head_deferred, st_fr[FLUSH_ACQUIRE], st_acq_checks);
  endtask

  task automatic wait_coh(int count, output int sent);
    int t0 = cyc;
    while (st_coh == count) begin
      if (cyc - t0 > 50) fail("coherence request not taken");
      tick();
    end
    sent = coh_last_cyc;
  endtask

  // every function at both sizes, with operands that tell signed from unsigned compares
  task automatic t_amo_functions();
    int amos[$];
    int loads[$];
    bit [63:0] olds[$];
    bit [63:0] operands[$];
    make_pools(4, 0);
    all_present();
    for (int size = SIZE_WORD; size <= SIZE_DOUBLE; size++) begin
      for (int fn = AMO_SWAP; fn <= AMO_MAXU; fn++) begin
        for (int k = 0; k < 3; k++) begin
          bit [1:0] sz = 2'(size);
          bit [PA_W-1:0] a = at((fn + k) % 4, 8 * (fn % 8) + (sz == SIZE_WORD ? 4 * (k % 2) : 0));
          bit [63:0] old = urand64();
          bit [63:0] operand = urand64();
          bit [63:0] top = sz == SIZE_WORD ? 64'h8000_0000 : 64'h8000_0000_0000_0000;
          if (k == 1) begin
            old = old | top;
            operand = operand & ~top;
          end else if (k == 2) begin
            old = old & ~top;
            operand = operand | top;
          end
          void'(push_store(a, sz, old));
          amos.push_back(push_amo(4'(fn), a, sz, operand, 1'(rand32()), 1'(rand32())));
          loads.push_back(push_load(a, sz, 1'(rand32())));
          hold(loads[loads.size()-1]);
          olds.push_back(old);
          operands.push_back(operand);
        end
      end
    end
    foreach (amos[i]) begin
      wait_sent(amos[i], 1000);
      let_addr(loads[i]);
    end
    wait_idle(40000);
    foreach (amos[i]) begin
      int s = amos[i];
      bit [1:0] sz = prog[slot(s)].size;
      expect_result(s, extend(olds[i], sz, 1), $sformatf("amo function %0d", amo_fn(s)));
      expect_result(loads[i], extend(amo_result(amo_fn(s), olds[i], operands[i], sz), sz, prog[slot(loads[i])].sign),
                    $sformatf("load after amo function %0d", amo_fn(s)));
    end
    print_atomic_stats();
  endtask

  task automatic t_lr_sc();
    int lr[6];
    int sc[8];
    bit [63:0] want_lr[6];
    int ld_after;
    int ld[2];
    make_pools(4, 0);
    all_present();

    // a pair succeeds, with and without aq and rl
    want_lr[0] = extend(image_value(at(0, 8), SIZE_DOUBLE), SIZE_DOUBLE, 1);
    lr[0] = push_lr(at(0, 8), SIZE_DOUBLE);
    sc[0] = push_sc(at(0, 8), SIZE_DOUBLE, urand64());
    ld[0] = push_load(at(0, 8), SIZE_DOUBLE, 0);
    want_lr[1] = extend(image_value(at(1, 4), SIZE_WORD), SIZE_WORD, 1);
    lr[1] = push_lr(at(1, 4), SIZE_WORD, 1, 0);
    sc[1] = push_sc(at(1, 4), SIZE_WORD, urand64(), 0, 1);
    ld[1] = push_load(at(1, 0), SIZE_DOUBLE, 0);

    // no reservation left after an SC
    sc[2] = push_sc(at(2, 16), SIZE_DOUBLE, urand64());
    want_lr[2] = extend(image_value(at(2, 24), SIZE_DOUBLE), SIZE_DOUBLE, 1);
    lr[2] = push_lr(at(2, 24), SIZE_DOUBLE, 1, 1);
    sc[3] = push_sc(at(2, 24), SIZE_DOUBLE, urand64());
    sc[4] = push_sc(at(2, 24), SIZE_DOUBLE, urand64());

    // an SC of another line fails and clears the reservation
    want_lr[3] = extend(image_value(at(3, 0), SIZE_WORD), SIZE_WORD, 1);
    lr[3] = push_lr(at(3, 0), SIZE_WORD);
    sc[5] = push_sc(at(0, 32), SIZE_WORD, urand64());
    sc[6] = push_sc(at(3, 0), SIZE_WORD, urand64());

    // a store of this hart to the reserved line leaves the reservation
    want_lr[4] = extend(image_value(at(3, 8), SIZE_DOUBLE), SIZE_DOUBLE, 1);
    lr[4] = push_lr(at(3, 8), SIZE_DOUBLE);
    void'(push_store(at(3, 20), SIZE_WORD, urand64()));
    sc[7] = push_sc(at(3, 8), SIZE_DOUBLE, urand64(), 1, 1);
    ld_after = push_load(at(3, 8), SIZE_DOUBLE, 0);

    // each load searches after the address of the SC before it
    hold(ld[0]);
    hold(ld[1]);
    hold(ld_after);
    wait_sent(sc[0]);
    let_addr(ld[0]);
    wait_sent(sc[1]);
    let_addr(ld[1]);
    wait_sent(sc[7], 1000);
    let_addr(ld_after);
    wait_idle();

    for (int i = 0; i < 5; i++) expect_result(lr[i], want_lr[i], "lr");
    expect_result(sc[0], 0, "sc after its lr");
    expect_result(sc[1], 0, "sc.rl after lr.aq");
    expect_result(sc[2], 1, "sc without a reservation");
    expect_result(sc[3], 0, "sc after its lr");
    expect_result(sc[4], 1, "second sc");
    expect_result(sc[5], 1, "sc of another line");
    expect_result(sc[6], 1, "sc after a failed sc");
    expect_result(sc[7], 0, "sc after a store of the same hart");
    expect_result(ld_after, prog[slot(sc[7])].data, "load after a successful sc");
    print_atomic_stats();
  endtask

  // an invalidation or eviction between LR and SC takes the reservation away
  task automatic t_sc_resv_loss();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      bit [PA_W-1:0] x = at(round, 16);
      bit [63:0] remote_value = urand64();
      int lr;
      int holder;
      int sc;
      int ld;
      int sent;
      lr = push_lr(x, SIZE_DOUBLE);
      holder = push_load(at((round + 1) % 4, 0), SIZE_DOUBLE, 0);
      sc = push_sc(x, SIZE_DOUBLE, urand64());
      ld = push_load(x, SIZE_DOUBLE, 0);
      commit_limit = holder;
      hold(ld);
      wait_retired(lr);
      wait_sent(sc);
      let_addr(ld);
      tick(3);
      if (prog[slot(sc)].done) fail("setup: sc completed while an older load was held");
      if (round == 3) begin
        remote_next = 1;
        remote_next_dw = longint'(x >> 3);
        remote_next_data = remote_value;
      end
      send_coh(round == 2 ? line_pool[(round + 1) % 4] : line_pool[round], round == 1 ? COH_EVICT : COH_INVALIDATE, sent);
      tick(2);
      commit_limit = NEVER;
      wait_idle();
      expect_result(sc, round == 2 ? 0 : 1, $sformatf("sc after %s", round == 1 ? "an eviction of its line" :
                    round == 2 ? "an invalidation of another line" : "an invalidation of its line"));
      if (round == 3) expect_result(ld, remote_value, "load after the failed sc");
      all_present();
    end
    print_atomic_stats();
  endtask

  // misaligned atomics take no L1D access, atomics of error lines and faulting addresses take their causes
  task automatic t_atomic_exceptions();
    int s;
    int taken;
    make_pools(4, 2);
    all_present();
    foreach (err_pool[i]) line_present[err_pool[i]] = 1;
    void'(push_lr(at(0, 2), SIZE_WORD));
    void'(push_load(at(0, 0), SIZE_DOUBLE, 1));
    void'(push_sc(at(1, 4), SIZE_DOUBLE, urand64()));
    void'(push_amo(AMO_ADD, at(1, 1), SIZE_WORD, urand64()));
    void'(push_amo(AMO_SWAP, at(2, 60), SIZE_DOUBLE, urand64(), 1, 1));
    void'(push_store(at(2, 0), SIZE_DOUBLE, urand64()));
    void'(push_lr(PA_W'((err_pool[0] <<< 6) + 8), SIZE_DOUBLE));
    void'(push_amo(AMO_OR, PA_W'((err_pool[0] <<< 6) + 16), SIZE_WORD, urand64()));
    void'(push_sc(PA_W'((err_pool[1] <<< 6) + 8), SIZE_DOUBLE, urand64()));
    s = push_amo(AMO_XOR, at(3, 8), SIZE_DOUBLE, urand64());
    prog[slot(s)].fault = 1;
    prog[slot(s)].cause = CAUSE_STORE_PAGE;
    s = push_lr(at(3, 16), SIZE_WORD);
    prog[slot(s)].fault = 1;
    prog[slot(s)].cause = CAUSE_LOAD_ACCESS;
    void'(push_amo(AMO_MAXU, at(3, 24), SIZE_DOUBLE, urand64()));
    void'(push_load(at(3, 24), SIZE_DOUBLE, 0));
    wait_idle();
    if (st_exc != 9) fail($sformatf("%0d exceptions taken, 9 expected", st_exc));
    taken = 0;
    foreach (atom_log[i]) begin
      if (err_line.exists(longint'(atom_log[i].addr >> 6))) begin
        taken++;
        if (!atom_log[i].err) fail("the L1D model answered an error line without an error");
      end else if (atom_log[i].addr != at(3, 24)) fail($sformatf("L1D atomic request at %h, which faults before memory", atom_log[i].addr));
    end
    if (taken != 3) fail($sformatf("%0d atomic requests to error lines, 3 expected", taken));
    if (requests_at(at(3, 24), ATOM_AMO) != 1) fail("the last AMO was not performed exactly once");
    print_atomic_stats();
  endtask

  // a younger load that overlaps an SC or AMO waits for its commit
  task automatic t_amo_load_wait();
    bit [31:0] overlap_before;
    bit [31:0] overlap_after;
    int waited = 0;
    make_pools(4, 0);
    all_present();
    reg_read(REG_CNT_REPLAY_OVERLAP, overlap_before);
    for (int round = 0; round < 4; round++) begin
      int holder;
      int ops[$];
      int loads[$];
      int last;
      holder = push_load(at((round + 1) % 4, 56), SIZE_DOUBLE, 0);
      case (round)
        0: begin
          ops.push_back(push_amo(AMO_ADD, at(0, 8), SIZE_DOUBLE, urand64()));
          loads.push_back(push_load(at(0, 8), SIZE_DOUBLE, 0));
        end
        1: begin
          ops.push_back(push_amo(AMO_SWAP, at(1, 4), SIZE_WORD, urand64(), 1, 0));
          loads.push_back(push_load(at(1, 4), SIZE_WORD, 1));
          loads.push_back(push_load(at(1, 5), SIZE_BYTE, 0));
          loads.push_back(push_load(at(1, 0), SIZE_DOUBLE, 0));
        end
        2: begin
          ops.push_back(push_lr(at(2, 16), SIZE_DOUBLE));
          ops.push_back(push_sc(at(2, 16), SIZE_DOUBLE, urand64()));
          loads.push_back(push_load(at(2, 16), SIZE_DOUBLE, 0));
          loads.push_back(push_load(at(2, 20), SIZE_HALF, 1));
        end
        default: begin
          ops.push_back(push_sc(at(3, 0), SIZE_WORD, urand64()));
          loads.push_back(push_load(at(3, 0), SIZE_WORD, 0));
        end
      endcase
      last = ops[ops.size()-1];
      commit_limit = holder;
      foreach (loads[i]) hold(loads[i]);
      wait_sent(last);
      foreach (loads[i]) let_addr(loads[i]);
      foreach (loads[i]) wait_sent(loads[i]);
      tick(12);
      foreach (loads[i])
        if (prog[slot(loads[i])].done)
          fail($sformatf("%s wrote back while the older %s was not committed", op_text(loads[i]), op_text(last)));
      commit_limit = NEVER;
      wait_idle();
      foreach (loads[i]) begin
        foreach (wb_log[k])
          if (wb_log[k].seq == loads[i] && wb_log[k].cyc >= prog[slot(loads[i])].t_addr &&
              wb_log[k].cyc <= prog[slot(last)].t_commit)
            fail($sformatf("%s wrote back in cycle %0d, the older %s committed in cycle %0d", op_text(loads[i]),
                           wb_log[k].cyc, op_text(last), prog[slot(last)].t_commit));
        waited++;
      end
    end
    reg_read(REG_CNT_REPLAY_OVERLAP, overlap_after);
    $display("amo load wait: %0d loads waited, REPLAY_OVERLAP rose by %0d", waited, overlap_after - overlap_before);
    if (overlap_after - overlap_before < 32'(waited))
      fail($sformatf("REPLAY_OVERLAP rose by %0d for %0d loads that waited for an atomic", overlap_after - overlap_before,
                     waited));
    print_atomic_stats();
  endtask

  // a younger load that performed early and was marked is flushed by every kind of acquire
  task automatic t_fence_acquire();
    string names[8] = '{"fence rw,rw", "fence r,r", "fence w,r", "fence.tso", "lr", "lr.aq", "amo.aq", "sc.aq"};
    make_pools(4, 0);
    make_remote(2);
    all_present();
    for (int round = 0; round < 8; round++) begin
      longint y = remote_pool[round % 2];
      int holder;
      int a;
      int ld;
      int v0;
      int sent;
      int f;
      int lr = -1;
      line_present[y] = 1;
      if (round == 7) lr = push_lr(at(2, 8), SIZE_DOUBLE);
      holder = push_load(at(0, 8 * round), SIZE_DOUBLE, 0);
      case (round)
        0: a = push_fence(0, 1, 1, 1, 1);
        1: a = push_fence(0, 1, 0, 1, 0);
        2: begin
          void'(push_store(at(1, 8), SIZE_DOUBLE, urand64()));
          a = push_fence(0, 0, 1, 1, 0);
        end
        3: a = push_fence(1, 0, 0, 0, 0);
        4: a = push_lr(at(2, 0), SIZE_DOUBLE);
        5: a = push_lr(at(2, 4), SIZE_WORD, 1, 0);
        6: a = push_amo(AMO_ADD, at(2, 16), SIZE_DOUBLE, urand64(), 1, 0);
        default: a = push_sc(at(2, 8), SIZE_DOUBLE, urand64(), 1, 0);
      endcase
      ld = push_load(remote_at(round % 2, 8 * round), SIZE_DOUBLE, 0);
      commit_limit = holder;
      hold(ld);
      if (takes_addr(a)) wait_sent(a);
      else wait_disp(ld);

      // the LR that reserves for the SC is an acquire op of its own
      if (lr >= 0) wait_retired(lr);
      let_addr(ld);
      wait_done(ld);
      v0 = remote_version[y];
      send_coh(y, COH_INVALIDATE, sent);
      tick(2);
      commit_limit = NEVER;
      wait_idle();
      f = fr_first(ld, sent, FLUSH_ACQUIRE);
      if (f < 0) fail($sformatf("%s: no acquire flush request for the marked load %s", names[round], op_text(ld)));
      else if (f > prog[slot(a)].t_done)
        fail($sformatf("%s: acquire flush request in cycle %0d, after the completion in cycle %0d", names[round], f,
                       prog[slot(a)].t_done));
      else $display("acquire: %s, flush request %0d cycles before the completion", names[round], prog[slot(a)].t_done - f);
      if (load_version(ld) != v0 + 1)
        fail($sformatf("%s: the load returned version %0d, the remote write made version %0d", names[round],
                       load_version(ld), v0 + 1));
    end
    tick(2);
    reg_expect(REG_CNT_FLUSH_ORDER, 8, "FLUSH_ORDER after eight acquire flush requests");
    print_atomic_stats();
  endtask

  // store buffering with fence w,r, the other hart being the coherence source: st y; fence; ld x
  task automatic t_fence_litmus();
    int iterations = 300;
    int outcome[4] = '{default: 0};
    int caught = 0;
    make_pools(2, 0);
    make_remote(4);
    all_present();
    foreach (remote_pool[i]) line_present[remote_pool[i]] = 1;
    for (int it = 0; it < iterations; it++) begin
      int k = it % 4;
      longint y = remote_pool[k];
      bit [PA_W-1:0] xa = at(it % 2, 8 * urand(0, 7));
      bit [PA_W-1:0] ya = remote_at(k, 8 * urand(0, 7));
      bit [63:0] v = urand64();
      int st;
      int ld;
      int sent;
      int count;
      int ver;
      int t0;
      bit seen_x;
      bit seen_y;
      if (v == l1_dw(longint'(xa >> 3))) v = ~v;
      pct_lane_stall = urand(0, 70);
      pct_commit_idle = urand(0, 30);
      addr_delay_max = urand(1, 6);
      data_delay_max = urand(1, 10);
      if (!mshr_pending(y)) line_present[y] = pct(80);
      t0 = cyc;
      st = push_store(xa, SIZE_DOUBLE, v);
      void'(push_fence(0, 0, 1, 1, 0));
      ld = push_load(ya, SIZE_DOUBLE, 0);
      wait_disp(ld);
      tick(urand(0, 24));
      count = st_coh;
      coh_next_line = y;
      coh_next_kind = COH_INVALIDATE;
      wait_coh(count, sent);

      // the other hart's load, after its own store and fence
      seen_x = l1_dw(longint'(xa >> 3)) == v;
      ver = remote_version[y];
      wait_retired(ld);
      seen_y = load_version(ld) >= ver;
      outcome[{seen_x, seen_y}]++;
      if (!seen_x && fr_first(ld, t0, FLUSH_ACQUIRE) >= 0) caught++;
      if (!seen_x && !seen_y)
        fail($sformatf("litmus iteration %0d: both harts read the old value (store in cycle %0d of the drain, remote write in cycle %0d, load version %0d)",
                       it, prog[slot(st)].t_drain[0], sent, load_version(ld)));
    end
    wait_idle();
    $display("litmus: %0d iterations of store buffering with fence w,r, outcomes (x seen, y seen): 00 %0d, 01 %0d, 10 %0d, 11 %0d, %0d loads flushed by the fence while the other hart read the old x",
             iterations, outcome[0], outcome[1], outcome[2], outcome[3], caught);
    if (caught == 0) fail("no iteration had the other hart read the old x while the load was flushed by the fence");
    print_atomic_stats();
  endtask

  task automatic t_rand_atomic(bit remote);
    noisy();
    make_pools(urand(3, 8), 2);
    add_page_pair();
    if (remote) make_remote(2);
    presence_random();
    next_pos = urand(0, 511);
    pct_late_store = 25;
    pct_remote_load = remote ? 15 : 0;
    pct_misaligned = 10;
    pml_cross = 8;
    pml_fault = 6;
    pml_error_load = 10;
    pml_flush = 8;
    pml_coh = 20;
    pct_atomic = 8;
    run_random(2500);
    print_atomic_stats();
    if (st_atomics < 50) fail($sformatf("only %0d atomic requests", st_atomics));
  endtask

  // store, fence rw,rw and a forwarded load of one address, the other hart's write after the drain
  task automatic t_model_fence_forward();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      bit [PA_W-1:0] xa = at(round, 16);
      bit [63:0] remote_value = urand64();
      int st;
      int holder;
      int ld;
      int sent;
      line_present[line_pool[round]] = round == 0;
      st = push_store(xa, SIZE_DOUBLE, urand64());
      holder = push_load(at(2 + round, 0), SIZE_DOUBLE, 0);
      void'(push_fence(0, 1, 1, 1, 1));
      ld = push_load(xa, SIZE_DOUBLE, 0);
      commit_limit = holder;
      hold(ld);
      wait_sent(st);
      tick();
      let_addr(ld);
      wait_done(ld);
      if (prog[slot(ld)].res != prog[slot(st)].data) fail("setup: the load did not forward from the store");
      wait_retired(st);
      wait_drained();
      tick();
      remote_next = 1;
      remote_next_dw = longint'(xa >> 3);
      remote_next_data = remote_value;
      send_coh(line_pool[round], COH_INVALIDATE, sent);
      tick(2);
      commit_limit = NEVER;
      wait_idle();
      if (fr_first(ld, sent, FLUSH_ACQUIRE) < 0) fail($sformatf("no acquire flush request for %s", op_text(ld)));
      expect_result(ld, remote_value, "forwarded load after the fence");
    end
    print_atomic_stats();
  endtask

  // lr x; ld x; ld x; sc x with the other hart's write of x while the LR waits for the head
  task automatic t_model_lr_load();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      bit [1:0] size = round == 0 ? SIZE_DOUBLE : SIZE_WORD;
      bit [PA_W-1:0] xa = at(round, 8);
      bit [63:0] remote_value = urand64();
      int holder;
      int lr;
      int l1;
      int l2;
      int sc;
      int sent;
      int f;
      holder = push_load(at(2 + round, 0), SIZE_DOUBLE, 0);
      lr = push_lr(xa, size);
      l1 = push_load(xa, size, 1);
      l2 = push_load(xa, size, 0);
      sc = push_sc(xa, size, urand64());
      commit_limit = holder;
      wait_done(l1);
      wait_done(l2);
      remote_next = 1;
      remote_next_dw = longint'(xa >> 3);
      remote_next_data = remote_value;
      send_coh(line_pool[round], COH_INVALIDATE, sent);
      tick(2);
      commit_limit = NEVER;
      wait_idle();
      f = fr_first(l1, sent, FLUSH_ACQUIRE);
      if (f < 0) fail($sformatf("no acquire flush request for %s after the lr", op_text(l1)));
      else if (f > prog[slot(lr)].t_done)
        fail($sformatf("acquire flush request in cycle %0d, the lr completed in cycle %0d", f, prog[slot(lr)].t_done));
      expect_result(lr, extend(remote_value, size, 1), "lr after the remote write");
      expect_result(l1, extend(remote_value, size, 1), "first load after the lr");
      expect_result(l2, extend(remote_value, size, 0), "second load after the lr");
      expect_result(sc, 0, "sc after the lr");
    end
    print_atomic_stats();
  endtask

  // the ROB wants to flush at an amo.aq that sits at its head, and must wait until the AMO commits
  task automatic t_model_amo_head_flush();
    bit [PA_W-1:0] xa;
    bit [63:0] old;
    bit [63:0] operand = urand64();
    int amo;
    int l1;
    int l2;
    make_pools(4, 0);
    all_present();
    xa = at(0, 8);
    old = image_value(xa, SIZE_DOUBLE);
    amo = push_amo(AMO_ADD, xa, SIZE_DOUBLE, operand, 1, 0);
    l1 = push_load(at(1, 0), SIZE_DOUBLE, 0);
    l2 = push_load(xa, SIZE_DOUBLE, 1);
    void'(push_store(at(2, 0), SIZE_DOUBLE, urand64()));
    commit_limit = amo;
    hold(l2);
    wait_sent(amo);
    let_addr(l2);
    flush_at = amo;
    flush_drop = 0;
    wait_done(amo);
    tick(10);
    if (flush_at != amo || st_head_deferred == 0) fail("setup: the flush at the AMO was not held back");
    commit_limit = l1;
    wait_retired(amo);
    flush_at = l1;
    tick(2);
    if (flush_at >= 0) fail("setup: no flush at the load after the AMO");
    commit_limit = NEVER;
    wait_idle();
    if (requests_at(xa, ATOM_AMO) != 1)
      fail($sformatf("the AMO was sent to the L1D %0d times", requests_at(xa, ATOM_AMO)));
    expect_result(amo, old, "amo.aq at the head");
    expect_result(l2, amo_result(AMO_ADD, old, operand, SIZE_DOUBLE), "load after the amo.aq");
    $display("head flush: held back for %0d cycles while the AMO was at the head", st_head_deferred);
    print_atomic_stats();
  endtask

  // the other hart writes the reserved line around the cycle in which the L1D takes the SC
  task automatic t_model_sc_remote();
    int offsets[8] = '{-2, -1, 0, 1, 2, 0, 0, 0};
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 8; round++) begin
      int d = offsets[round];
      bit [PA_W-1:0] xa = at(round % 4, 8 * (round % 8));
      bit [63:0] remote_value = urand64();
      int lr;
      int holder;
      int sc;
      int ld;
      int count;
      int sent;
      int t0;
      atom_rec_t r;
      atom_exec_max = round < 5 ? 0 : 3;
      lr = push_lr(xa, SIZE_DOUBLE);
      holder = push_load(at((round + 1) % 4, 0), SIZE_DOUBLE, 0);
      sc = push_sc(xa, SIZE_DOUBLE, urand64());
      ld = push_load(xa, SIZE_DOUBLE, 0);
      commit_limit = holder;
      hold(ld);
      wait_retired(lr);
      wait_sent(sc);
      let_addr(ld);
      pct_atomic_stall = 100;
      commit_limit = NEVER;
      t0 = cyc;
      while (!(l1at_req_valid && l1at_req_kind == ATOM_SC)) begin
        if (cyc - t0 > 200) fail("setup: no SC request on the atomic port");
        tick();
      end
      remote_next = 1;
      remote_next_dw = longint'(xa >> 3);
      remote_next_data = remote_value;
      count = st_coh;
      if (d <= 0) begin
        coh_next_line = line_pool[round % 4];
        coh_next_kind = COH_INVALIDATE;
        tick(-d);
        pct_atomic_stall = 0;
      end else begin
        pct_atomic_stall = 0;
        tick(d);
        coh_next_line = line_pool[round % 4];
        coh_next_kind = COH_INVALIDATE;
      end
      wait_coh(count, sent);
      wait_idle();
      r = atom_log[atom_log.size()-1];
      if (r.kind != ATOM_SC) fail("setup: the last atomic request is not the SC");
      if (sent - r.cyc != d)
        fail($sformatf("setup: remote write in cycle %0d, SC taken in cycle %0d, %0d planned", sent, r.cyc, d));
      expect_result(sc, sent < r.t_exec ? 1 : 0, $sformatf("sc performed in cycle %0d, remote write in cycle %0d", r.t_exec, sent));
      expect_result(ld, remote_value, "load after the sc");
      $display("sc remote: remote write %0d cycles after the SC was taken, SC performed %0d cycles after, %s", d,
               r.t_exec - r.cyc, prog[slot(sc)].res == 0 ? "success" : "failure");
      all_present();
    end
    atom_exec_max = 2;
    print_atomic_stats();
  endtask

  // one invalidation d cycles after the holder may commit, placed against the fence completion C
  task automatic fence_mark_round(int d, output int offset);
    longint y = remote_pool[0];
    int holder;
    int fence;
    int ld;
    int count;
    int sent;
    int done;
    int f;
    int v0;
    bit flushed;
    line_present[y] = 1;
    holder = push_load(at(d % 4, 8 * (d % 8)), SIZE_DOUBLE, 0);
    fence = push_fence(0, 1, 0, 1, 0);
    ld = push_load(remote_at(0, 8 * (d % 8)), SIZE_DOUBLE, 0);
    commit_limit = holder;
    wait_done(ld);
    tick(2);
    v0 = remote_version[y];
    commit_limit = NEVER;
    tick(d);
    count = st_coh;
    coh_next_line = y;
    coh_next_kind = COH_INVALIDATE;
    wait_coh(count, sent);
    wait_idle();
    done = prog[slot(fence)].t_done;
    f = fr_first(ld, sent, FLUSH_ACQUIRE);
    flushed = f >= 0 && f <= done;
    offset = sent - done;
    $display("fence mark: invalidation in cycle C%0d of the fence completion C, %s", offset,
             flushed ? "flush request by C" : "no flush request by C");
    if (sent <= done - 3 && !flushed)
      fail($sformatf("invalidation in cycle %0d, before the fence's check, and no acquire flush request by its completion in cycle %0d",
                     sent, done));
    if (sent <= done - 3 && load_version(ld) != v0 + 1) fail("the load after the fence returned the old version");
  endtask

  // The fence completes a varying number of cycles after the holder's commit, so the short delays are
  // tried again until both cycles next to the check have been met.
  task automatic t_model_fence_mark();
    int seen[int];
    int offset;
    int retries = 0;
    make_pools(4, 0);
    make_remote(1);
    all_present();
    for (int d = 0; d < 14; d++) begin
      fence_mark_round(d, offset);
      seen[offset] = 1;
    end
    while ((!seen.exists(-3) || !seen.exists(-2)) && retries < 48) begin
      fence_mark_round(retries % 8, offset);
      seen[offset] = 1;
      retries++;
    end
    $display("fence mark: %0d rounds repeated to reach C-3 and C-2", retries);
    if (!seen.exists(-3) || !seen.exists(-2))
      fail("the sweep never placed the invalidation three cycles or two cycles before the fence completion");
    print_atomic_stats();
  endtask

  // a drain and the other hart's write of one line in one cycle, then the fence
  task automatic t_model_drain_invalidate();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      bit [PA_W-1:0] xa = at(round, 24);
      bit [63:0] remote_value = urand64();
      int st;
      int ld;
      int count;
      int sent;
      st = push_store(xa, SIZE_DOUBLE, urand64());
      void'(push_fence(0, 1, 1, 1, 1));
      ld = push_load(xa, SIZE_DOUBLE, 0);
      lane_hold = 1;
      hold(ld);
      commit_limit = round == 0 ? st : NEVER;
      wait_sent(st);
      if (round == 1) begin
        wait_retired(st);
        tick(2);
      end
      tick();
      let_addr(ld);
      wait_done(ld);
      if (prog[slot(ld)].res != prog[slot(st)].data)
        fail($sformatf("setup: the load did not forward from the store %s", round == 0 ? "queue" : "buffer"));
      commit_limit = NEVER;
      wait_retired(st);
      tick(3);
      remote_next = 1;
      remote_next_dw = longint'(xa >> 3);
      remote_next_data = remote_value;
      count = st_coh;
      coh_next_line = line_pool[round];
      coh_next_kind = COH_INVALIDATE;
      lane_hold = 0;
      wait_coh(count, sent);
      wait_idle();
      if (prog[slot(st)].t_drain[0] != sent)
        fail($sformatf("setup: drain in cycle %0d, invalidation in cycle %0d", prog[slot(st)].t_drain[0], sent));
      if (fr_first(ld, sent, FLUSH_ACQUIRE) < 0) fail($sformatf("no acquire flush request for %s", op_text(ld)));
      expect_result(ld, remote_value, "load after the drain, the remote write and the fence");
    end
    print_atomic_stats();
  endtask

  task automatic run_atomic_test(string name);
    case (name)
      "amo_functions": t_amo_functions();
      "lr_sc": t_lr_sc();
      "sc_reservation_loss": t_sc_resv_loss();
      "atomic_exceptions": t_atomic_exceptions();
      "amo_load_wait": t_amo_load_wait();
      "fence_acquire": t_fence_acquire();
      "fence_litmus_sb": t_fence_litmus();
      "rand_atomic_spec": t_rand_atomic(1);
      "rand_atomic_local_spec": t_rand_atomic(0);
      "model_fence_forward": t_model_fence_forward();
      "model_lr_load": t_model_lr_load();
      "model_amo_head_flush": t_model_amo_head_flush();
      "model_sc_remote": t_model_sc_remote();
      "model_fence_mark": t_model_fence_mark();
      "model_drain_invalidate": t_model_drain_invalidate();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
