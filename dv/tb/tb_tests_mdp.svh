  // pcs of the aliasing pair and of unrelated ops, outside the random pool
  localparam bit [63:0] MDP_PC_STORE = 64'h8000_2404;
  localparam bit [63:0] MDP_PC_LOAD = 64'h8000_3a58;
  localparam bit [63:0] MDP_PC_OTHER = 64'h8000_51f0;
  localparam int LOOP_STORE_DELAY = 10;

  // aliasing loop, one store and one load of its address per iteration
  int loop_first;
  int loop_count;
  int loop_hit[];
  int loop_log_next;
  int loop_retired;
  int loop_waited;
  int loop_first_request;
  int loop_killed_at_first;
  int loop_redispatched_hits;
  int loop_redispatched_first;
  int loop_hits_from;
  int loop_late_hits;
  int loop_pushed;
  int loop_first_seq;
  bit [63:0] loop_pc_store = MDP_PC_STORE;
  bit [63:0] loop_pc_load = MDP_PC_LOAD;

  function automatic bit [PA_W-1:0] loop_addr(int iteration);
    return at((iteration / 8) % 4, 8 * (iteration % 8));
  endfunction

  function automatic void push_iteration(int iteration);
    bit [PA_W-1:0] a = loop_addr(iteration);
    bit [1:0] size = 2'(urand(0, 3));
    int st = push_store(a, SIZE_DOUBLE, urand64());
    int ld = push_load(a + PA_W'(nbytes(size) * urand(0, 8 / nbytes(size) - 1)), size, 1'(rand32()));
    prog[slot(st)].pc = loop_pc_store;
    prog[slot(st)].addr_delay = LOOP_STORE_DELAY;
    prog[slot(st)].data_delay = urand(1, 3);
    prog[slot(ld)].pc = loop_pc_load;
    prog[slot(ld)].addr_delay = 1;
  endfunction

  function automatic int loop_iteration(int s);
    if (s < loop_first || s >= loop_first + 2 * loop_count) return -1;
    return (s - loop_first) / 2;
  endfunction

  function automatic void loop_count_request(fr_rec_t r);
    for (int s = ret_seq; s < gen_seq; s++) begin
      int iteration;
      if (prog[slot(s)].is_store || prog[slot(s)].rob != r.rob) continue;
      iteration = loop_iteration(s);
      if (iteration < 0) return;
      if (loop_first_request < 0) begin
        loop_first_request = r.cyc;
        loop_first_seq = s;
        // the ROB may have flushed in this cycle already, so count from the highest dispatch
        loop_killed_at_first = disp_high - s - 1;
      end else if (prog[slot(s)].t_disp > loop_first_request) begin
        if (loop_redispatched_hits == 0) loop_redispatched_first = iteration;
        loop_redispatched_hits++;
      end
      loop_hit[iteration]++;
      if (iteration >= loop_hits_from) loop_late_hits++;
      return;
    end
  endfunction

  // store-load flush requests by the iteration of the load they name
  function automatic void loop_scan();
    while (loop_log_next < fr_log.size()) begin
      if (fr_log[loop_log_next].cause == FLUSH_STORE_LOAD) loop_count_request(fr_log[loop_log_next]);
      loop_log_next += 1;
    end

    // a load of the loop that retired after searching before its store's address must have waited for it
    while (loop_retired < ret_seq) begin
      int s = loop_retired;
      loop_retired += 1;
      if (loop_iteration(s) < 0 || prog[slot(s)].is_store) continue;
      if (prog[slot(s - 1)].t_addr > prog[slot(s)].t_addr) loop_waited += 1;
    end
  endfunction

  function automatic void loop_start(int iterations, int hits_from = 0);
    loop_first = gen_seq;
    loop_count = iterations;
    loop_hit = new[iterations];
    loop_log_next = fr_log.size();
    loop_retired = ret_seq;
    loop_waited = 0;
    loop_first_request = -1;
    loop_killed_at_first = -1;
    loop_redispatched_hits = 0;
    loop_redispatched_first = -1;
    loop_hits_from = hits_from;
    loop_late_hits = 0;
    loop_pushed = 0;
    loop_first_seq = -1;
  endfunction

  task automatic run_loop(int iterations, int max_hits = NEVER, int hits_from = 0);
    int t0 = cyc;
    loop_start(iterations, hits_from);
    if (budget < cyc + 40 * iterations + 20000) budget = cyc + 40 * iterations + 20000;
    while (loop_pushed < iterations || !program_idle()) begin
      while (loop_pushed < iterations && gen_seq - disp_seq < 8) begin
        push_iteration(loop_pushed);
        loop_pushed += 1;
      end
      tick();
      loop_scan();
      if (cyc - t0 > 40 * iterations + 10000) fail("aliasing loop did not finish");
      if (loop_late_hits > max_hits) return;
    end
    tick(2);
    loop_scan();
  endtask

  function automatic int hits_between(int first, int last);
    int n = 0;
    for (int i = first; i <= last && i < loop_count; i++) n += loop_hit[i];
    return n;
  endfunction

  function automatic int iterations_hit(int first, int last);
    int n = 0;
    for (int i = first; i <= last && i < loop_count; i++) n += int'(loop_hit[i] > 0);
    return n;
  endfunction

  function automatic int first_hit();
    for (int i = 0; i < loop_count; i++) if (loop_hit[i] > 0) return i;
    return -1;
  endfunction

  function automatic bit [31:0] ctrl_blind();
    return ctrl_mode() | (1 << CTRL_MDP_DISABLE_BIT);
  endfunction

  task automatic need_predictor();
    if (!MDP_EN) fail($sformatf("%s needs a build with MDP_EN = 1", test_name));
  endtask

  task automatic read_pred_wait(output int value);
    bit [31:0] v;
    reg_read(REG_CNT_PRED_WAIT, v);
    value = int'(v);
  endtask

  // the predictor learns the pair, or without one every iteration violates
  task automatic learn();
    run_loop(30);
    if (MDP_EN && !ctrl_value[CTRL_MDP_DISABLE_BIT]) begin
      if (first_hit() < 0) fail("setup: the aliasing loop made no violation to learn from");
      if (hits_between(10, 29) > 0)
        fail($sformatf("predictor still let %0d loads of the aliasing pair violate in iterations 10 to 29",
                       hits_between(10, 29)));
    end else if (iterations_hit(0, 29) < 27)
      fail($sformatf("without prediction only %0d of 30 loop iterations violated", iterations_hit(0, 29)));
  endtask

  task automatic loop_setup();
    make_pools(4, 0);
    all_present();
  endtask

  // blind loop, which must violate far above the target
  task automatic loop_blind(int iterations);
    int waits_before;
    int waits_after;
    int hits;
    int rate;
    read_pred_wait(waits_before);
    run_loop(iterations);
    hits = hits_between(1000, iterations - 1);
    rate = (1000 * hits) / (iterations - 1000);
    $display("target 4, no prediction (%s): %0d violations in %0d iterations after the first 1000",
             MDP_EN ? string'("MDP_DISABLE = 1") : "MDP_EN = 0", hits, iterations - 1000);
    if (rate < 500)
      fail($sformatf("loop without prediction made only %0d violations per 1000 iterations, so it does not test the predictor",
                     rate));
    tick(2);
    read_pred_wait(waits_after);
    if (waits_after != waits_before) fail($sformatf("PRED_WAIT rose by %0d without prediction", waits_after - waits_before));
  endtask

  // target 4
  task automatic t_mdp_loop();
    int iterations = 21000;
    int allowed = (iterations - 1000) / 1000;
    int hits;
    int requests;
    int waits;
    bit [31:0] flushes;
    loop_setup();
    if (MDP_EN) reg_write(REG_CTRL, ctrl_blind());
    loop_blind(3000);
    if (!MDP_EN) return;

    // from reset with the predictor
    end_checks(1, 0);
    start();
    loop_setup();
    requests = st_fr[FLUSH_STORE_LOAD];
    run_loop(iterations, allowed - 1, 1000);
    hits = hits_between(1000, iterations - 1);
    if (loop_pushed < iterations)
      fail($sformatf("target 4 missed: %0d violations after the first 1000 iterations, run stopped at iteration %0d",
                     hits, loop_pushed));
    $display("target 4: %0d violations in %0d iterations after the first 1000 (%0d in the first 1000)", hits,
             iterations - 1000, hits_between(0, 999));
    if (hits > allowed - 1)
      fail($sformatf("target 4 missed: %0d violations in %0d iterations after the first 1000, fewer than %0d needed",
                     hits, iterations - 1000, allowed));
    tick(2);
    read_pred_wait(waits);
    reg_read(REG_CNT_FLUSH_STORE_LOAD, flushes);
    $display("target 4: PRED_WAIT %0d, FLUSH_STORE_LOAD %0d, %0d loads searched before their store's address and retired",
             waits, flushes, loop_waited);
    if (waits < loop_waited)
      fail($sformatf("PRED_WAIT is %0d, but %0d loads searched before their store's address and retired", waits,
                     loop_waited));
    if (int'(flushes) != st_fr[FLUSH_STORE_LOAD] - requests)
      fail($sformatf("FLUSH_STORE_LOAD is %0d, %0d store-load requests were seen", flushes,
                     st_fr[FLUSH_STORE_LOAD] - requests));
  endtask

  // design review: the loads and stores killed by the first flush come back predicted
  task automatic t_mdp_redispatch();
    need_predictor();
    loop_setup();
    group_full = 1;
    run_loop(300);
    if (loop_first_request < 0) fail("setup: the aliasing loop made no violation");
    if (loop_killed_at_first < 2)
      fail($sformatf("setup: only %0d younger ops were dispatched when the first violation was requested",
                     loop_killed_at_first));
    $display("redispatch: first violation in iteration %0d with %0d younger ops in flight, %0d violations of loads dispatched after it",
             first_hit(), loop_killed_at_first, loop_redispatched_hits);
    if (loop_redispatched_hits > 0)
      fail($sformatf("load of iteration %0d, dispatched after the first store-load flush request, violated again",
                     loop_redispatched_first));
    redispatch_rounds();
  endtask

  // Each round takes a new pair, whose first violation is flushed in the cycle of its request (T). The
  // flushed load and the store and load of the next iteration are dispatched again in one group in T+1+gap,
  // so the lookup of T+1 must see the training that enters the write buffer at the end of that cycle.
  task automatic redispatch_rounds();
    int met[4] = '{default: 0};
    fr_delay_max = 0;
    for (int round = 0; round < 12; round++) begin
      int gap = round < 6 ? 0 : (round - 6) / 2 + 1;
      int t0 = cyc;
      int request;
      int victim;
      int flushed;
      int again;
      int redone;
      bit planned;

      // table index 32 + 2 * round for the store and one more for the load, at both table sizes
      loop_pc_store = 64'h8000_0000 | (64'(32 + 2 * round) << 1);
      loop_pc_load = 64'h8000_0000 | (64'(33 + 2 * round) << 1);
      loop_start(4);
      for (int i = 0; i < 4; i++) push_iteration(i);
      loop_pushed = 4;

      // the later stores come late enough to be flushed before their addresses, so the first
      // request names iteration 0
      for (int i = 1; i < 4; i++) prog[slot(loop_first + 2 * i)].addr_delay = 2 * LOOP_STORE_DELAY;
      while (loop_first_request < 0) begin
        tick();
        loop_scan();
        if (cyc - t0 > 500) fail($sformatf("setup: round %0d made no violation", round));
      end
      request = loop_first_request;
      victim = loop_first_seq;
      flushed = last_flush_cyc;
      if (gap > 0) begin
        disp_limit = disp_seq;
        tick(gap);
        disp_limit = NEVER;
      end

      // the group is recorded before a later flush can dispatch it once more
      again = request + 1 + gap;
      while (!prog[slot(victim)].disp && cyc - t0 < 2000) begin
        tick();
        loop_scan();
      end
      planned = flushed == request && victim + 2 < loop_first + 2 * loop_count;
      for (int s = victim; s <= victim + 2 && planned; s++) planned = prog[slot(s)].t_disp == again;
      redone = prog[slot(victim)].t_disp - request;
      while (!program_idle()) begin
        tick();
        loop_scan();
        if (cyc - t0 > 2000) fail($sformatf("round %0d did not finish", round));
      end
      tick(2);
      loop_scan();

      $display("redispatch: round %0d, request in cycle %0d, flushed pair dispatched again in T+%0d%s, %0d violations after the request",
               round, request, redone, planned ? string'("") : " (not as planned)", loop_redispatched_hits);
      if (!planned)
        fail($sformatf("setup: round %0d, the load flushed in cycle %0d and the pair after it were not dispatched again together in T+%0d",
                       round, request, 1 + gap));
      met[gap]++;
      if (loop_redispatched_hits > 0)
        fail($sformatf("round %0d: load of iteration %0d, dispatched again %0d cycles after the store-load request of its pair, violated",
                       round, loop_redispatched_first, 1 + gap));
    end
    loop_pc_store = MDP_PC_STORE;
    loop_pc_load = MDP_PC_LOAD;
    $display("redispatch: rounds dispatched again in T+1, T+2, T+3, T+4: %0d %0d %0d %0d", met[0], met[1], met[2],
             met[3]);
  endtask

  // a trained pair, with the predicted load's address in the cycle after dispatch
  task automatic t_mdp_addr_next();
    int waits_before;
    int waits_after;
    need_predictor();
    loop_setup();
    learn();
    for (int round = 0; round < 6; round++) begin
      int kind = round % 3;
      bit [PA_W-1:0] a = at(round % 4, 8 * round);
      int st;
      int ld;
      int late;
      read_pred_wait(waits_before);
      commit_limit = gen_seq;
      st = push_store(a, SIZE_DOUBLE, urand64());
      prog[slot(st)].pc = MDP_PC_STORE;
      if (kind == 2) prog[slot(st)].addr_hold = 1;
      else wait_sent(st);
      wait_disp(st);
      tick(2);
      ld = push_load(kind == 1 ? a + 8 : a, 2'(urand(0, 3)), 1'(rand32()));
      prog[slot(ld)].pc = MDP_PC_LOAD;
      prog[slot(ld)].port = round % 2;
      wait_sent(ld);
      if (prog[slot(ld)].t_addr != prog[slot(ld)].t_disp + 1) fail("setup: load address not sent in the cycle after dispatch");
      if (kind == 2) begin
        tick(20);
        if (prog[slot(ld)].done) fail("predicted load written back while its store had no address");
        let_addr(st);
        wait_sent(st);
        wait_done(ld, 50);
        late = prog[slot(ld)].t_done - prog[slot(st)].t_addr;
        if (late < 6 || late > 7)
          fail($sformatf("predicted load written back %0d cycles after its store's address, expected 6 or 7", late));
      end else begin
        wait_done(ld, 50);
        if (prog[slot(ld)].t_done != prog[slot(ld)].t_addr + 4)
          fail($sformatf("predicted load %s, address in D+1 (cycle %0d), written back in cycle %0d, expected %0d",
                         kind == 0 ? string'("covered by its predicted store") : "beside its predicted store",
                         prog[slot(ld)].t_addr, prog[slot(ld)].t_done, prog[slot(ld)].t_addr + 4));
      end
      commit_limit = NEVER;
      wait_idle();
      tick(2);
      read_pred_wait(waits_after);
      if (waits_after - waits_before != int'(kind == 2))
        fail($sformatf("PRED_WAIT rose by %0d for a load that %s", waits_after - waits_before,
                       kind == 2 ? string'("waited once for its store") : "did not wait"));
      $display("address in D+1: round %0d, %s, written back %0d cycles after its address", round,
               kind == 0 ? string'("store address known, forward") :
               kind == 1 ? string'("store address known, L1D hit") : "store address late",
               prog[slot(ld)].t_done - prog[slot(ld)].t_addr);
    end
  endtask

  // cycles counted as the clear timer counts them, the first cycle after reset being one
  task automatic wait_count(int count);
    // an idle wait on purpose, which the commit watchdog must not count as a stall
    while (cyc - reset_first_cycle + 1 < count) begin
      last_progress = cyc;
      tick();
    end
  endtask

  task automatic loop_kept(string when);
    run_loop(10);
    if (hits_between(0, 9) > 0) fail($sformatf("predictor forgot the pair %s", when));
  endtask

  task automatic loop_forgot(string when);
    run_loop(10);
    if (loop_hit[0] == 0) fail($sformatf("predictor still knew the pair %s", when));
  endtask

  function automatic bit count_below(int count);
    return cyc - reset_first_cycle + 1 < count;
  endfunction

  // clears at every multiple of MDP_CLEAR cycles after reset, none at MDP_CLEAR 0
  task automatic t_mdp_clear();
    int interval = 5000;
    need_predictor();
    loop_setup();
    reg_write(REG_MDP_CLEAR, interval);
    learn();

    // the loop that finds the pair forgotten also teaches it again
    for (int k = 1; k <= 2; k++) begin
      if (!count_below(k * interval - 600)) fail("setup: learning ran too close to the clear");
      wait_count(k * interval - 400);
      loop_kept($sformatf("before the clear due at cycle %0d after reset", k * interval));
      if (!count_below(k * interval)) fail("setup: loop ran into the clear");
      wait_count(k * interval + 100);
      loop_forgot($sformatf("after the clear due at cycle %0d after reset", k * interval));
    end
    reg_write(REG_MDP_CLEAR, 0);
    wait_count(3 * interval + 100);
    loop_kept("with MDP_CLEAR at 0");
    $display("mdp clear: MDP_CLEAR %0d, pair kept before and forgotten after cycles %0d and %0d after reset, kept past %0d with MDP_CLEAR 0",
             interval, interval, 2 * interval, 3 * interval);
    reg_write(REG_MDP_CLEAR, MDP_CLEAR_RESET);
  endtask

  // a store and a load of the pair, each allocated in its own mode, the store address held
  task automatic mode_round(bit store_blind, bit load_blind, bit expect_wait);
    int st;
    int ld;
    int waits_before;
    int waits_after;
    int requests = st_fr[FLUSH_STORE_LOAD];
    read_pred_wait(waits_before);
    commit_limit = gen_seq;
    reg_write(REG_CTRL, store_blind ? ctrl_blind() : ctrl_mode());
    st = push_store(at(0, 40), SIZE_DOUBLE, urand64());
    prog[slot(st)].pc = MDP_PC_STORE;
    prog[slot(st)].addr_hold = 1;
    wait_disp(st);
    reg_write(REG_CTRL, load_blind ? ctrl_blind() : ctrl_mode());
    ld = push_load(at(0, 40), SIZE_DOUBLE, 0);
    prog[slot(ld)].pc = MDP_PC_LOAD;
    prog[slot(ld)].addr_hold = 1;
    wait_disp(ld);
    reg_write(REG_CTRL, load_blind ? ctrl_mode() : ctrl_blind());
    let_addr(ld);
    wait_sent(ld);
    tick(15);
    if (expect_wait && prog[slot(ld)].done)
      fail($sformatf("load allocated with MDP_DISABLE = %0d did not wait for its set's store allocated with MDP_DISABLE = %0d",
                     load_blind, store_blind));
    if (!expect_wait && !prog[slot(ld)].done)
      fail($sformatf("load allocated with MDP_DISABLE = 1 waited after the bit was cleared"));
    let_addr(st);
    commit_limit = NEVER;
    wait_idle();
    tick(2);
    read_pred_wait(waits_after);
    if (waits_after - waits_before != int'(expect_wait))
      fail($sformatf("PRED_WAIT rose by %0d, %0d loads waited", waits_after - waits_before, expect_wait));
    if (!expect_wait && st_fr[FLUSH_STORE_LOAD] == requests) fail("load that ran ahead of its store was not flushed");
    reg_write(REG_CTRL, ctrl_mode());
  endtask

  // MDP_DISABLE stops prediction of loads allocated while it is set, and training goes on
  task automatic t_mdp_disable();
    int waits_before;
    int waits_after;
    need_predictor();
    loop_setup();
    learn();
    reg_write(REG_CTRL, ctrl_blind());
    read_pred_wait(waits_before);
    run_loop(20);
    tick(2);
    read_pred_wait(waits_after);
    $display("mdp disable: %0d of 20 iterations violated with MDP_DISABLE = 1, PRED_WAIT rose by %0d",
             iterations_hit(0, 19), waits_after - waits_before);
    if (iterations_hit(0, 19) < 18)
      fail($sformatf("only %0d of 20 iterations violated with MDP_DISABLE = 1", iterations_hit(0, 19)));
    if (waits_after != waits_before) fail($sformatf("PRED_WAIT rose by %0d with MDP_DISABLE = 1", waits_after - waits_before));

    reg_write(REG_CTRL, ctrl_mode());
    waits_before = waits_after;
    run_loop(30);
    tick(2);
    read_pred_wait(waits_after);
    $display("mdp disable: %0d violations in 30 iterations after MDP_DISABLE was cleared, PRED_WAIT rose by %0d",
             hits_between(0, 29), waits_after - waits_before);
    if (hits_between(0, 29) > 0) fail("loads of the pair violated after MDP_DISABLE was cleared");
    if (loop_waited < 20) fail($sformatf("setup: only %0d loads searched before their store's address", loop_waited));
    if (waits_after - waits_before < loop_waited)
      fail($sformatf("PRED_WAIT rose by %0d, %0d loads searched before their store's address", waits_after - waits_before,
                     loop_waited));

    // the mode of the load's allocation decides, and a store joins its set in either mode
    mode_round(0, 0, 1);
    mode_round(1, 0, 1);
    mode_round(0, 1, 0);
  endtask

  // PRED_WAIT against the loads that waited for a predicted store
  task automatic t_pred_wait();
    int rounds = 8;
    int waited = 0;
    int flushes = 0;
    int expect_flushes = 0;
    int waits_before;
    int waits_after;
    loop_setup();
    for (int line = 0; line < 4; line++) line_present[line_pool[line]+1] = 1;
    learn();
    read_pred_wait(waits_before);
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 4;
      bit [PA_W-1:0] a = at(round % 4, kind == 3 ? 56 : 8 * (7 - round));
      int earlier = -1;
      int st;
      int covering = -1;
      int ld;
      int other;
      int requests = st_fr[FLUSH_STORE_LOAD];
      commit_limit = gen_seq;

      // kind 1 adds a covering store outside the set, kind 2 an older store of the set, kind 3 crosses a line
      if (kind == 2) earlier = push_store(a, SIZE_DOUBLE, urand64());
      st = push_store(a, SIZE_DOUBLE, urand64());
      if (kind == 1) covering = push_store(a, SIZE_DOUBLE, urand64());
      if (kind == 3) ld = push_load(a + 4, SIZE_DOUBLE, 0);
      else ld = push_load(a, SIZE_WORD, 1'(rand32()));
      other = push_load(at((round + 1) % 4, 8 * (7 - round)), SIZE_DOUBLE, 0);
      if (earlier >= 0) begin
        prog[slot(earlier)].pc = MDP_PC_STORE;
        prog[slot(earlier)].addr_hold = 1;
      end
      prog[slot(st)].pc = MDP_PC_STORE;
      prog[slot(st)].addr_hold = 1;
      if (covering >= 0) prog[slot(covering)].pc = MDP_PC_OTHER;
      prog[slot(ld)].pc = MDP_PC_LOAD;
      prog[slot(other)].pc = MDP_PC_OTHER;
      wait_sent(ld);
      wait_sent(other);
      if (covering >= 0) wait_sent(covering);
      tick(15);
      if (!prog[slot(other)].done) fail("load outside the store set waited for an older store without an address");
      if (MDP_EN && prog[slot(ld)].done) fail("predicted load written back while a store of its set had no address");
      if (!MDP_EN && !prog[slot(ld)].done) fail("load waited for a store without an address in a build without the predictor");

      // the younger store of the set first, so that a predicted load waits a second time
      let_addr(st);
      if (earlier >= 0) begin
        tick(15);
        if (MDP_EN && prog[slot(ld)].done)
          fail("predicted load written back while the older store of its set had no address");
        let_addr(earlier);
      end
      commit_limit = NEVER;
      wait_idle();
      if (MDP_EN) waited += kind == 2 ? 2 : 1;
      else if (kind != 1) expect_flushes++;
      if (st_fr[FLUSH_STORE_LOAD] > requests) flushes++;
    end
    tick(2);
    read_pred_wait(waits_after);
    $display("pred wait: %0d predicted waits, PRED_WAIT rose by %0d, %0d rounds flushed a load", waited,
             waits_after - waits_before, flushes);
    if (waits_after - waits_before != waited)
      fail($sformatf("PRED_WAIT rose by %0d, loads waited %0d times", waits_after - waits_before, waited));
    if (flushes != expect_flushes)
      fail($sformatf("%0d rounds flushed a load, %0d expected", flushes, expect_flushes));

    // conservative mode hides the predicted wait
    begin
      int st;
      int ld;
      bit [31:0] replays_before;
      bit [31:0] replays_after;
      reg_write(REG_CTRL, ctrl_mode() | (1 << CTRL_CONSERVATIVE_BIT));
      read_pred_wait(waits_before);
      reg_read(REG_CNT_REPLAY_ADDR, replays_before);
      commit_limit = gen_seq;
      st = push_store(at(2, 16), SIZE_DOUBLE, urand64());
      ld = push_load(at(2, 16), SIZE_DOUBLE, 0);
      prog[slot(st)].pc = MDP_PC_STORE;
      prog[slot(st)].addr_hold = 1;
      prog[slot(ld)].pc = MDP_PC_LOAD;
      wait_sent(ld);
      tick(15);
      if (prog[slot(ld)].done) fail("load written back in conservative mode while an older store had no address");
      let_addr(st);
      commit_limit = NEVER;
      wait_idle();
      tick(2);
      read_pred_wait(waits_after);
      reg_read(REG_CNT_REPLAY_ADDR, replays_after);
      if (waits_after != waits_before || replays_after - replays_before != 1)
        fail($sformatf("in conservative mode PRED_WAIT rose by %0d and REPLAY_ADDR by %0d, expected 0 and 1",
                       waits_after - waits_before, replays_after - replays_before));
      reg_write(REG_CTRL, ctrl_mode());
    end

    // wrap
    if (MDP_EN) begin
      int st;
      int ld;
      reg_write(REG_CNT_PRED_WAIT, 32'hffff_ffff);
      st = push_store(at(0, 0), SIZE_DOUBLE, urand64());
      ld = push_load(at(0, 0), SIZE_DOUBLE, 0);
      prog[slot(st)].pc = MDP_PC_STORE;
      prog[slot(st)].addr_delay = 20;
      prog[slot(ld)].pc = MDP_PC_LOAD;
      wait_idle();
      tick(2);
      reg_expect(REG_CNT_PRED_WAIT, 0, "PRED_WAIT wrap");
    end
  endtask

  // stores to a new index until the SQ tail reaches target
  task automatic fill_sq_to(int target);
    int count = (target - int'(dp_sq0_idx) + SQ_ENTRIES) % SQ_ENTRIES;
    for (int i = 0; i < count; i++) begin
      int s = push_store(at(3, 8 * (i % 8)), SIZE_DOUBLE, urand64());
      prog[slot(s)].pc = MDP_PC_OTHER;
    end
    wait_idle();
    tick();
    if (int'(dp_sq0_idx) != target) fail($sformatf("setup: SQ tail at %0d, not %0d", dp_sq0_idx, target));
  endtask

  // protocol model case: a stale store-set entry names an SQ index that a younger store now holds
  task automatic t_mdp_stale_index();
    loop_setup();
    learn();

    // an older store of the set without an address holds the load, so the pair is predicted
    begin
      int st;
      int ld;
      commit_limit = gen_seq;
      st = push_store(at(2, 0), SIZE_DOUBLE, urand64());
      ld = push_load(at(1, 0), SIZE_DOUBLE, 0);
      prog[slot(st)].pc = MDP_PC_STORE;
      prog[slot(st)].addr_hold = 1;
      prog[slot(ld)].pc = MDP_PC_LOAD;
      wait_sent(ld);
      tick(15);
      if (MDP_EN && prog[slot(ld)].done) fail("setup: load of the pair did not wait for an older store of its set");
      if (!MDP_EN && !prog[slot(ld)].done) fail("load waited for an older store in a build without the predictor");
      let_addr(st);
      commit_limit = NEVER;
      wait_idle();
    end

    for (int round = 0; round < 3; round++) begin
      int x;
      int k;
      int ld;
      int young;
      x = push_store(at(round % 3, 16), SIZE_DOUBLE, urand64());
      prog[slot(x)].pc = MDP_PC_STORE;
      wait_idle();
      k = prog[slot(x)].idx;
      fill_sq_to(k);

      // rounds 0 and 1 put the younger store in the load's own group, round 2 in the next group
      if (round == 2) group_max = 1;
      else group_full = 1;
      ld = push_load(at(1, 24 + 8 * round), SIZE_DOUBLE, 0);
      young = push_store(at(1, 24 + 8 * round), SIZE_DOUBLE, urand64());
      prog[slot(ld)].pc = MDP_PC_LOAD;
      prog[slot(young)].pc = round == 0 ? MDP_PC_OTHER : MDP_PC_STORE;
      prog[slot(young)].addr_hold = 1;
      wait_disp(young);
      group_max = 4;
      group_full = 0;
      if (prog[slot(young)].idx != k)
        fail($sformatf("setup: younger store in SQ %0d, the set's last store was in SQ %0d", prog[slot(young)].idx, k));
      if (round < 2 && prog[slot(young)].t_disp != prog[slot(ld)].t_disp) fail("setup: load and store not in one group");
      if (round == 2 && prog[slot(young)].t_disp == prog[slot(ld)].t_disp) fail("setup: load and store in one group");
      wait_sent(ld);
      tick(30);
      if (!prog[slot(ld)].done)
        fail($sformatf("load waits on SQ %0d, which its set's last store left and a younger store took", k));
      $display("stale index: round %0d, SQ %0d reused by a younger store, load written back %0d cycles after its address",
               round, k, prog[slot(ld)].t_done - prog[slot(ld)].t_addr);
      let_addr(young);
      wait_idle();
    end
  endtask

  // random programs on eight pcs, so that sets form, merge and are cleared under traffic
  task automatic t_rand_mdp();
    int ops = 4000;
    int waits;
    int toggles = 0;
    int t0 = cyc;
    noisy();
    make_pools(urand(3, 6), 0);
    presence_random();
    next_pos = urand(0, 511);
    pc_pool = 8;
    pct_late_store = 40;
    pml_flush = 4;
    pml_coh = 10;
    reg_write(REG_MDP_CLEAR, urand(500, 3000));
    gen_random = 1;
    gen_target = st_loads + st_stores + ops;
    while (st_loads + st_stores < gen_target) begin
      if (cyc - t0 > 40 * ops + 20000) fail("random program did not finish");
      tick(urand(100, 400));
      reg_write(REG_CTRL, pct(30) ? ctrl_blind() : ctrl_mode());
      toggles++;
    end
    gen_random = 0;
    reg_write(REG_CTRL, ctrl_mode());
    wait_idle();
    tick(2);
    read_pred_wait(waits);
    $display("rand mdp: %0d store-load flush requests, PRED_WAIT %0d, %0d CTRL writes", st_fr[FLUSH_STORE_LOAD], waits,
             toggles);
    if (MDP_EN && waits == 0) fail("no load waited for a predicted store");
    if (!MDP_EN && waits != 0) fail($sformatf("PRED_WAIT is %0d in a build without the predictor", waits));
  endtask

  // register fields in every build
  task automatic t_regs_fields();
    bit [31:0] build;
    bit [31:0] clear_values[5];
    bit [31:0] v;
    clear_values = '{0, 1, 32'hffff_ffff, 32'h8000_0000, rand32()};
    build = (LQ_ENTRIES << BUILD_LQ_LSB) | (SQ_ENTRIES << BUILD_SQ_LSB) | (SB_ENTRIES << BUILD_SB_LSB) |
        (MDP_EN << BUILD_MDP_EN_BIT) | (SB_COALESCE << BUILD_COALESCE_BIT) | (BUILD_VERSION << BUILD_VERSION_LSB);
    reg_read(REG_BUILD, v);
    $display("build: BUILD %h, MDP_EN %0d, SB_COALESCE %0d", v, v[BUILD_MDP_EN_BIT], v[BUILD_COALESCE_BIT]);
    if (v !== build) fail($sformatf("BUILD reads %h, this build gives %h", v, build));

    for (int value = 0; value < 8; value++) begin
      reg_write(REG_CTRL, 32'(value));
      reg_expect(REG_CTRL, 32'(value), "CTRL bits 2:0");
    end
    foreach (clear_values[i]) begin
      reg_write(REG_MDP_CLEAR, clear_values[i]);
      reg_expect(REG_MDP_CLEAR, clear_values[i], "MDP_CLEAR");
    end
    reg_write(REG_BUILD, ~build);
    reg_expect(REG_BUILD, build, "BUILD after a write");
    reg_write(REG_BUILD, 0);
    reg_expect(REG_BUILD, build, "BUILD after a write");
    v = rand32();
    reg_write(REG_CNT_PRED_WAIT, v);
    reg_expect(REG_CNT_PRED_WAIT, v, "PRED_WAIT write");

    // reset restores every field
    reg_write(REG_CTRL, 32'h6);
    reg_write(REG_MDP_CLEAR, 32'h1234);
    do_reset();
    reg_expect(REG_CTRL, 0, "CTRL after reset");
    reg_expect(REG_MDP_CLEAR, MDP_CLEAR_RESET, "MDP_CLEAR after reset");
    reg_expect(REG_CNT_PRED_WAIT, 0, "PRED_WAIT after reset");
    reg_expect(REG_BUILD, build, "BUILD after reset");
    reg_write(REG_CTRL, ctrl_mode());

    // a short program in the build's reset mode
    make_pools(4, 0);
    all_present();
    run_random(200);
  endtask

  // trainings in consecutive cycles, each pair at its own table indices
  int wbuf_offsets[$];
  int wbuf_kept_total;
  int wbuf_dropped_total;

  function automatic bit [63:0] wbuf_pc(int index);
    return 64'h8000_0000 | (64'(index) << 1);
  endfunction

  function automatic string wbuf_pattern(bit kept[8], int pairs);
    string text = "";
    for (int i = 0; i < pairs; i++) text = {text, kept[i] ? "K" : "D"};
    return text;
  endfunction

  // Pair i resolves in cycle t0 + wbuf_offsets[i] and is older than pair i-1, so the held request moves
  // to an older load each time. A flush at the oldest store, flush_gap cycles after the last request,
  // dispatches every pair again with the store addresses held.
  task automatic wbuf_round(int round, int flush_gap, output string pattern);
    int pairs = wbuf_offsets.size();
    int base = 16 * round;
    int st[8];
    int ld[8];
    bit kept[8];
    int named[8];
    int log_first;
    int log_second;
    int t0;
    int last_request;
    int flush_cyc;
    int waits_before;
    int waits_after;
    int requests_before = st_fr[FLUSH_STORE_LOAD];
    int kept_count = 0;
    bit [31:0] count_before;
    bit [31:0] count_after;
    read_pred_wait(waits_before);
    reg_read(REG_CNT_FLUSH_STORE_LOAD, count_before);

    commit_limit = gen_seq;
    fr_hold = 1;
    for (int i = pairs - 1; i >= 0; i--) begin
      bit [PA_W-1:0] a = at(i % 4, 16 * (round % 4) + 8 * (i / 4));
      bit [1:0] size = 2'(urand(0, 3));
      st[i] = push_store(a, SIZE_DOUBLE, urand64());
      ld[i] = push_load(a + PA_W'(nbytes(size) * urand(0, 8 / nbytes(size) - 1)), size, 1'($urandom));
      prog[slot(st[i])].pc = wbuf_pc(base + 2 * i);
      prog[slot(st[i])].addr_hold = 1;
      prog[slot(ld[i])].pc = wbuf_pc(base + 2 * i + 1);
    end
    for (int i = 0; i < pairs; i++) wait_done(ld[i], 200);
    tick(2);

    // store addresses in the planned cycles
    log_first = fr_log.size();
    t0 = cyc;
    for (int c = 0; c <= wbuf_offsets[pairs-1]; c++) begin
      for (int i = 0; i < pairs; i++) if (wbuf_offsets[i] == c) let_addr(st[i]);
      tick();
    end
    for (int i = 0; i < pairs; i++) begin
      prog[slot(st[i])].addr_hold = 1;
      if (prog[slot(st[i])].t_addr != t0 + wbuf_offsets[i])
        fail($sformatf("setup: round %0d, store address of pair %0d in cycle %0d, planned for %0d", round, i,
                       prog[slot(st[i])].t_addr, t0 + wbuf_offsets[i]));
    end

    // the flush at the oldest store comes flush_gap cycles after the planned last request, while it is held
    while (fr_log.size() == log_first && cyc <= t0 + wbuf_offsets[0] + 4) tick();
    if (fr_log.size() == log_first) fail($sformatf("round %0d: no flush request for the first store", round));
    last_request = fr_log[log_first].cyc + wbuf_offsets[pairs-1] - wbuf_offsets[0];
    if (last_request + flush_gap > cyc) tick(last_request + flush_gap - cyc);
    flush_cyc = cyc;
    flush_drop = 0;
    flush_at = st[pairs-1];
    tick();
    if (last_flush_cyc != flush_cyc || flush_cyc != last_request + flush_gap)
      fail($sformatf("setup: round %0d, flush in cycle %0d, planned for %0d", round, last_flush_cyc,
                     last_request + flush_gap));

    // one request for each pair, in the planned cycles
    if (fr_log.size() != log_first + pairs)
      fail($sformatf("round %0d: %0d flush requests for %0d stores resolved past younger loads", round,
                     fr_log.size() - log_first, pairs));
    for (int i = 0; i < pairs; i++) begin
      fr_rec_t r = fr_log[log_first+i];
      if (r.cause != FLUSH_STORE_LOAD || r.rob != prog[slot(ld[i])].rob)
        fail($sformatf("round %0d: request %0d names rob %0d with cause %0d, expected the load of pair %0d (rob %0d)",
                       round, i, r.rob, r.cause, i, prog[slot(ld[i])].rob));
      if (r.cyc - fr_log[log_first].cyc != wbuf_offsets[i] - wbuf_offsets[0])
        fail($sformatf("setup: round %0d, request %0d in cycle %0d, planned for %0d", round, i, r.cyc,
                       fr_log[log_first].cyc + wbuf_offsets[i] - wbuf_offsets[0]));
      kept[i] = training_kept(log_first + i);
      kept_count += kept[i];
    end
    pattern = wbuf_pattern(kept, pairs);
    for (int i = 0; i < pairs; i++) begin
      wait_disp(ld[i], 50);
      wait_sent(ld[i], 50);
    end
    tick(20);

    // a kept pair's load waits for its held store, a dropped pair's load is not predicted
    for (int i = 0; i < pairs; i++) begin
      if (kept[i] && prog[slot(ld[i])].done)
        fail($sformatf("round %0d (%s): load of pair %0d written back while its store had no address, though the training of its request in cycle %0d was kept",
                       round, pattern, i, fr_log[log_first+i].cyc));
      if (!kept[i] && !prog[slot(ld[i])].done)
        fail($sformatf("round %0d (%s): load of pair %0d waits for its store, though the training of its request in cycle %0d was dropped",
                       round, pattern, i, fr_log[log_first+i].cyc));
    end

    // youngest store first, so that every new violation replaces the held request
    log_second = fr_log.size();
    for (int i = 0; i < pairs; i++) begin
      let_addr(st[i]);
      wait_sent(st[i], 50);
      tick(6);
    end
    tick(10);
    named = '{default: 0};
    for (int e = log_second; e < fr_log.size(); e++) begin
      int pair = -1;
      for (int i = 0; i < pairs; i++) if (fr_log[e].rob == prog[slot(ld[i])].rob) pair = i;
      if (pair < 0 || fr_log[e].cause != FLUSH_STORE_LOAD)
        fail($sformatf("round %0d: request for rob %0d with cause %0d after the pairs were dispatched again", round,
                       fr_log[e].rob, fr_log[e].cause));
      else named[pair]++;
    end
    for (int i = 0; i < pairs; i++) begin
      if (kept[i] && named[i] > 0)
        fail($sformatf("round %0d (%s): load of pair %0d, whose training was kept, violated again", round, pattern, i));
      if (kept[i] && !prog[slot(ld[i])].done)
        fail($sformatf("round %0d (%s): load of pair %0d not written back 16 cycles after its store's address", round,
                       pattern, i));
      if (!kept[i] && named[i] == 0)
        fail($sformatf("round %0d (%s): load of pair %0d, whose training was dropped, was not flushed when its store's address came",
                       round, pattern, i));
    end

    // the loads wait out the store addresses of the flush that answers the last request
    for (int i = 0; i < pairs; i++) prog[slot(ld[i])].addr_hold = 1;
    fr_hold = 0;
    if (fr_valid) begin
      int t1 = cyc;
      while (last_flush_cyc <= flush_cyc) begin
        if (cyc - t1 > 20) fail($sformatf("round %0d: held request not answered", round));
        tick();
      end
    end
    for (int i = 0; i < pairs; i++) begin
      wait_disp(st[i], 50);
      wait_sent(st[i], 50);
    end
    for (int i = 0; i < pairs; i++) let_addr(ld[i]);
    commit_limit = NEVER;
    wait_idle();
    tick(2);

    read_pred_wait(waits_after);
    reg_read(REG_CNT_FLUSH_STORE_LOAD, count_after);
    $display("write buffer: round %0d, requests in cycles T+%s, flush in T+%0d, %s, PRED_WAIT rose by %0d", round,
             wbuf_text(), last_request + flush_gap - fr_log[log_first].cyc, pattern, waits_after - waits_before);
    if (waits_after - waits_before != kept_count)
      fail($sformatf("round %0d (%s): PRED_WAIT rose by %0d, %0d kept pairs waited once each", round, pattern,
                     waits_after - waits_before, kept_count));
    if (int'(count_after - count_before) != st_fr[FLUSH_STORE_LOAD] - requests_before)
      fail($sformatf("round %0d: FLUSH_STORE_LOAD rose by %0d, %0d store-load requests were output", round,
                     count_after - count_before, st_fr[FLUSH_STORE_LOAD] - requests_before));
    wbuf_kept_total += kept_count;
    wbuf_dropped_total += pairs - kept_count;
  endtask

  function automatic string wbuf_text();
    string text = "";
    foreach (wbuf_offsets[i]) text = {text, i > 0 ? "," : "", $sformatf("%0d", wbuf_offsets[i] - wbuf_offsets[0])};
    return text;
  endfunction

  // the drop rule of the training write buffer: requests in T, T+1, T+2, T+4 and T+5, then bursts
  task automatic t_mdp_write_buffer();
    int rounds = MDP_ENTRIES / 16 < 8 ? MDP_ENTRIES / 16 : 8;
    // dp_ready needs two free SQ entries also for a group without stores, so the reduced SQ takes six pairs
    int most = SQ_ENTRIES > 8 ? 8 : SQ_ENTRIES - 2;
    string pattern;
    need_predictor();
    loop_setup();
    wbuf_kept_total = 0;
    wbuf_dropped_total = 0;

    wbuf_offsets = '{0, 1, 2, 4, 5};
    wbuf_round(0, 2, pattern);
    if (pattern != "KKKKD")
      fail($sformatf("write buffer model gives %s for the example of the specification, KKKKD expected", pattern));

    wbuf_offsets = '{0, 1, 2, 3, 4, 5};
    wbuf_round(1, 0, pattern);

    wbuf_offsets = '{0};
    for (int i = 1; i < most; i++) wbuf_offsets.push_back(i);
    wbuf_round(2, 1, pattern);

    // random gaps of one to four cycles between the requests
    for (int round = 3; round < rounds; round++) begin
      int pairs = urand(3, most);
      wbuf_offsets = '{0};
      for (int i = 1; i < pairs; i++) wbuf_offsets.push_back(wbuf_offsets[i-1] + (pct(60) ? 1 : urand(2, 4)));
      wbuf_round(round, urand(0, 4), pattern);
    end
    $display("write buffer: %0d trainings kept and %0d dropped in %0d rounds", wbuf_kept_total, wbuf_dropped_total,
             rounds);
  endtask

  function automatic bit mdp_test_owns(string name);
    case (name)
      "mdp_loop", "mdp_redispatch", "mdp_addr_next", "mdp_clear", "mdp_disable", "pred_wait", "mdp_stale_index",
          "rand_mdp_spec", "regs_fields", "mdp_write_buffer":
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit mdp_test_speculative(string name);
    return 1;
  endfunction

  task automatic run_mdp_test(string name);
    case (name)
      "mdp_loop": t_mdp_loop();
      "mdp_redispatch": t_mdp_redispatch();
      "mdp_addr_next": t_mdp_addr_next();
      "mdp_clear": t_mdp_clear();
      "mdp_disable": t_mdp_disable();
      "pred_wait": t_pred_wait();
      "mdp_stale_index": t_mdp_stale_index();
      "rand_mdp_spec": t_rand_mdp();
      "regs_fields": t_regs_fields();
      "mdp_write_buffer": t_mdp_write_buffer();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
