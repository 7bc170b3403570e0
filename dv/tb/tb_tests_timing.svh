  function automatic bit timing_test_owns(string name);
    return name == "timing_link_group" || name == "timing_rollback" || name == "timing_completion_lanes";
  endfunction

  task automatic run_timing_test(string name);
    case (name)
      "timing_link_group": t_timing_link_group();
      "timing_rollback": t_timing_rollback();
      "timing_completion_lanes": t_timing_completion_lanes();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // store data cycles after the load address
  localparam int LINK_DELAYS[5] = '{0, 1, 2, 3, 5};

  // latest S1 of the reissue of a load whose linked store data came d cycles after its address
  function automatic int link_s1_bound(int d);
    case (d)
      2: return 4;
      3: return 3;
      default: return 2;
    endcase
  endfunction

  task automatic wait_cycle(int target, string what);
    while (cyc < target) tick();
    if (cyc != target) fail($sformatf("setup: %s planned for cycle %0d, now in cycle %0d", what, target, cyc));
  endtask

  task automatic link_round(int shape, int first, int k);
    int x;
    int st[2];
    int ld[2];
    int link[2];
    int dl[2];
    int nst = 0;
    int nld = 0;
    int group = 0;
    int disp;
    int l;
    bit [PA_W-1:0] a = at(0, 8 * urand(0, 7));
    bit [PA_W-1:0] b = at(1, 8 * urand(0, 7));
    bit [1:0] size = 2'(urand(0, 2));
    bit [PA_W-1:0] inner = a + PA_W'(nbytes(size) * urand(0, 8 / nbytes(size) - 1));
    bit [31:0] replay_data[2];
    bit [31:0] replay_addr[2];
    int waits = 0;
    string line = "";

    group_full = 0;
    group_max = 4;
    walk_sq_tail((first + SQ_ENTRIES - 1) % SQ_ENTRIES);
    wait_idle();
    tick(2);
    reg_read(REG_CNT_REPLAY_DATA, replay_data[0]);
    reg_read(REG_CNT_REPLAY_ADDR, replay_addr[0]);

    // an older store of the same doubleword just ahead of the group in the SQ
    commit_limit = gen_seq;
    x = push_store(a, SIZE_DOUBLE, urand64());
    wait_disp(x);
    wait_sent(x);
    tick(2);
    if (prog[slot(x)].idx != (first + SQ_ENTRIES - 1) % SQ_ENTRIES)
      fail($sformatf("setup: older store in SQ %0d, planned %0d", prog[slot(x)].idx,
                     (first + SQ_ENTRIES - 1) % SQ_ENTRIES));

    dl[0] = LINK_DELAYS[k];
    dl[1] = LINK_DELAYS[(k+2)%5];
    case (shape)
      0: begin
        st[0] = push_store(a, SIZE_DOUBLE, urand64());
        ld[0] = push_load(inner, size, 1'(rand32()));
        link[0] = st[0];
        nst = 1;
        nld = 1;
        group = 2;
      end
      1: begin
        st[0] = push_store(a, SIZE_DOUBLE, urand64());
        st[1] = push_store(b, SIZE_DOUBLE, urand64());
        ld[0] = push_load(inner, size, 1'(rand32()));
        link[0] = st[0];
        nst = 2;
        nld = 1;
        group = 3;
      end
      2: begin
        // the younger store of the doubleword lies between the two loads in ROB order
        st[0] = push_store(a, SIZE_DOUBLE, urand64());
        ld[0] = push_load(a, SIZE_DOUBLE, 0);
        st[1] = push_store(a, SIZE_DOUBLE, urand64());
        ld[1] = push_load(inner, size, 1'(rand32()));
        link[0] = st[0];
        link[1] = st[1];
        nst = 2;
        nld = 2;
        group = 4;
      end
      3: begin
        st[0] = push_store(a, SIZE_DOUBLE, urand64());
        st[1] = push_store(b, SIZE_DOUBLE, urand64());
        ld[0] = push_load(inner, size, 1'(rand32()));
        ld[1] = push_load(b, SIZE_DOUBLE, 1'(rand32()));
        link[0] = st[0];
        link[1] = st[1];
        nst = 2;
        nld = 2;
        group = 2;
      end
      default: begin
        st[0] = push_store(b, SIZE_DOUBLE, urand64());
        st[1] = push_store(a, SIZE_DOUBLE, urand64());
        ld[0] = push_load(inner, size, 1'(rand32()));
        ld[1] = push_load(b, SIZE_DOUBLE, 1'(rand32()));
        link[0] = st[1];
        link[1] = st[0];
        nst = 2;
        nld = 2;
        group = 4;
      end
    endcase
    for (int i = 0; i < nst; i++) prog[slot(st[i])].data_hold = 1;
    for (int i = 0; i < nld; i++) hold(ld[i]);
    group_full = 1;
    group_max = group;
    wait_disp(ld[nld-1], 50);
    group_full = 0;
    group_max = 4;
    disp = prog[slot(st[0])].t_disp;

    // placement in the groups and in the SQ
    for (int i = 0; i < nst; i++) begin
      if (prog[slot(st[i])].t_disp != disp) fail($sformatf("setup: store %0d of the round dispatched apart", i));
      if (prog[slot(st[i])].idx != (first + i) % SQ_ENTRIES)
        fail($sformatf("setup: store %0d of the round in SQ %0d, planned %0d", i, prog[slot(st[i])].idx,
                       (first + i) % SQ_ENTRIES));
    end
    for (int i = 0; i < nld; i++)
      if (prog[slot(ld[i])].t_disp != disp + (shape == 3))
        fail($sformatf("setup: load %0d dispatched in cycle %0d, the stores in cycle %0d", i,
                       prog[slot(ld[i])].t_disp, disp));

    // load addresses in L, store data d cycles later
    l = disp + (nst == 1 ? 1 : 2);
    wait_cycle(l, "load address");
    for (int i = 0; i < nld; i++) let_addr(ld[i]);
    for (int c = 0; c <= 5; c++) begin
      if (cyc != l + c) fail("setup: data release out of step");
      for (int i = 0; i < nld; i++) if (dl[i] == c) let_data(link[i]);
      tick();
    end
    for (int i = 0; i < nst; i++) let_data(st[i]);
    for (int i = 0; i < nld; i++) wait_done(ld[i], 60);

    for (int i = 0; i < nst; i++)
      if (prog[slot(st[i])].t_addr > l)
        fail($sformatf("setup: address of store %0d in cycle %0d, after the load addresses in %0d", i,
                       prog[slot(st[i])].t_addr, l));
    for (int i = 0; i < nld; i++) begin
      int s = ld[i];
      int m = l + dl[i];
      int s1 = first_request(s, l + 2);
      bit [63:0] want = covered_value(link[i], s);
      if (prog[slot(s)].t_addr != l || prog[slot(link[i])].t_data != m)
        fail($sformatf("setup: load %0d address in cycle %0d and its store's data in cycle %0d, planned %0d and %0d", i,
                       prog[slot(s)].t_addr, prog[slot(link[i])].t_data, l, m));
      if (prog[slot(s)].exc || prog[slot(s)].res !== want)
        fail($sformatf("shape %0d: %s returned %h, its store %s holds %h", shape, op_text(s), prog[slot(s)].res,
                       op_text(link[i]), want));
      if (dl[i] <= 1) begin
        if (prog[slot(s)].t_done != l + 4)
          fail($sformatf("shape %0d: %s with store data %0d cycles after its address cycle L wrote back in L+%0d, expected a forward in L+4",
                         shape, op_text(s), dl[i], prog[slot(s)].t_done - l));
      end else begin
        waits++;
        if (s1 < 0 || s1 > m + link_s1_bound(dl[i]) || prog[slot(s)].t_done != s1 + 3)
          fail($sformatf("shape %0d: %s with store data in cycle M = L+%0d: reissue S1 in M+%0d and writeback in M+%0d, expected S1 by M+%0d and writeback 3 cycles later",
                         shape, op_text(s), dl[i], s1 - m, prog[slot(s)].t_done - m, link_s1_bound(dl[i])));
      end
      line = {line, $sformatf(" %0d:%0d", dl[i], prog[slot(s)].t_done - m)};
    end
    $display("link: shape %0d, stores from SQ %0d, data delay:writeback after the data%s", shape, first, line);

    commit_limit = NEVER;
    wait_idle();
    tick(2);
    reg_read(REG_CNT_REPLAY_DATA, replay_data[1]);
    reg_read(REG_CNT_REPLAY_ADDR, replay_addr[1]);
    if (replay_data[1] - replay_data[0] != 32'(waits) || replay_addr[1] != replay_addr[0])
      fail($sformatf("shape %0d: REPLAY_DATA rose by %0d and REPLAY_ADDR by %0d, expected %0d and 0", shape,
                     replay_data[1] - replay_data[0], replay_addr[1] - replay_addr[0], waits));
  endtask

  task automatic t_timing_link_group();
    int firsts[3] = '{SQ_ENTRIES - 1, 0, SQ_ENTRIES - 2};
    make_pools(4, 0);
    all_present();
    foreach (firsts[p])
      for (int shape = 0; shape < 5; shape++) for (int k = 0; k < 5; k++) link_round(shape, firsts[p], k);
  endtask

  // tails placed with short groups of loads and stores that commit at once
  task automatic walk_tails(int lq_target, int sq_target);
    int t0 = cyc;
    group_full = 1;
    group_max = 4;
    while (int'(dp_ld0_idx) != lq_target || int'(dp_sq0_idx) != sq_target) begin
      int nl = (lq_target - int'(dp_ld0_idx) + LQ_ENTRIES) % LQ_ENTRIES;
      int ns = (sq_target - int'(dp_sq0_idx) + SQ_ENTRIES) % SQ_ENTRIES;
      int last = -1;
      for (int i = 0; i < 2 && i < nl; i++) last = push_load(at(2, 8 * urand(0, 7)), SIZE_DOUBLE, 0);
      for (int i = 0; i < 2 && i < ns; i++) last = push_store(at(3, 8 * urand(0, 7)), SIZE_DOUBLE, urand64());
      wait_disp(last);
      tick();
      if (cyc - t0 > 4000) fail("setup: queue tails did not reach the planned indices");
    end
    group_full = 0;
  endtask

  // victims of the rollback rounds
  localparam int RB_AT_LOAD = 0;
  localparam int RB_BEFORE_LOAD = 1;
  localparam int RB_AFTER_LOAD = 2;
  localparam int RB_AT_STORE = 3;
  localparam int RB_BEFORE_STORE = 4;
  localparam int RB_AFTER_STORE = 5;
  localparam int RB_DEEP = 6;
  localparam int RB_ALL = 7;

  task automatic rollback_round(int r, int fill, int mode);
    int nl;
    int ns;
    int lq_head;
    int sq_head;
    int first;
    int n;
    int ops[$];
    int youngest_load = -1;
    int youngest_store = -1;
    int v;
    int commits = r % 3;
    bit regen = r % 2 == 1;
    bit end_store;
    int lq_tail;
    int sq_tail;
    int want_lq;
    int want_sq;
    int live_lq;
    int live_sq;
    bit want_ready;
    int fc;
    int wrap = r % 4 < 2 ? 512 : 256;
    int fresh[$];
    bit [8:0] rob_first;
    bit [8:0] rob_last;

    // queue contents, and heads placed so that the tail ends near the index wrap
    case (fill)
      0: begin
        nl = LQ_ENTRIES - 1;
        ns = 6;
      end
      1: begin
        nl = 6;
        ns = SQ_ENTRIES - 1;
      end
      2: begin
        nl = LQ_ENTRIES - 1;
        ns = SQ_ENTRIES - 1;
      end
      default: begin
        nl = 5;
        ns = 5;
      end
    endcase
    lq_head = (LQ_ENTRIES - nl % LQ_ENTRIES + r % 3) % LQ_ENTRIES;
    sq_head = (SQ_ENTRIES - ns % SQ_ENTRIES + (r + 1) % 3) % SQ_ENTRIES;
    walk_tails(lq_head, sq_head);
    wait_idle();
    tick(3);

    // loads and stores interleaved, the last op a store or a load as the victim needs
    case (mode)
      RB_AFTER_LOAD: end_store = 1;
      RB_AFTER_STORE: end_store = 0;
      default: end_store = 1'(urand(0, 1));
    endcase
    first = gen_seq;
    commit_limit = first;
    n = nl + ns;
    next_pos = (wrap - n + 1 + r % 3) & 511;
    group_full = 1;
    group_max = 4;

    // Loads and stores are whole doublewords, so no load waits for a commit that the round holds back.
    // The body leaves two entries free in each queue, so it is taken whole, and the last two ops follow as one group
    for (int part = 0; part < 2; part++) begin
      int loads = 0;
      int stores = 0;
      int count = part == 0 ? n - 2 : 2;
      for (int i = 0; i < count; i++) begin
        bit is_st;
        if (part == 1) is_st = i == 0 ? !end_store : end_store;
        else is_st = stores < ns - 1 && (loads == nl - 1 || stores * (nl - 1) <= loads * (ns - 1));
        if (is_st) begin
          ops.push_back(push_store(at(urand(0, 1), 8 * urand(0, 7)), SIZE_DOUBLE, urand64()));
          stores++;
          youngest_store = ops[$];
        end else begin
          ops.push_back(push_load(at(urand(0, 1), 8 * urand(0, 7)), SIZE_DOUBLE, 0));
          loads++;
          youngest_load = ops[$];
        end
      end
      if (part == 0) begin
        if (loads != nl - 1 || stores != ns - 1) fail($sformatf("setup: %0d loads and %0d stores built", loads, stores));
        rob_first = prog[slot(first)].rob;
      end
      wait_disp(ops[$], 3000);
    end
    rob_last = prog[slot(ops[$])].rob;
    if (prog[slot(ops[$])].t_disp != prog[slot(ops[$] - 1)].t_disp) fail("setup: the last two ops dispatched apart");
    tick(urand(0, 6));

    // occupancy before the flush
    lq_tail = int'(dp_ld0_idx);
    sq_tail = int'(dp_sq0_idx);
    if (lq_tail != (lq_head + nl) % LQ_ENTRIES || sq_tail != (sq_head + ns) % SQ_ENTRIES)
      fail($sformatf("round %0d: tails LQ %0d and SQ %0d after %0d loads and %0d stores from LQ %0d and SQ %0d", r,
                     lq_tail, sq_tail, nl, ns, lq_head, sq_head));
    if (dp_ready !== (LQ_ENTRIES - nl >= 2 && SQ_ENTRIES - ns >= 2))
      fail($sformatf("round %0d: dp_ready %0d with %0d LQ and %0d SQ entries free", r, dp_ready, LQ_ENTRIES - nl,
                     SQ_ENTRIES - ns));

    case (mode)
      RB_AT_LOAD: v = youngest_load;
      RB_BEFORE_LOAD: v = youngest_load - 1;
      RB_AFTER_LOAD: v = youngest_load + 1;
      RB_AT_STORE: v = youngest_store;
      RB_BEFORE_STORE: v = youngest_store - 1;
      RB_AFTER_STORE: v = youngest_store + 1;
      RB_DEEP: begin
        int seen = 0;
        v = youngest_load;
        for (int s = ops[$]; s >= first && seen < 3; s--)
          if (!prog[slot(s)].is_store) begin
            v = s;
            seen++;
          end
      end
      default: v = first;
    endcase
    if (v - first < commits) commits = v - first;
    if (mode == RB_ALL) v = first + commits;

    // expected tails and free entries after the flush
    want_lq = lq_tail;
    want_sq = sq_tail;
    for (int s = ops[$]; s >= v; s--)
      if (prog[slot(s)].is_store) want_sq = prog[slot(s)].idx;
      else want_lq = prog[slot(s)].idx;
    live_lq = 0;
    live_sq = 0;
    for (int s = first; s < v; s++)
      if (prog[slot(s)].is_store) live_sq++;
      else if (s >= first + commits) live_lq++;
    want_ready = LQ_ENTRIES - live_lq >= 2 && SQ_ENTRIES - live_sq >= 2;
    for (int s = first; s < first + commits; s++) begin
      int t0 = cyc;
      while (!prog[slot(s)].done) begin
        if (cyc - t0 > 200) fail($sformatf("round %0d: no result for the head, %s", r, op_state(s)));
        tick();
      end
    end

    // flush, with the oldest ops committing in the same cycle, and a group offered right after
    commit_limit = first + commits;
    flush_drop = regen;
    flush_at = v;
    tick();
    while (flush_at >= 0) tick();
    fc = last_flush_cyc;
    flush_drop = 0;
    if (cyc != fc + 1) fail("setup: flush not seen in the cycle before");
    if (commits > 0 && prog[slot(first + commits - 1)].t_commit != fc)
      fail($sformatf("setup: round %0d, the head ops did not commit in the flush cycle", r));
    if (regen) begin
      fresh.push_back(push_load(at(0, 8 * urand(0, 7)), SIZE_DOUBLE, 1));
      fresh.push_back(push_store(at(1, 8 * urand(0, 7)), SIZE_DOUBLE, urand64()));
      fresh.push_back(push_load(at(1, 8 * urand(0, 7)), SIZE_WORD, 0));
      fresh.push_back(push_store(at(0, 8 * urand(0, 7)), SIZE_DOUBLE, urand64()));
    end
    if (int'(dp_ld0_idx) != want_lq || int'(dp_ld1_idx) != (want_lq + 1) % LQ_ENTRIES ||
        int'(dp_sq0_idx) != want_sq || int'(dp_sq1_idx) != (want_sq + 1) % SQ_ENTRIES)
      fail($sformatf("round %0d: in the cycle after a flush at %s the tails show LQ %0d, %0d and SQ %0d, %0d, expected LQ %0d and SQ %0d",
                     r, regen ? "a dropped op" : op_text(v), dp_ld0_idx, dp_ld1_idx, dp_sq0_idx, dp_sq1_idx, want_lq,
                     want_sq));
    if (dp_ready !== want_ready)
      fail($sformatf("round %0d: dp_ready %0d in the cycle after the flush, %0d loads and %0d SQ ops still hold entries",
                     r, dp_ready, live_lq, live_sq));
    tick();
    begin
      int next = regen ? fresh[0] : v;
      if (want_ready && prog[slot(next)].t_disp != fc + 1)
        fail($sformatf("round %0d: %s not allocated in the cycle after the flush", r, op_text(next)));
      if (!want_ready && prog[slot(next)].disp) fail($sformatf("round %0d: %s allocated while dp_ready was low", r,
                                                              op_text(next)));
    end
    $display("rollback: round %0d, %0d loads and %0d stores from LQ %0d and SQ %0d, rob %0d to %0d, flush %0d ops from the youngest (%0d committing), tails back to LQ %0d and SQ %0d, ready %0d",
             r, nl, ns, lq_head, sq_head, rob_first, rob_last, ops[$] - v + 1, commits,
             want_lq, want_sq, want_ready);

    commit_limit = NEVER;
    group_full = 0;
    wait_idle();
  endtask

  task automatic t_timing_rollback();
    make_pools(4, 0);
    all_present();
    for (int r = 0; r < 32; r++) rollback_round(r, r / 8, r % 8);
  endtask

  // completion port against its rule: up to two a cycle, oldest first, each in the first cycle it is due
  int cpl_pairs;
  int cpl_pair_runs;
  int cpl_last_pair;
  int cpl_commit_beside;
  int cpl_orders[2];
  int cpl_faults;

  function automatic int cpl_due(int s);
    if (!prog[slot(s)].addr_sent) return NEVER;
    if (prog[slot(s)].fault) return prog[slot(s)].t_addr + 3;
    if (!prog[slot(s)].data_sent) return NEVER;
    return prog[slot(s)].t_addr + 3 > prog[slot(s)].t_data + 2 ? prog[slot(s)].t_addr + 3 : prog[slot(s)].t_data + 2;
  endfunction

  task automatic check_completions();
    int due[$];
    bit valid[2] = '{cpl0_valid, cpl1_valid};
    bit [8:0] pos[2] = '{cpl0_rob, cpl1_rob};
    bit exc[2] = '{cpl0_exc, cpl1_exc};
    bit [4:0] cause[2] = '{cpl0_cause, cpl1_cause};
    bit [63:0] data[2] = '{cpl0_data, cpl1_data};
    for (int s = ret_seq; s < disp_seq; s++)
      if (prog[slot(s)].is_store && prog[slot(s)].disp && !prog[slot(s)].done && cpl_due(s) <= cyc) due.push_back(s);
    for (int p = 0; p < 2; p++) begin
      if (p < due.size()) begin
        int s = due[p];
        bit killed = fl_valid && !rob_older(prog[slot(s)].rob, fl_rob);
        if (!valid[p] && killed) continue;
        if (!valid[p] || pos[p] != prog[slot(s)].rob) begin
          fail($sformatf("cpl%0d in cycle %0d shows %s rob %0d, expected %s, due in cycle %0d (%0d completions due)", p,
                         cyc, valid[p] ? "valid" : "no completion", pos[p], op_state(s), cpl_due(s), due.size()));
          return;
        end
        if (exc[p] !== prog[slot(s)].fault || (exc[p] && cause[p] !== prog[slot(s)].cause) || data[p] !== 0)
          fail($sformatf("cpl%0d in cycle %0d for %s carries exc %0d cause %0d data %h, expected exc %0d cause %0d data 0",
                         p, cyc, op_text(s), exc[p], cause[p], data[p], prog[slot(s)].fault, prog[slot(s)].cause));
      end else if (valid[p]) begin
        bit known = 0;
        for (int s = ret_seq; s < disp_seq; s++)
          if (prog[slot(s)].is_store && prog[slot(s)].rob == pos[p]) known = !prog[slot(s)].done;
        fail($sformatf("cpl%0d in cycle %0d for rob %0d, %0d completions due (%s)", p, cyc, pos[p], due.size(),
                       known ? "its op is not due yet" : "no such SQ op waits"));
      end
    end
    cpl_faults += int'(cpl0_valid && cpl0_exc) + int'(cpl1_valid && cpl1_exc);
    if (cpl0_valid && cpl1_valid && due.size() >= 2) begin
      int older = due[0];
      cpl_pairs++;
      if (cpl_last_pair == cyc - 1) cpl_pair_runs++;
      cpl_last_pair = cyc;
      if (!prog[slot(older)].fault) cpl_orders[prog[slot(older)].t_addr + 3 >= prog[slot(older)].t_data + 2]++;
      if (cm_valid && cm_ready && cm_sq_cnt == 2) cpl_commit_beside++;
    end
  endtask

  // every op is checked in every cycle until the program has drained
  task automatic watch_completions(int limit);
    int t0 = cyc;
    while (!program_idle()) begin
      @(negedge clk);
      #1;
      check_completions();
      tick();
      if (cyc - t0 > limit) fail("stores did not complete and drain");
    end
  endtask

  // pairs of stores completed together, one by its address in cycle C and one by its data in C+1
  int burst_by_addr[$];
  int burst_by_data[$];

  function automatic void build_burst(int pairs, bit last_faults, bit data_older);
    burst_by_addr.delete();
    burst_by_data.delete();
    for (int i = 0; i < pairs; i++)
      for (int j = 0; j < 2; j++) begin
        int s = push_store(at(urand(0, 3), 8 * urand(0, 7)), 2'(urand(0, 3)), urand64());
        if ((j == 0) != data_older) begin
          prog[slot(s)].addr_hold = 1;
          burst_by_addr.push_back(s);
        end else begin
          prog[slot(s)].data_hold = 1;
          burst_by_data.push_back(s);
        end
      end

    // the faulting store completes on its address while its data is still held
    if (last_faults) begin
      int s = burst_by_addr[$];
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = 5'(urand(0, 31));
      prog[slot(s)].data_hold = 1;
    end
  endfunction

  task automatic release_burst(int pairs, bit last_faults);
    int t0 = cyc;
    foreach (burst_by_addr[i])
      while (!prog[slot(burst_by_addr[i])].data_sent && !prog[slot(burst_by_addr[i])].data_hold) begin
        if (cyc - t0 > 400) fail("setup: burst data not sent");
        tick();
      end
    foreach (burst_by_data[i])
      while (!prog[slot(burst_by_data[i])].addr_sent) begin
        if (cyc - t0 > 400) fail("setup: burst addresses not sent");
        tick();
      end
    tick(3);
    for (int i = 0; i <= pairs; i++) begin
      if (i < pairs) let_addr(burst_by_addr[i]);
      if (i > 0) let_data(burst_by_data[i-1]);
      tick();
    end
    if (last_faults) let_data(burst_by_addr[$]);
  endtask

  task automatic t_timing_completion_lanes();
    int pairs = SQ_ENTRIES / 2 - 1;
    int total = SQ_ENTRIES < 50 ? 300 : 6 * SQ_ENTRIES;
    make_pools(8, 0);
    all_present();
    cpl_pairs = 0;
    cpl_pair_runs = 0;
    cpl_last_pair = -10;
    cpl_commit_beside = 0;
    cpl_orders = '{0, 0};
    cpl_faults = 0;
    group_full = 1;
    group_max = 4;

    // bursts of two completions a cycle behind a moving SQ head
    for (int b = 0; b < 8; b++) begin
      build_burst(pairs, b % 4 == 3, b % 2 == 1);
      fork
        release_burst(pairs, b % 4 == 3);
        watch_completions(2000);
      join
    end

    // address and data transfers on their own draws
    addr_delay_max = 5;
    data_delay_max = 5;
    for (int i = 0; i < total; i++) begin
      int s = push_store(at(urand(0, 7), 8 * urand(0, 7)), 2'(urand(0, 3)), urand64());
      if (pct(50)) begin
        prog[slot(s)].addr_delay = urand(1, 2);
        prog[slot(s)].data_delay = urand(3, 8);
      end
      if (pml(15)) begin
        prog[slot(s)].fault = 1;
        prog[slot(s)].cause = 5'(urand(0, 31));
      end
    end
    watch_completions(40 * total);
    group_full = 0;
    $display("completion: %0d cycles with two completions, %0d of them right after another, %0d beside two SQ commits, older one due by data %0d and by address %0d times, %0d exceptions",
             cpl_pairs, cpl_pair_runs, cpl_commit_beside, cpl_orders[0], cpl_orders[1], cpl_faults);
    if (cpl_pair_runs < 8 || cpl_commit_beside < 8 || cpl_orders[0] == 0 || cpl_orders[1] == 0 || cpl_faults < 2)
      fail("the run did not reach back-to-back pairs of completions beside commits of two stores in both orders with exceptions");
  endtask
