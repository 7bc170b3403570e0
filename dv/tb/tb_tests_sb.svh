  function automatic bit sb_test_owns(string name);
    case (name)
      "flush_crossing_source", "flush_cancel_candidate", "flush_wait_s3", "coalesce_pair", "coalesce_draining",
          "coalesce_barrier", "coalesce_toggle", "coalesce_forward", "coalesce_drain_commit", "rand_coalesce_spec",
          "rand_coalesce_dense_spec":
        return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit sb_test_speculative(string name);
    return 1;
  endfunction

  task automatic run_sb_test(string name);
    case (name)
      "flush_crossing_source": t_flush_crossing_source();
      "flush_cancel_candidate": t_flush_cancel_candidate();
      "flush_wait_s3": t_flush_wait_s3();
      "coalesce_pair": t_coalesce_pair();
      "coalesce_draining": t_coalesce_draining();
      "coalesce_barrier": t_coalesce_barrier();
      "coalesce_toggle": t_coalesce_toggle();
      "coalesce_forward": t_coalesce_forward();
      "coalesce_drain_commit": t_coalesce_drain_commit();
      "rand_coalesce_spec": t_rand_coalesce(0);
      "rand_coalesce_dense_spec": t_rand_coalesce(1);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  task automatic wait_request(int s, int from, int limit = 30);
    while (fr_first(s, from) < 0 && cyc - from < limit) tick();
  endtask

  // an 8-byte load at line offset 60 whose halves have different sources, and a late store S between
  // the sources in age
  task automatic t_flush_crossing_source();
    string shape[5] = '{"X on the first half, Y on the second, S on Y's half",
                        "L1D first half, Y on the second, S on the L1D half",
                        "L1D first half, Y on the second, S on Y's half",
                        "store buffer first half, Y on the second, S on Y's half",
                        "Y on the first half, X on the second, S on Y's half"};
    make_pools(4, 0);
    all_present();
    line_present[line_pool[0]+1] = 1;
    for (int round = 0; round < 5; round++) begin
      int x = -1;
      int y;
      int s;
      int ld;
      int n;
      int f;
      int w;
      bit [63:0] first;

      // program order X, S, Y, L
      commit_limit = gen_seq;
      case (round)
        0: x = push_store(at(0, 60), SIZE_WORD, urand64());
        3: x = push_store(at(0, 60), SIZE_WORD, urand64());
        4: x = push_store(at(0, 64), SIZE_WORD, urand64());
        default: ;
      endcase
      case (round)
        1: s = push_store(at(0, 61), SIZE_BYTE, urand64());
        4: s = push_store(at(0, 62), SIZE_BYTE, urand64());
        default: s = push_store(at(0, 65 + round % 2), SIZE_BYTE, urand64());
      endcase
      y = push_store(at(0, round == 4 ? 60 : 64), SIZE_WORD, urand64());
      ld = push_load(at(0, 60), SIZE_DOUBLE, 0);
      prog[slot(s)].addr_hold = 1;
      hold(ld);
      wait_sent(y);
      if (x >= 0) wait_sent(x);
      if (round == 3) begin
        lane_hold = 1;
        commit_limit = x + 1;
        wait_retired(x);
      end
      tick(3);

      let_addr(ld);
      wait_done(ld);
      w = wb_first(ld, 0);
      first = {prog[slot(round == 4 ? x : y)].data[31:0], prog[slot(round == 4 ? y : x)].data[31:0]};
      if (round == 1 || round == 2) first[31:0] = prog[slot(ld)].res[31:0];
      if (w < 0 || wb_log[w].data != first) fail($sformatf("setup: %s, load did not forward as planned", shape[round]));
      tick(2);

      let_addr(s);
      tick();
      n = prog[slot(s)].t_addr;
      wait_request(ld, n);
      f = fr_first(ld, n, FLUSH_STORE_LOAD);
      $display("crossing source: %s, flush request %s", shape[round],
               f < 0 ? string'("none") : $sformatf("in N+%0d", f - n));
      if (f < 0 || f > n + 3)
        fail($sformatf("%s: the store address in cycle %0d must raise a store-load request for the load by N+3",
                       shape[round], n));
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // load L2 holds the request while a store address in cycle N finds the older load L1, and a flush
  // that cancels the request for L2 comes in N+k
  task automatic t_flush_cancel_candidate();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 8; round++) begin
      int k = round / 2;
      bit at_request = round % 2 == 0;
      int s1;
      int l1;
      int s2;
      int l2;
      int n;
      int f;
      int fc;

      commit_limit = gen_seq;
      s1 = push_store(at(0, 8 * (round % 4)), SIZE_DOUBLE, urand64());
      l1 = push_load(at(0, 8 * (round % 4)), SIZE_DOUBLE, 0);
      s2 = push_store(at(1, 8 * (round % 4)), SIZE_DOUBLE, urand64());
      l2 = push_load(at(1, 8 * (round % 4)), SIZE_DOUBLE, 0);

      prog[slot(s1)].addr_hold = 1;
      prog[slot(s2)].addr_hold = 1;
      hold(l1);
      hold(l2);
      wait_disp(l2);
      tick(3);
      let_addr(l1);
      let_addr(l2);
      wait_done(l1);
      wait_done(l2);
      tick(2);

      // request for L2, held by the ROB
      fr_hold = 1;
      let_addr(s2);
      wait_request(l2, cyc);
      if (!fr_valid || fr_rob != prog[slot(l2)].rob) fail("setup: no flush request held for the younger load");
      tick(2);

      let_addr(s1);
      n = cyc;
      if (k > 0) tick(k);
      flush_at = at_request ? l2 : s2;
      tick();
      fc = last_flush_cyc;
      while (cyc <= n + 4) tick();
      f = fr_first(l1, n, FLUSH_STORE_LOAD);
      if (prog[slot(s1)].t_addr != n || fc != n + k)
        fail($sformatf("setup: store address in cycle %0d and flush in cycle %0d, planned %0d and %0d",
                       prog[slot(s1)].t_addr, fc, n, n + k));
      $display("cancel: flush at %s in N+%0d, request for the older load %s", at_request ? string'("fr_rob") : "an older store",
               k, f < 0 ? string'("none") : $sformatf("in N+%0d", f - n));
      if (f < 0 || f > n + 3)
        fail($sformatf("flush in N+%0d cancelled the held request and hid the older load found by the store address in N",
                       k));

      fr_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // a load in S1 in the cycle N of an older store address goes to a wait in S3 (N+2) after a refused
  // request or a miss, and stays a candidate of that store. In the last two rounds an 8-byte load at
  // line offset 60 has its first pass in S1 in N, and its second half is refused or misses in N+1.
  task automatic t_flush_wait_s3();
    bit [31:0] count;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 6; round++) begin
      int pipe = round < 4 ? round % 2 : 0;
      bit miss = round == 2 || round == 3 || round == 5;
      bit split = round >= 4;
      longint line = line_pool[round % 4] + (split ? 1 : 0);
      int limit = split ? 4 : 3;
      int st;
      int ld;
      int t;
      int n;
      int f;
      int w;
      int req_cyc;
      bit [PA_W-1:0] req_addr;
      bit found = 0;
      bit refused = 0;

      commit_limit = gen_seq;
      if (!split) begin
        st = push_store(at(round, 16), SIZE_DOUBLE, urand64());
        ld = push_load(at(round, 16), SIZE_DOUBLE, 0);
      end else begin
        st = push_store(at(round % 4, 60), SIZE_WORD, urand64());
        ld = push_load(at(round % 4, 60), SIZE_DOUBLE, 0);
      end
      prog[slot(st)].addr_hold = 1;
      prog[slot(ld)].port = pipe;
      hold(ld);
      wait_disp(ld);
      while (!prog[slot(st)].data_sent) tick();
      tick(3);
      line_present[line] = !miss;

      // load address in N-1, store address and the load's first S1 in N
      let_addr(ld);
      t = cyc;
      tick();
      let_addr(st);
      n = cyc;
      if (!miss && !split) conflict_force[pipe] = 1;
      tick();
      if (!miss && split) conflict_force[pipe] = 1;
      if (prog[slot(ld)].t_addr != t || prog[slot(ld)].addr_pipe != pipe || prog[slot(st)].t_addr != n || t != n - 1)
        fail($sformatf("setup: load address in %0d on la%0d and store address in %0d, planned %0d on la%0d and %0d",
                       prog[slot(ld)].t_addr, prog[slot(ld)].addr_pipe, prog[slot(st)].t_addr, t, pipe, n));
      wait_request(ld, n);
      f = fr_first(ld, n, FLUSH_STORE_LOAD);
      req_cyc = split ? n + 1 : n;
      req_addr = split ? PA_W'(line <<< 6) : prog[slot(ld)].addr;
      foreach (req_log[i])
        if (req_log[i].cyc == req_cyc && req_log[i].pipe == pipe && req_log[i].addr == req_addr) begin
          found = 1;
          refused = !req_log[i].accepted;
        end
      w = wb_first(ld, t);
      if (!found || refused == miss)
        fail($sformatf("setup: the load's request in cycle %0d was not %s", req_cyc, miss ? "a miss" : "refused"));
      if (w >= 0 && wb_log[w].cyc == t + (split ? 5 : 4)) fail("setup: the load wrote back from its first pass");
      $display("wait in S3: %s%s on pipe %0d, flush request %s", split ? "line-crossing load, " : "",
               miss ? "miss" : "bank refusal", pipe, f < 0 ? string'("none") : $sformatf("in N+%0d", f - n));
      if (f < 0 || f > n + limit)
        fail($sformatf("%sload sent to a wait in S3 in N+%0d (%s) by the store address in N was not requested by N+%0d",
                       split ? "line-crossing " : "", limit - 1, miss ? "miss" : "bank refusal", limit));
      commit_limit = NEVER;
      wait_idle();
      tick(2);
      reg_read(REG_CNT_FLUSH_STORE_LOAD, count);
      if (count != 32'(round + 1))
        fail($sformatf("FLUSH_STORE_LOAD reads %0d after %0d rounds with one request each", count, round + 1));
    end
  endtask

  task automatic coalesce_write(bit on);
    reg_write(REG_CTRL, (32'(conservative) << CTRL_CONSERVATIVE_BIT) | (32'(!on) << CTRL_COALESCE_DISABLE_BIT));
  endtask

  task automatic commit_through(int s);
    commit_limit = s + 1;
    wait_retired(s);
  endtask

  // fillers of the last pool line wait behind the held lanes, so the entries after them can take merges
  task automatic fill_lanes(int n = SB_MERGE_OLDER);
    int last = -1;
    int filler_line = line_pool.size() - 1;
    lane_hold = 1;
    for (int i = 0; i < n; i++) last = push_store(at(filler_line, 8 * i), SIZE_DOUBLE, urand64());
    if (n > 0) begin
      commit_through(last);
      tick(3);
    end
    if (drain_q.size() != n || (n > 0 && !l1st0_valid) || (n > 1 && !l1st1_valid))
      fail($sformatf("setup: %0d fillers planned, the reference holds %0d and the lanes show %0d", n,
                     drain_q.size(), int'(l1st0_valid) + int'(l1st1_valid)));
  endtask

  function automatic void expect_entries(int n, int merges_before, int merges, string what);
    if (drain_q.size() != n || st_merges - merges_before != merges)
      fail($sformatf("setup: %s, the reference holds %0d entries after %0d merges, planned %0d and %0d", what,
                     drain_q.size(), st_merges - merges_before, n, merges));
  endfunction

  // stores of one doubleword, each committed alone and back to back
  task automatic t_coalesce_pair();
    string what[6] = '{"two words", "doubleword then halfword", "byte, another doubleword, then doubleword",
                       "three stores", "line-crossing doubleword over two words", "two words at the head"};
    make_pools(5, 0);
    all_present();
    line_present[line_pool[0]+1] = 1;
    coalesce_write(1);
    for (int round = 0; round < 6; round++) begin
      int stores[$];
      int merges_start;
      int refused_start;
      int fillers = round == 5 ? 0 : SB_MERGE_OLDER;
      commit_limit = gen_seq;
      fill_lanes(fillers);
      case (round)
        0: begin
          stores.push_back(push_store(at(0, 0), SIZE_WORD, urand64()));
          stores.push_back(push_store(at(0, 4), SIZE_WORD, urand64()));
        end
        1: begin
          stores.push_back(push_store(at(0, 8), SIZE_DOUBLE, urand64()));
          stores.push_back(push_store(at(0, 10), SIZE_HALF, urand64()));
        end
        2: begin
          stores.push_back(push_store(at(0, 23), SIZE_BYTE, urand64()));
          stores.push_back(push_store(at(0, 32), SIZE_DOUBLE, urand64()));
          stores.push_back(push_store(at(0, 16), SIZE_DOUBLE, urand64()));
        end
        3: begin
          stores.push_back(push_store(at(0, 40), SIZE_HALF, urand64()));
          stores.push_back(push_store(at(0, 44), SIZE_WORD, urand64()));
          stores.push_back(push_store(at(0, 41), SIZE_BYTE, urand64()));
        end
        4: begin
          stores.push_back(push_store(at(0, 60), SIZE_WORD, urand64()));
          stores.push_back(push_store(at(0, 64), SIZE_WORD, urand64()));
          stores.push_back(push_store(at(0, 60), SIZE_DOUBLE, urand64()));
        end
        default: begin
          stores.push_back(push_store(at(1, 0), SIZE_WORD, urand64()));
          stores.push_back(push_store(at(1, 4), SIZE_HALF, urand64()));
        end
      endcase
      foreach (stores[i]) wait_done(stores[i]);
      merges_start = st_merges;
      refused_start = st_merges_refused;
      foreach (stores[i]) commit_through(stores[i]);
      for (int i = 1; i < stores.size(); i++)
        if (prog[slot(stores[i])].t_commit != prog[slot(stores[i-1])].t_commit + 1)
          fail($sformatf("setup: %s, commits not in consecutive cycles", what[round]));
      case (round)
        2: expect_entries(fillers + 2, merges_start, 1, what[round]);
        4: expect_entries(fillers + 2, merges_start, 2, what[round]);
        5: expect_entries(fillers + 2, merges_start, 0, what[round]);
        default: expect_entries(fillers + 1, merges_start, stores.size() - 1, what[round]);
      endcase
      if (round == 5 && st_merges_refused == refused_start) fail("setup: no merge refused at the head");
      tick(3);
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
      $display("coalesce: %s, %0d stores, %0d merges", what[round], stores.size(), st_merges - merges_start);
    end
  endtask

  // the older entry of the doubleword has 0 to 4 older entries when the younger store commits
  task automatic t_coalesce_draining();
    int refused = 0;
    make_pools(5, 0);
    all_present();
    coalesce_write(1);
    for (int round = 0; round < 6; round++) begin
      int older = round % (SB_MERGE_OLDER + 1);
      bit take = older == SB_MERGE_OLDER;
      int a;
      int b;
      int merges_start;
      int refused_start;
      commit_limit = gen_seq;
      fill_lanes(older);
      a = push_store(at(0, 8 * round), SIZE_WORD, urand64());
      b = push_store(at(0, 8 * round + 2 * (round % 2)), round % 2 == 0 ? SIZE_WORD : SIZE_HALF, urand64());
      wait_done(a);
      wait_done(b);
      commit_through(a);
      tick(3);
      merges_start = st_merges;
      refused_start = st_merges_refused;
      commit_through(b);
      expect_entries(older + (take ? 1 : 2), merges_start, take ? 1 : 0, "store behind an entry near the head");
      if (st_merges_refused - refused_start != (take ? 0 : 1))
        fail($sformatf("setup: %0d merges refused with %0d older entries", st_merges_refused - refused_start, older));
      refused += st_merges_refused - refused_start;
      tick(3);
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
      $display("coalesce: entry with %0d older entries %s", older, take ? string'("took the merge") : string'("refused the merge"));
    end
    if (refused < SB_MERGE_OLDER) fail($sformatf("only %0d merges refused", refused));
  endtask

  // a fence between two stores of one doubleword, committed alone or in the cycle of the younger store
  task automatic t_coalesce_barrier();
    string shape[5] = '{"no fence", "FENCE r,rw alone", "FENCE r,rw beside the younger store",
                        "FENCE.TSO alone", "FENCE.TSO beside the younger store"};
    int refused = 0;
    make_pools(5, 0);
    all_present();
    coalesce_write(1);
    for (int round = 0; round < 5; round++) begin
      bit fenced = round > 0;
      bit beside = round == 2 || round == 4;
      int a;
      int f = -1;
      int b;
      int merges_start;
      int refused_start;
      commit_limit = gen_seq;
      fill_lanes();
      a = push_store(at(0, 8 * round), SIZE_WORD, urand64());
      if (fenced) f = push_fence(round >= 3, 1, 0, 1, 1);
      b = push_store(at(0, 8 * round + 4), SIZE_WORD, urand64());
      wait_done(a);
      wait_done(b);
      merges_start = st_merges;
      refused_start = st_merges_refused;
      commit_through(a);
      if (fenced) begin
        if (beside) begin
          wait_done(f);
          commit_through(b);
          if (prog[slot(f)].t_commit != prog[slot(b)].t_commit)
            fail($sformatf("setup: %s, fence and store committed in cycles %0d and %0d", shape[round],
                           prog[slot(f)].t_commit, prog[slot(b)].t_commit));
        end else begin
          commit_through(f);
          commit_through(b);
        end
      end else commit_through(b);
      expect_entries(SB_MERGE_OLDER + (fenced ? 2 : 1), merges_start, fenced ? 0 : 1, shape[round]);
      if (st_merges_refused - refused_start != (fenced ? 1 : 0))
        fail($sformatf("%s: %0d merges refused, planned %0d", shape[round], st_merges_refused - refused_start,
                       fenced ? 1 : 0));
      refused += st_merges_refused - refused_start;
      $display("coalesce: %s, %0d merge", shape[round], st_merges - merges_start);
      tick(3);
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end
    if (refused == 0) fail("no merge refused behind a fence");
  endtask

  // COALESCE_DISABLE written in the cycle of the first or of the second of two commits
  task automatic t_coalesce_toggle();
    make_pools(5, 0);
    all_present();
    coalesce_write(1);
    for (int round = 0; round < 8; round++) begin
      bit on = round % 4 >= 2;
      bit second = round % 2 == 1;
      int a;
      int b;
      int merges_start;
      int w;
      commit_limit = gen_seq;
      fill_lanes();
      coalesce_write(!on);
      a = push_store(at(0, 8 * (round % 8)), SIZE_WORD, urand64());
      b = push_store(at(0, 8 * (round % 8) + 4), SIZE_WORD, urand64());
      wait_done(a);
      wait_done(b);
      merges_start = st_merges;
      if (!second) begin
        commit_limit = a + 1;
        w = cyc;
        coalesce_write(on);
        commit_through(b);
      end else begin
        commit_through(a);
        commit_limit = b + 1;
        w = cyc;
        coalesce_write(on);
        wait_retired(b);
      end
      if (ctrl_write_cyc != w || prog[slot(a + int'(second))].t_commit != w || prog[slot(b)].t_commit != prog[slot(a)].t_commit + 1)
        fail("setup: write and commits not in the planned cycles");
      expect_entries(SB_MERGE_OLDER + (on != second ? 1 : 2), merges_start, on != second ? 1 : 0,
                     "write beside the commits");
      $display("coalesce: merging turned %s in the cycle of the %s commit, %0d merge", on ? "on" : "off",
               second ? "second" : "first", st_merges - merges_start);
      tick(3);
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end

    // toggled under random traffic
    noisy();
    make_pools(2, 0);
    presence_random();
    pct_load = 30;
    gen_random = 1;
    gen_target = st_loads + st_stores + 3000;
    while (st_loads + st_stores < gen_target) begin
      if (cyc > budget / 2) fail("random program with merging toggled did not finish");
      tick(urand(20, 120));
      coalesce_write(1'(rand32()));
    end
    gen_random = 0;
    $display("coalesce: %0d merges under random toggles", st_merges);
  endtask

  // loads served by a merged entry behind fillers on the held lanes
  task automatic t_coalesce_forward();
    int fast = 0;
    make_pools(5, 0);
    all_present();
    coalesce_write(1);
    for (int round = 0; round < 4; round++) begin
      int a;
      int b;
      int lds[$];
      int merges_start = st_merges;
      bit [PA_W-1:0] base = at(round, 8 * urand(0, 7));
      commit_limit = gen_seq;
      fill_lanes();
      if (round < 2) begin
        a = push_store(base, SIZE_WORD, urand64());
        b = push_store(base + 4, SIZE_WORD, urand64());
      end else begin
        a = push_store(base, SIZE_DOUBLE, urand64());
        b = push_store(base + PA_W'(2 * urand(0, 3)), SIZE_HALF, urand64());
      end
      for (int size = 0; size < 4; size++)
        for (int off = 0; off < 8; off += nbytes(2'(size))) begin
          int s = push_load(base + PA_W'(off), 2'(size), 1'(rand32()));
          prog[slot(s)].port = urand(0, 1);
          hold(s);
          lds.push_back(s);
        end
      wait_done(a);
      wait_done(b);
      merges_start = st_merges;
      commit_through(a);
      commit_through(b);
      tick(3);
      expect_entries(SB_MERGE_OLDER + 1, merges_start, 1, "two stores into one entry");
      foreach (lds[i]) let_addr(lds[i]);
      foreach (lds[i]) wait_done(lds[i], 200);
      foreach (lds[i]) begin
        int s = lds[i];
        if (!forwarded_in_time(s, prog[slot(s)].addr_pipe))
          fail($sformatf("%0d-byte load at offset %0d of a merged entry written back in cycle %0d, address in cycle %0d, expected a forward in 4 cycles",
                         nbytes(prog[slot(s)].size), prog[slot(s)].addr[2:0], prog[slot(s)].t_done, prog[slot(s)].t_addr));
        fast++;
      end
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end
    $display("coalesce: %0d loads forwarded from merged entries in 4 cycles", fast);
  endtask

  // Older entries of the merge target E drain on one lane or both in the cycle N of the commit (offset 0),
  // in N-1 or in N+1. E has four older entries at the start of the commit cycle only when none drained before N.
  task automatic t_coalesce_drain_commit();
    string place[3] = '{"the cycle before", "the commit cycle", "the cycle after"};
    int met = 0;
    if (!SB_COALESCE || SB_ENTRIES < SB_MERGE_OLDER + 4)
      fail($sformatf("%s needs a build with coalescing and room for merges", test_name));
    make_pools(5, 0);
    all_present();
    coalesce_write(1);
    for (int round = 0; round < 12; round++) begin
      int offset = round < 6 ? 0 : round < 9 ? -1 : 1;
      int lanes = round % 2 + 1;
      int count = round % 3 == 2 ? 2 : 1;
      bit take = offset >= 0;
      bit [PA_W-1:0] base = at(0, 8 * (round % 8));
      int a;
      int stores[$];
      int last;
      int merges_start;
      int refused_start;
      int commit_cyc;
      int drain_cyc;
      int drains;
      bit planned;

      commit_limit = gen_seq;
      fill_lanes();
      a = push_store(base, SIZE_WORD, urand64());
      if (round % 2 == 0) stores.push_back(push_store(base + 4, SIZE_WORD, urand64()));
      else stores.push_back(push_store(base + 2, SIZE_HALF, urand64()));
      if (count == 2) stores.push_back(push_store(base + 7, SIZE_BYTE, urand64()));
      last = stores[$];
      wait_done(a);
      foreach (stores[i]) wait_done(stores[i]);
      commit_through(a);
      tick(3);
      merges_start = st_merges;
      refused_start = st_merges_refused;

      // lanes opened for exactly one cycle
      if (offset < 0) begin
        lane_hold = 0;
        lane1_hold = lanes == 1;
        tick();
        drain_cyc = cyc - 1;
        drains = u_rob.drained_now;
        lane_hold = 1;
        lane1_hold = 0;
        commit_limit = last + 1;
        tick();
        commit_cyc = cyc - 1;
      end else if (offset == 0) begin
        lane_hold = 0;
        lane1_hold = lanes == 1;
        commit_limit = last + 1;
        tick();
        drain_cyc = cyc - 1;
        commit_cyc = cyc - 1;
        drains = u_rob.drained_now;
        lane_hold = 1;
        lane1_hold = 0;
      end else begin
        commit_limit = last + 1;
        tick();
        commit_cyc = cyc - 1;
        lane_hold = 0;
        lane1_hold = lanes == 1;
        tick();
        drain_cyc = cyc - 1;
        drains = u_rob.drained_now;
        lane_hold = 1;
        lane1_hold = 0;
      end
      planned = drains == lanes && drain_cyc - commit_cyc == offset;
      foreach (stores[i]) if (prog[slot(stores[i])].t_commit != commit_cyc) planned = 0;
      if (planned && offset == 0) met++;
      $display("coalesce: %0d store%s committed with %0d of the four older entries draining in %s%s, %0d merges",
               count, count > 1 ? string'("s") : "", lanes, place[offset+1], planned ? string'("") : " (not as planned)",
               st_merges - merges_start);

      // the reference follows the plan only when the plan was met, and the drain stream checks the unit
      if (planned) begin
        expect_entries(SB_MERGE_OLDER - lanes + 1 + (take ? 0 : count), merges_start, take ? count : 0,
                       $sformatf("drain in %s", place[offset+1]));
        if (!take && st_merges_refused == refused_start) fail("setup: no merge refused after the early drain");
      end
      tick(3);
      lane_hold = 0;
      commit_limit = NEVER;
      wait_idle();
    end
    $display("coalesce: %0d of 6 rounds drained an older entry in the commit cycle", met);
    if (met == 0) fail("no round drained an older entry of the merge target in the commit cycle");
  endtask

  task automatic t_rand_coalesce(int level);
    coalesce_write(1);
    if (level == 0) t_rand(1, 1);
    else begin
      noisy();
      make_pools(2, 0);
      presence_random();
      next_pos = urand(0, 511);
      pct_load = 35;
      pct_misaligned = 10;
      pml_cross = 8;
      pml_flush = 8;
      pct_late_store = 25;
      pct_lane_stall = urand(30, 70);
      run_random(3000);
    end
    $display("coalesce: %0d merges, %0d refused", st_merges, st_merges_refused);
    if (st_merges == 0) fail("random program made no merge");
  endtask
