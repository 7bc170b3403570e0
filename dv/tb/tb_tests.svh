  int reset_first_cycle;
  int loads_at_reset;
  int stores_at_reset;

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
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
    if (addr == REG_CTRL) begin
      ctrl_value = data;
      ctrl_write_cyc = cyc - 1;
      ctrl_log.push_back('{cyc - 1, data});
    end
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

  // reset is released just after an edge, as a synchronizer output would be
  task automatic do_reset(int cycles = 5);
    @(posedge clk);
    #3 rst_n = 1'b0;
    ctrl_value = 0;
    ctrl_write_cyc = -1;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    reset_first_cycle = cyc;
    loads_at_reset = st_loads;
    stores_at_reset = st_stores;
  endtask

  function automatic void quiet();
    gen_random = 0;
    gen_target = 0;
    pct_load = 55;
    pct_misaligned = 0;
    pml_cross = 0;
    pml_fault = 0;
    pml_error_load = 0;
    pct_rob_gap = 0;
    group_max = 4;
    group_full = 0;
    pct_dispatch_idle = 0;
    pct_commit_idle = 0;
    pct_commit_cut = 0;
    disp_limit = NEVER;
    commit_limit = NEVER;
    pml_flush = 0;
    flush_at = -1;
    flush_drop = 0;
    fr_delay_max = 4;
    fr_hold = 0;
    addr_delay_min = 1;
    addr_delay_max = 1;
    data_delay_min = 1;
    data_delay_max = 1;
    pct_agu_idle = 0;
    all_hit = 0;
    pct_present = 100;
    mshr_count = 4;
    fill_min = 4;
    fill_max = 12;
    fill_manual = 0;
    pct_conflict = 0;
    pct_lane_stall = 0;
    pct_lane1_stall = 0;
    lane_hold = 0;
    lane1_hold = 0;
    conflict_force = '{0, 0};
    pml_coh = 0;
    coh_force = 0;
    coh_next_line = -1;
    remote_next = 0;
    non_alias = 0;
    pct_late_store = 0;
    pct_remote_load = 0;
    req_log_on = 1;
    req_log.delete();
    wb_log.delete();
    fr_log.delete();
  endfunction

  function automatic void noisy();
    pct_load = urand(45, 65);
    pct_rob_gap = 30;
    rob_gap_max = 3;
    pct_dispatch_idle = urand(0, 30);
    pct_commit_idle = urand(0, 30);
    pct_commit_cut = 20;
    addr_delay_min = 1;
    addr_delay_max = urand(2, 12);
    data_delay_min = 1;
    data_delay_max = urand(2, 16);
    pct_agu_idle = urand(0, 20);
    pct_present = urand(20, 80);
    mshr_count = urand(1, 8);
    fill_min = 3;
    fill_max = urand(8, 60);
    pct_conflict = urand(0, 15);
    pct_lane_stall = urand(0, 40);
    pct_lane1_stall = urand(0, 50);
    req_log_on = 0;
  endfunction

  function automatic bit [31:0] ctrl_mode();
    return (32'(conservative) << CTRL_CONSERVATIVE_BIT) | (32'(!coalesce_on) << CTRL_COALESCE_DISABLE_BIT);
  endfunction

  // the reset value is written as well, so every test takes the same cycles whatever its mode
  task automatic start();
    quiet();
    do_reset();
    reg_write(REG_CTRL, ctrl_mode());
  endtask

  function automatic bit [PA_W-1:0] at(int line, int offset);
    return PA_W'((line_pool[line] <<< 6) + offset);
  endfunction

  function automatic void hold(int s);
    prog[slot(s)].addr_hold = 1;
    prog[slot(s)].data_hold = 1;
  endfunction

  function automatic void let_addr(int s);
    prog[slot(s)].addr_hold = 0;
  endfunction

  function automatic void let_data(int s);
    prog[slot(s)].data_hold = 0;
  endfunction

  function automatic void let_all(int s);
    prog[slot(s)].addr_hold = 0;
    prog[slot(s)].data_hold = 0;
  endfunction

  function automatic void all_present();
    line_present.delete();
    foreach (line_pool[i]) line_present[line_pool[i]] = 1;
  endfunction

  task automatic wait_disp(int s, int limit = 300);
    int t0 = cyc;
    while (!prog[slot(s)].disp) begin
      if (cyc - t0 > limit) fail($sformatf("op %0d not dispatched after %0d cycles", s, limit));
      tick();
    end
  endtask

  task automatic wait_done(int s, int limit = 500);
    int t0 = cyc;
    while (!prog[slot(s)].done) begin
      if (cyc - t0 > limit) fail($sformatf("op %0d (rob %0d) has no result after %0d cycles", s,
                                           prog[slot(s)].rob, limit));
      tick();
    end
  endtask

  task automatic wait_sent(int s, int limit = 300);
    int t0 = cyc;
    while (!prog[slot(s)].addr_sent || (takes_data(s) && !prog[slot(s)].data_sent && !prog[slot(s)].data_hold)) begin
      if (cyc - t0 > limit) fail($sformatf("op %0d not sent after %0d cycles", s, limit));
      tick();
    end
  endtask

  task automatic wait_retired(int s, int limit = 1000);
    int t0 = cyc;
    while (ret_seq <= s) begin
      if (cyc - t0 > limit) fail($sformatf("op %0d not committed after %0d cycles", s, limit));
      tick();
    end
  endtask

  task automatic wait_idle(int limit = 20000);
    int t0 = cyc;
    while (!program_idle()) begin
      if (cyc - t0 > limit) fail($sformatf("program not finished after %0d cycles, op %0d of %0d committed",
                                           limit, ret_seq, gen_seq));
      tick();
    end
  endtask

  task automatic check_memory();
    foreach (mem_ref[k])
      if (l1_dw(k) != mem_ref[k])
        fail($sformatf("memory at dw %h holds %h, program order gives %h", k, l1_dw(k), mem_ref[k]));
    foreach (mem_l1[k])
      if (ref_dw(k) != mem_l1[k])
        fail($sformatf("memory at dw %h holds %h, program order gives %h", k, mem_l1[k], ref_dw(k)));
  endtask

  task automatic check_counts();
    reg_expect(REG_CNT_LOADS, 32'(st_loads - loads_at_reset), "LOADS counter");
    reg_expect(REG_CNT_STORES, 32'(st_stores - stores_at_reset), "STORES counter");
  endtask

  // fill both queues with held ops, the number taken shows the free entries
  task automatic probe_empty();
    int first = gen_seq;
    int last = -1;
    int same = 0;
    int t0 = cyc;
    commit_limit = first;
    group_max = 4;
    group_full = 1;
    pct_dispatch_idle = 0;
    pml_flush = 0;
    for (int g = 0; g < SQ_ENTRIES / 2 + 2; g++) begin
      hold(push_load(at(0, 0), SIZE_DOUBLE, 0));
      hold(push_load(at(0, 8), SIZE_DOUBLE, 0));
      hold(push_store(at(1, 0), SIZE_DOUBLE, urand64()));
      hold(push_store(at(1, 8), SIZE_DOUBLE, urand64()));
    end
    while (same < 10) begin
      tick();
      if (disp_seq == last) same++;
      else begin
        same = 0;
        last = disp_seq;
      end
      if (cyc - t0 > 2000) fail("queue probe did not settle");
    end
    if (disp_seq - first != 2 * SQ_ENTRIES)
      fail($sformatf("empty queues took %0d probe ops, %0d expected", disp_seq - first, 2 * SQ_ENTRIES));
    flush_drop = 1;
    flush_at = first;
    tick(3);
    flush_drop = 0;
    commit_limit = NEVER;
    group_full = 0;
    if (gen_seq != first || disp_seq != first) fail("queue probe flush left ops behind");
    tick(3);
  endtask

  task automatic end_checks(bit counts = 1, bit probe = 1);
    gen_random = 0;
    wait_idle();
    tick(4);
    check_memory();
    if (counts) check_counts();
    if (probe) probe_empty();
  endtask

  task automatic print_stats();
    string h = "";
    int total = 0;
    foreach (lat_hist[i]) total += lat_hist[i];
    $display("stats: loads %0d stores %0d exceptions %0d flushes %0d (oldest %0d, requested %0d) coherence %0d",
             st_loads, st_stores, st_exc, st_flush, st_flush_head, st_flush_request, st_coh);
    $display("stats: l1d refusals %0d no-mshr %0d errors %0d, drain pairs %0d, lane 1 held %0d, two writebacks %0d",
             st_conflicts, st_nomshr, st_errors, st_drain_pairs, st_lane1_held, st_wb_both);
    $display("stats: store buffer merges %0d, refused %0d, COALESCE_DISABLE %0d at the start", st_merges,
             st_merges_refused, int'(!coalesce_on));
    $display("stats: loads checked at 4 cycles: %0d l1d hits, %0d full forwards", st_fast_hit, st_fast_fwd);
    $display("stats: flush requests %0d store-load %0d load-load, remote writes %0d, remote loads %0d, late store checks %0d",
             st_fr[0], st_fr[1], st_remote_writes, st_remote_loads, st_late_checks);
    for (int i = 4; i < 15; i++) h = {h, $sformatf(" %0d:%0d", i, lat_hist[i])};
    h = {h, $sformatf(" 15+:%0d", lat_hist[15])};
    $display("stats: address to writeback cycles of %0d loads:%s", total, h);
    $display("stats: %0d directed ops with predictor indices in turn, %0d on a marked index, %0d of %0d indices marked",
             own_pc_count, own_pc_shared, marked_indices(), MDP_ENTRIES);
  endtask

  task automatic run_random(int ops);
    int t0 = cyc;
    gen_random = 1;
    gen_target = st_loads + st_stores + ops;
    while (st_loads + st_stores < gen_target) begin
      if (cyc - t0 > 40 * ops + 20000) fail("random program did not finish");
      tick();
    end
    gen_random = 0;
  endtask

  // tests
  task automatic t_smoke();
    make_pools(4, 0);
    all_hit = 1;
    run_random(300);
  endtask

  task automatic t_rand(int level, bit spec = 0);
    noisy();
    make_pools(urand(3, 16), 2);
    if (spec) begin
      add_page_pair();
      pct_late_store = 25;
      if (level >= 1) begin
        make_remote(2);
        pct_remote_load = 15;
      end
    end
    presence_random();
    next_pos = urand(0, 511);
    if (level >= 1) begin
      pct_misaligned = 10;
      pml_cross = 8;
      pml_fault = 6;
      pml_error_load = 10;
      pml_flush = 8;
      pml_coh = 20;
    end
    if (level == 2) begin
      pml_flush = 60;
      pct_flush_head = 30;
    end
    if (level == 3) begin
      pct_misaligned = 40;
      pml_cross = 40;
      pml_flush = 2;
    end
    if (level == 4) pml_cross = 0;
    run_random(level == 2 ? 2000 : 3000);
  endtask

  // same-address loads of lines that other harts write
  task automatic t_rand_remote();
    noisy();
    make_pools(urand(3, 6), 0);
    make_remote(2);
    presence_random();
    next_pos = urand(0, 511);
    pct_late_store = 20;
    pct_remote_load = 50;
    pml_coh = 60;
    pml_flush = 4;
    fr_delay_max = 6;
    run_random(2500);
    if (st_remote_writes < 10 || st_remote_loads < 500)
      fail($sformatf("only %0d remote writes and %0d remote loads", st_remote_writes, st_remote_loads));
  endtask

  task automatic t_rand_nonalias();
    make_pools(4, 0);
    all_hit = 1;
    non_alias = 1;
    stream_line = line_pool[0] + 4096;
    pct_rob_gap = 20;
    rob_gap_max = 2;
    next_pos = urand(0, 511);
    addr_delay_max = 4;
    data_delay_max = 4;
    run_random(4000);
  endtask

  // two loads and a store in each triple
  // a load refused on a bank conflict takes another address slot when it is reissued
  task automatic t_throughput();
    int ops = 100000;
    int t0;
    int refusals0;
    int cycles;
    real used;
    make_pools(4, 0);
    all_hit = 1;
    non_alias = 1;
    stream_line = line_pool[0] + 4096;
    req_log_on = 0;
    group_full = 1;
    t0 = cyc;
    refusals0 = st_conflicts;
    while (st_loads + st_stores < ops) begin
      while (gen_seq - disp_seq < 12 && (gen_seq < ops)) begin
        int kinds = urand(0, 2);
        for (int k = 0; k < 3; k++) begin
          bit [1:0] size = 2'(urand(0, 3));
          longint line = stream_line++;
          bit [PA_W-1:0] a = PA_W'((line <<< 6) + urand(0, 64 / nbytes(size) - 1) * nbytes(size));
          if (k == kinds) void'(push_store(a, size, urand64()));
          else void'(push_load(a, size, 1'(rand32())));
        end
      end
      if (cyc - t0 > 20 * ops) fail("throughput run did not finish");
      tick();
    end
    wait_idle();
    cycles = xfer_last - xfer_first + 1;
    used = 100.0 * xfer_count / (3.0 * cycles);
    $display("throughput: %0.2f%% of two-load, one-store slots over %0d ops (%0d transfers in %0d cycles, %0d bank refusals)",
             used, ops, xfer_count, cycles, st_conflicts - refusals0);
    if (used < 95.0) fail($sformatf("throughput %0.2f%% is below 95%%", used));
  endtask

  task automatic t_fwd_full();
    int st;
    int lds[$];
    bit [63:0] v = urand64();
    make_pools(4, 0);
    all_present();
    line_present[line_pool[1]] = 0;

    // every load inside a doubleword store
    for (int line = 0; line < 2; line++) begin
      lds.delete();
      commit_limit = gen_seq;
      st = push_store(at(line, 16), SIZE_DOUBLE, v);
      for (int size = 0; size < 4; size++)
        for (int off = 0; off < 8; off += nbytes(2'(size))) begin
          int s = push_load(at(line, 16 + off), 2'(size), 1'(rand32()));
          hold(s);
          lds.push_back(s);
        end
      wait_sent(st);
      tick(2);
      foreach (lds[i]) let_addr(lds[i]);
      foreach (lds[i]) wait_done(lds[i]);
      commit_limit = NEVER;
      wait_idle();
      v = urand64();
    end

    // narrower and misaligned stores
    commit_limit = gen_seq;
    st = push_store(at(2, 4), SIZE_WORD, urand64());
    wait_sent(st);
    lds.delete();
    lds.push_back(push_load(at(2, 6), SIZE_BYTE, 1));
    lds.push_back(push_load(at(2, 4), SIZE_HALF, 0));
    st = push_store(at(3, 7), SIZE_HALF, urand64());
    lds.push_back(push_load(at(3, 8), SIZE_BYTE, 1));
    lds.push_back(push_load(at(3, 7), SIZE_HALF, 1));
    foreach (lds[i]) hold(lds[i]);
    wait_sent(st);
    tick(2);
    foreach (lds[i]) let_addr(lds[i]);
    foreach (lds[i]) wait_done(lds[i]);
    commit_limit = NEVER;
    wait_idle();
    if (st_fast_fwd < 2 * 15 + 4) fail($sformatf("only %0d loads were seen forwarding at 4 cycles", st_fast_fwd));
  endtask

  // partly covering store
  task automatic t_fwd_partial();
    int st;
    int ld;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 3; round++) begin
      commit_limit = gen_seq;
      case (round)
        0: st = push_store(at(0, 3), SIZE_BYTE, urand64());
        1: st = push_store(at(0, 6), SIZE_WORD, urand64());
        default: st = push_store(at(0, 12), SIZE_HALF, urand64());
      endcase
      ld = push_load(at(0, round == 2 ? 8 : 0), SIZE_DOUBLE, 0);
      hold(ld);
      wait_sent(st);
      tick(2);
      let_addr(ld);
      lane_hold = 1;
      tick(20);
      if (prog[slot(ld)].done) fail("load finished while a partly overlapping store was still in the SQ");
      commit_limit = NEVER;
      tick(10);
      if (prog[slot(ld)].done) fail("load finished while a partly overlapping store was in the store buffer");
      lane_hold = 0;
      wait_done(ld);
      if (prog[slot(ld)].t_done <= prog[slot(st)].t_drain[prog[slot(st)].n_parts-1])
        fail($sformatf("load written back in cycle %0d, the store drained in cycle %0d", prog[slot(ld)].t_done,
                       prog[slot(st)].t_drain[prog[slot(st)].n_parts-1]));
      wait_idle();
    end
  endtask

  // load spanning two stores
  task automatic t_fwd_span();
    int s1;
    int ld;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 3; round++) begin
      commit_limit = gen_seq;
      case (round)
        0: begin
          void'(push_store(at(1, 0), SIZE_HALF, urand64()));
          s1 = push_store(at(1, 2), SIZE_HALF, urand64());
          ld = push_load(at(1, 0), SIZE_WORD, 1);
        end
        1: begin
          void'(push_store(at(1, 8), SIZE_WORD, urand64()));
          s1 = push_store(at(1, 12), SIZE_WORD, urand64());
          ld = push_load(at(1, 8), SIZE_DOUBLE, 0);
        end
        default: begin
          void'(push_store(at(2, 6), SIZE_HALF, urand64()));
          s1 = push_store(at(2, 8), SIZE_HALF, urand64());
          ld = push_load(at(2, 6), SIZE_WORD, 0);
        end
      endcase
      hold(ld);
      wait_sent(s1);
      tick(2);
      let_addr(ld);
      tick(15);
      if (prog[slot(ld)].done) fail("load spanning two stores finished before they committed");
      commit_limit = NEVER;
      wait_done(ld);
      if (prog[slot(ld)].t_done <= prog[slot(s1)].t_drain[0])
        fail("load spanning two stores written back before the younger store drained");
      wait_idle();
    end
  endtask

  // store buffer forwarding
  task automatic t_fwd_sb();
    int st;
    int ld;
    int t;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      lane_hold = 1;
      st = push_store(at(0, 8 * round), SIZE_DOUBLE, urand64());
      ld = push_load(at(0, 8 * round + (round & 1) * 4), round < 2 ? SIZE_WORD : SIZE_DOUBLE, 1);
      hold(ld);
      wait_retired(st);
      tick(3);
      if (round < 2) begin
        let_addr(ld);
        wait_done(ld);
        lane_hold = 0;
      end else begin
        // address transfer in cycle t, drain in t+1 (S1) or in t (S0)
        let_addr(ld);
        t = cyc;
        if (round == 3) lane_hold = 0;
        tick();
        lane_hold = 0;
        wait_done(ld);
        if (prog[slot(ld)].t_addr != t)
          fail($sformatf("setup: load address went in cycle %0d, not %0d", prog[slot(ld)].t_addr, t));
        if (prog[slot(st)].t_drain[0] != t + (round == 2 ? 1 : 0))
          fail($sformatf("setup: drain in cycle %0d, load address in cycle %0d", prog[slot(st)].t_drain[0], t));
        if (prog[slot(ld)].t_done != t + 4)
          fail($sformatf("load with a drain in its %s written back in cycle %0d, expected %0d",
                         round == 2 ? "S1" : "S0", prog[slot(ld)].t_done, t + 4));
      end
      wait_idle();
    end
    if (st_fast_fwd < 2) fail("no load was seen forwarding from the store buffer");
  endtask

  function automatic bit forwarded_in_time(int s, int pipe);
    return prog[slot(s)].done && !prog[slot(s)].exc && prog[slot(s)].done_pipe == pipe &&
        prog[slot(s)].t_done == prog[slot(s)].t_addr + 4;
  endfunction

  // store buffer forwarding on load pipe 1
  task automatic t_fwd_sb_pipe1();
    int checked = 0;
    make_pools(4, 0);
    all_present();
    line_present[line_pool[1]] = 0;
    for (int round = 0; round < 10; round++) begin
      bit beside = round >= 5;
      int stores[$];
      int lds[$];
      bit [1:0] size;
      int first;
      bit [PA_W-1:0] base[2];
      case (round % 5)
        0, 1: begin
          size = SIZE_DOUBLE;
          first = 0;
        end
        2: begin
          size = SIZE_WORD;
          first = 4;
        end
        3: begin
          size = SIZE_WORD;
          first = 1;
        end
        default: begin
          size = SIZE_BYTE;
          first = 7;
        end
      endcase
      base[1] = at(round % 5 < 2 ? round % 5 : 2, 8 * urand(0, 7));
      base[0] = at(3, 8 * urand(0, 7));

      // every load inside the store, both signs, and the same on pipe 0 in the second half
      lane_hold = 1;
      for (int pipe = 1; pipe >= (beside ? 0 : 1); pipe--)
        stores.push_back(push_store(base[pipe] + PA_W'(first), size, urand64()));
      for (int load_size = 0; load_size <= int'(size); load_size++)
        for (int off = first; off + nbytes(2'(load_size)) <= first + nbytes(size); off++)
          for (int sign = 0; sign < 2; sign++)
            for (int pipe = 1; pipe >= (beside ? 0 : 1); pipe--) begin
              int s = push_load(base[pipe] + PA_W'(off), 2'(load_size), 1'(sign));
              prog[slot(s)].port = pipe;
              hold(s);
              lds.push_back(s);
            end
      wait_retired(stores[stores.size()-1]);
      tick(3);
      if (drain_q.size() != stores.size()) fail("setup: a store left the store buffer while the lanes were held");

      foreach (lds[i]) let_addr(lds[i]);
      foreach (lds[i]) wait_done(lds[i], 300);
      foreach (lds[i]) begin
        int s = lds[i];
        int pipe = prog[slot(s)].port;
        if (prog[slot(s)].addr_pipe != pipe)
          fail($sformatf("setup: address of op %0d went on la%0d", s, prog[slot(s)].addr_pipe));
        if (!forwarded_in_time(s, pipe))
          fail($sformatf("op %0d (%0d-byte load at offset %0d, store of %0d bytes at offset %0d) written back on wb%0d in cycle %0d, address on la%0d in cycle %0d, expected a store buffer forward in 4 cycles",
                         s, nbytes(prog[slot(s)].size), prog[slot(s)].addr[2:0], nbytes(size), first,
                         prog[slot(s)].done_pipe, prog[slot(s)].t_done, pipe, prog[slot(s)].t_addr));
        if (pipe == 1) checked++;
      end
      lane_hold = 0;
      wait_idle();
    end
    $display("forward: %0d loads on pipe 1 forwarded from the store buffer in 4 cycles", checked);
  endtask

  // two entries of one doubleword across the store buffer wrap
  task automatic t_sb_wrap_forward();
    int fast = 0;
    int waited = 0;
    make_pools(4, 0);
    all_present();
    for (int repetition = 0; repetition < 2 * (SB_ENTRIES + 1); repetition++) begin
      int k = repetition % (SB_ENTRIES + 1);
      bit narrow = (k + repetition / (SB_ENTRIES + 1)) % 2 == 1;
      int offset = 8 * urand(0, 7);
      int first = narrow ? 4 * urand(0, 1) : 0;
      int span = narrow ? 4 : 8;
      bit [1:0] size = 2'(urand(0, narrow ? 2 : 3));
      bit [63:0] v = urand64();
      int older;
      int younger;
      int contained;
      int whole;

      // each repetition starts from reset, so k alone sets the entries used
      if (repetition > 0) begin
        wait_idle();
        start();
      end

      // fillers through the lanes
      for (int i = 0; i < k; i++) void'(push_store(at(1, 8 * (i % 8)), SIZE_DOUBLE, urand64()));
      wait_idle();

      // a four-entry buffer takes both stores only in one commit
      lane_hold = 1;
      commit_limit = gen_seq;
      older = push_store(at(0, offset), SIZE_DOUBLE, v);
      younger = push_store(at(0, offset + first), narrow ? SIZE_WORD : SIZE_DOUBLE, ~v);
      contained = push_load(at(0, offset + first + nbytes(size) * urand(0, span / nbytes(size) - 1)), size,
                            1'(rand32()));
      whole = push_load(at(0, offset), SIZE_DOUBLE, 1'(rand32()));
      hold(contained);
      hold(whole);
      wait_done(older);
      wait_done(younger);
      commit_limit = NEVER;
      wait_retired(younger);
      tick(2);
      if (prog[slot(older)].t_commit != prog[slot(younger)].t_commit)
        fail("setup: the two stores were not committed in one cycle");
      if (drain_q.size() != 2) fail("setup: a store left the store buffer while the lanes were held");

      // search with both entries held
      let_addr(contained);
      let_addr(whole);
      wait_done(contained, 100);
      if (narrow) begin
        tick(12);
        if (prog[slot(whole)].done)
          fail($sformatf("doubleword load written back in cycle %0d while the younger word store was in the store buffer",
                         prog[slot(whole)].t_done));
      end else wait_done(whole, 100);
      if (drain_q.size() != 2) fail("setup: a store drained while the lanes were held");
      lane_hold = 0;
      wait_done(whole);

      if (!forwarded_in_time(contained, prog[slot(contained)].addr_pipe))
        fail($sformatf("after %0d fillers, load inside the younger store written back on wb%0d in cycle %0d, address on la%0d in cycle %0d, expected a forward in 4 cycles",
                       k, prog[slot(contained)].done_pipe, prog[slot(contained)].t_done, prog[slot(contained)].addr_pipe,
                       prog[slot(contained)].t_addr));
      fast++;
      if (!narrow) begin
        if (!forwarded_in_time(whole, prog[slot(whole)].addr_pipe))
          fail($sformatf("after %0d fillers, doubleword load written back on wb%0d in cycle %0d, address on la%0d in cycle %0d, expected a forward in 4 cycles",
                         k, prog[slot(whole)].done_pipe, prog[slot(whole)].t_done, prog[slot(whole)].addr_pipe,
                         prog[slot(whole)].t_addr));
        fast++;
      end else begin
        if (prog[slot(whole)].t_done <= prog[slot(younger)].t_drain[0])
          fail($sformatf("after %0d fillers, doubleword load written back in cycle %0d, the younger store drained in cycle %0d",
                         k, prog[slot(whole)].t_done, prog[slot(younger)].t_drain[0]));
        waited++;
      end
      wait_idle();
    end
    $display("sb wrap: %0d repetitions, %0d loads forwarded in 4 cycles, %0d waited for a drain",
             2 * (SB_ENTRIES + 1), fast, waited);
  endtask

  task automatic t_lat_hit();
    int ld;
    make_pools(4, 0);
    all_present();
    ld = push_load(at(0, 8), SIZE_DOUBLE, 0);
    hold(ld);
    wait_disp(ld);
    tick(3);
    let_addr(ld);
    wait_done(ld);
    $display("latency: l1-hit %0d cycles", prog[slot(ld)].t_done - prog[slot(ld)].t_addr);
    if (prog[slot(ld)].t_done - prog[slot(ld)].t_addr != 4) fail("L1D hit not written back in 4 cycles");
  endtask

  task automatic t_lat_forward();
    int st;
    int ld;
    make_pools(4, 0);
    all_present();
    commit_limit = 0;
    st = push_store(at(0, 8), SIZE_DOUBLE, urand64());
    ld = push_load(at(0, 8), SIZE_DOUBLE, 0);
    hold(ld);
    wait_sent(st);
    tick(3);
    let_addr(ld);
    wait_done(ld);
    $display("latency: full-forward %0d cycles", prog[slot(ld)].t_done - prog[slot(ld)].t_addr);
    if (prog[slot(ld)].t_done - prog[slot(ld)].t_addr != 4) fail("full forward not written back in 4 cycles");
    commit_limit = NEVER;
  endtask

  function automatic int first_request(int s, int from);
    foreach (req_log[i])
      if (req_log[i].cyc >= from && req_log[i].addr == prog[slot(s)].addr && req_log[i].size == prog[slot(s)].size)
        return req_log[i].cyc;
    return -1;
  endfunction

  function automatic int accepted_requests(int s, int from);
    int n = 0;
    foreach (req_log[i])
      if (req_log[i].cyc >= from && req_log[i].accepted && req_log[i].addr == prog[slot(s)].addr &&
          req_log[i].size == prog[slot(s)].size)
        n++;
    return n;
  endfunction

  function automatic int requests_between(int s, int from, int to);
    int n = 0;
    foreach (req_log[i])
      if (req_log[i].cyc >= from && req_log[i].cyc <= to && req_log[i].addr == prog[slot(s)].addr &&
          req_log[i].size == prog[slot(s)].size)
        n++;
    return n;
  endfunction

  // one load woken by store data
  task automatic t_lat_data_wake();
    int st;
    int ld;
    int m;
    int s1;
    make_pools(4, 0);
    all_present();
    commit_limit = 0;
    st = push_store(at(0, 8), SIZE_DOUBLE, urand64());
    ld = push_load(at(0, 8), SIZE_DOUBLE, 0);
    prog[slot(st)].data_hold = 1;
    wait_sent(st);
    wait_sent(ld);
    tick(10);
    if (prog[slot(ld)].done) fail("load finished before its store's data");
    let_data(st);
    m = cyc;
    wait_done(ld);
    if (prog[slot(st)].t_data != m) fail($sformatf("setup: data in cycle %0d, not %0d", prog[slot(st)].t_data, m));
    s1 = first_request(ld, m);
    $display("latency: store-data issue %0d cycles (data in M, S1 in M+%0d), writeback M+%0d", s1 - m, s1 - m,
             prog[slot(ld)].t_done - m);
    if (s1 - m != 2 || prog[slot(ld)].t_done - m != 5)
      fail($sformatf("load woken by store data: S1 in M+%0d and writeback in M+%0d, expected M+2 and M+5", s1 - m,
                     prog[slot(ld)].t_done - m));
    commit_limit = NEVER;
  endtask

  // loads woken together
  task automatic t_lat_contended();
    int st;
    int lds[$];
    int m;
    int prev = 0;
    string spread = "";
    make_pools(4, 0);
    all_present();
    commit_limit = 0;
    st = push_store(at(0, 16), SIZE_DOUBLE, urand64());
    prog[slot(st)].data_hold = 1;
    for (int i = 0; i < 8; i++) lds.push_back(push_load(at(0, 16 + i), SIZE_BYTE, 1'(i)));
    wait_sent(st);
    foreach (lds[i]) wait_sent(lds[i]);
    tick(10);
    let_data(st);
    m = cyc;
    foreach (lds[i]) wait_done(lds[i]);
    foreach (lds[i]) begin
      int s1 = first_request(lds[i], m);
      int wb = prog[slot(lds[i])].t_done;
      spread = {spread, $sformatf(" %0d/%0d", s1 - m, wb - m)};
      if (s1 < 0) fail($sformatf("no reissue seen for load %0d", i));
      if (wb != s1 + 3) fail($sformatf("load %0d: S1 in M+%0d, writeback in M+%0d", i, s1 - m, wb - m));
      if (i < 2 && s1 != m + 2) fail($sformatf("load %0d of the two oldest reissued with S1 in M+%0d", i, s1 - m));
      if (s1 < prev) fail($sformatf("load %0d reissued before an older load", i));
      prev = s1;
    end
    for (int c = m; c < m + 20; c++) begin
      int n = 0;
      foreach (lds[i]) if (first_request(lds[i], m) == c) n++;
      if (n > 2) fail($sformatf("%0d loads reissued in one cycle", n));
    end
    $display("latency: contended wake of %0d loads, S1/writeback cycles after the data:%s", lds.size(), spread);
    commit_limit = NEVER;
  endtask

  // commit beside allocation, then entry reuse
  task automatic t_snapshot_commit();
    make_pools(6, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      int s;
      int ld;
      int y;
      int fillers[$];
      bit [63:0] v1 = urand64();
      commit_limit = gen_seq;
      s = push_store(at(0, 0), SIZE_DOUBLE, v1);
      for (int i = 0; i < SQ_ENTRIES - 3; i++) void'(push_store(at(1 + i % 4, 8 * (i % 8)), SIZE_DOUBLE, urand64()));
      ld = push_load(at(0, 0), SIZE_DOUBLE, 0);
      hold(ld);
      disp_limit = ld;
      wait_done(ld - 1);
      wait_done(s);
      tick(2);
      // commit s alone and allocate the load in one cycle
      commit_limit = s + 1;
      disp_limit = ld + 1;
      tick();
      if (prog[slot(s)].t_commit != prog[slot(ld)].t_disp)
        fail($sformatf("setup: store committed in cycle %0d, load allocated in cycle %0d", prog[slot(s)].t_commit,
                       prog[slot(ld)].t_disp));
      commit_limit = ld;
      wait_retired(ld - 1);
      disp_limit = NEVER;
      // tail round to the old entry
      while (1) begin
        int f;
        tick();
        if (int'(dp_sq0_idx) == prog[slot(s)].idx) break;
        f = push_store(at(1, 0), SIZE_DOUBLE, urand64());
        fillers.push_back(f);
        group_max = 1;
        wait_disp(f);
        group_max = 4;
        if (fillers.size() > SQ_ENTRIES) fail("setup: SQ tail did not come round");
      end
      y = push_store(at(0, 0), SIZE_DOUBLE, urand64() ^ 64'h1);
      if (round == 1) prog[slot(y)].data_hold = 1;
      wait_disp(y);
      if (prog[slot(y)].idx != prog[slot(s)].idx) fail("setup: younger store did not land in the old entry");
      tick(4);
      let_addr(ld);
      wait_done(ld, 300);
      let_data(y);
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // store data in S1, S2 or S3
  task automatic t_wake_data(int stage);
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      int k = stage - 1;
      int st;
      int ld;
      int n;
      commit_limit = gen_seq;
      st = push_store(at(round % 2, 8 * round), SIZE_DOUBLE, urand64());
      ld = push_load(at(round % 2, 8 * round + (round & 2)), round < 2 ? SIZE_DOUBLE : SIZE_HALF, 1);
      hold(ld);
      prog[slot(st)].data_hold = 1;
      wait_sent(st);
      tick(3);
      let_addr(ld);
      n = cyc;
      tick(1 + k);
      let_data(st);
      wait_done(ld, 100);
      if (prog[slot(ld)].t_addr != n || prog[slot(st)].t_data != n + 1 + k)
        fail($sformatf("setup: address in cycle %0d, data in cycle %0d, wanted %0d and %0d", prog[slot(ld)].t_addr,
                       prog[slot(st)].t_data, n, n + 1 + k));
      $display("wake: data in S%0d, load written back %0d cycles after the data", k + 1,
               prog[slot(ld)].t_done - prog[slot(st)].t_data);
      if (k == 0 && prog[slot(ld)].t_done != n + 4) fail("data in the load's S1 must forward in S2");
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // a load with store data in S2 records its wait at the end of S3, so it is picked two cycles later
  task automatic t_meet_data_s2();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      int st;
      int ld;
      int n;
      int m;
      int s1;
      commit_limit = gen_seq;
      st = push_store(at(round % 2, 8 * round), SIZE_DOUBLE, urand64());
      ld = push_load(at(round % 2, 8 * round), SIZE_DOUBLE, 1);
      hold(ld);
      prog[slot(st)].data_hold = 1;
      wait_sent(st);
      tick(3);
      let_addr(ld);
      n = cyc;
      tick(2);
      let_data(st);
      m = cyc;
      wait_done(ld, 100);
      if (prog[slot(ld)].t_addr != n || prog[slot(st)].t_data != m)
        fail("setup: address or data not in the planned cycle");
      s1 = first_request(ld, m);
      $display("meet: data in S2 (cycle N), reissue S1 in N+%0d, writeback in N+%0d", s1 - m,
               prog[slot(ld)].t_done - m);
      if (s1 != m + 4 || prog[slot(ld)].t_done != m + 7)
        fail($sformatf("data in S2 in cycle N: reissue S1 in N+%0d and writeback in N+%0d, expected N+4 and N+7",
                       s1 - m, prog[slot(ld)].t_done - m));
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // load behind a store without an address
  task automatic t_conservative_wait();
    bit [7:0] counters[6] = '{REG_CNT_REPLAY_ADDR, REG_CNT_REPLAY_BANK, REG_CNT_REPLAY_DATA, REG_CNT_REPLAY_MISS,
                              REG_CNT_REPLAY_OVERLAP, REG_CNT_FORWARDS};
    string names[6] = '{"REPLAY_ADDR", "REPLAY_BANK", "REPLAY_DATA", "REPLAY_MISS", "REPLAY_OVERLAP", "FORWARDS"};
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 6; round++) begin
      bit covered = round >= 2;
      bit two = round == 3;
      bit meet = round >= 4;
      int pipe = round % 2;
      bit [1:0] size = 2'(urand(0, 3));
      bit [PA_W-1:0] addr = at(0, 8 * round + nbytes(size) * urand(0, 8 / nbytes(size) - 1));
      bit [31:0] base[6];
      bit [31:0] got;
      int held[$];
      int ld;
      int last;
      int n;
      int a;
      int requests;

      // older stores with data, addresses held
      commit_limit = gen_seq;
      if (!covered || two) held.push_back(push_store(at(1, 8 * round), SIZE_DOUBLE, urand64()));
      if (covered) held.push_back(push_store(at(0, 8 * round), SIZE_DOUBLE, urand64()));
      foreach (held[i]) prog[slot(held[i])].addr_hold = 1;
      ld = push_load(addr, size, 1'(rand32()));
      prog[slot(ld)].port = pipe;
      hold(ld);
      wait_disp(ld);
      tick(3);
      foreach (held[i]) if (!prog[slot(held[i])].data_sent) fail("setup: store data not sent");
      foreach (counters[i]) reg_read(counters[i], base[i]);

      let_addr(ld);
      n = cyc;
      if (meet) begin
        // store address in the load's S1
        tick();
        let_addr(held[0]);
        last = held[0];
      end else begin
        tick(12);
        if (prog[slot(ld)].done) fail("load written back while an older store had no address");
        reg_read(REG_CNT_REPLAY_ADDR, got);
        if (got - base[0] != 1) fail($sformatf("REPLAY_ADDR rose by %0d while one load waited for an address", got - base[0]));
        reg_read(REG_CNT_REPLAY_BANK, got);
        if (got != base[1]) fail($sformatf("REPLAY_BANK rose by %0d while a load waited for an address", got - base[1]));

        // the younger store first, the older one keeps the load waiting
        if (two) begin
          let_addr(held[1]);
          tick(10);
          if (prog[slot(ld)].done) fail("load written back while the older of two stores had no address");
          requests = requests_between(ld, n, cyc);
          if (requests > 1) fail($sformatf("load made %0d L1D requests while one older store had no address", requests));
        end
        let_addr(held[0]);
        last = held[0];
      end
      a = cyc;
      wait_done(ld, 100);

      if (prog[slot(ld)].t_addr != n || prog[slot(last)].t_addr != a || prog[slot(ld)].addr_pipe != pipe)
        fail($sformatf("setup: load address in cycle %0d on la%0d, store address in cycle %0d, wanted %0d on la%0d and %0d",
                       prog[slot(ld)].t_addr, prog[slot(ld)].addr_pipe, prog[slot(last)].t_addr, n, pipe, a));
      requests = requests_between(ld, n, a);
      if (requests > 1)
        fail($sformatf("load with its address on la%0d in cycle %0d made %0d L1D requests up to the store address in cycle %0d",
                       pipe, n, requests, a));
      if (prog[slot(ld)].t_done < a + 4 || (!meet && prog[slot(ld)].t_done > a + 7))
        fail($sformatf("load written back in cycle %0d, last older store address in cycle %0d", prog[slot(ld)].t_done, a));
      if (!covered && (first_request(ld, a + 1) < 0 || first_request(ld, a + 1) > a + 4))
        fail($sformatf("load reissued with S1 in cycle %0d, last older store address in cycle %0d",
                       first_request(ld, a + 1), a));
      commit_limit = NEVER;
      wait_idle();
      tick(2);

      // one address replay and nothing else
      foreach (counters[i]) begin
        int step = 0;
        if (i == 0) step = 1;
        if (i == 5) step = int'(covered);
        reg_read(counters[i], got);
        if (got - base[i] != 32'(step))
          fail($sformatf("round %0d: %s rose by %0d, expected %0d", round, names[i], got - base[i], step));
      end
      $display("wait: round %0d, load on la%0d made %0d L1D request up to the last store address and was written back %0d cycles after it",
               round, pipe, requests, prog[slot(ld)].t_done - a);
    end
  endtask

  // one fill, six waiting loads
  task automatic t_fill_wake_many();
    int lds[$];
    int f;
    int prev = 0;
    string spread = "";
    make_pools(4, 0);
    all_present();
    fill_manual = 1;
    for (int round = 0; round < 2; round++) begin
      int line = 1 + round;
      lds.delete();
      prev = 0;
      spread = "";
      line_present[line_pool[line]] = 0;
      for (int i = 0; i < 6; i++) lds.push_back(push_load(at(line, 8 * i), SIZE_DOUBLE, 0));
      foreach (lds[i]) wait_sent(lds[i]);
      tick(8);
      if (mshr_of(line_pool[line]) < 0) fail("setup: no miss outstanding");
      foreach (lds[i]) if (prog[slot(lds[i])].done) fail("setup: a load finished before the fill");
      fill_requests.push_back(mshr_of(line_pool[line]));
      f = cyc;
      foreach (lds[i]) wait_done(lds[i], 100);
      foreach (lds[i]) begin
        int s1 = first_request(lds[i], f);
        spread = {spread, $sformatf(" %0d", s1 - f)};
        if (s1 < prev) fail($sformatf("load %0d reissued before an older load", i));
        if (i < 2 && s1 > f + 3) fail($sformatf("load %0d of the two oldest reissued with S1 in F+%0d", i, s1 - f));
        prev = s1;
      end
      $display("fill: %0d loads woken by one fill in cycle F, reissue S1 in F+:%s", lds.size(), spread);
      wait_idle();
    end
    fill_manual = 0;
  endtask

  // fill in S1, S2 or S3
  task automatic t_wake_fill(int stage);
    string counter_error = "";
    make_pools(8, 0);
    all_present();
    fill_manual = 1;
    for (int round = 0; round < 4; round++) begin
      int k = stage - 1;
      bit any = round >= 2;
      int l0;
      int l1;
      int tag;
      int n;
      int t0;
      int first;
      int line_a = 1 + round;
      int line_b = 5 + round % 3;
      int want_requests;
      int want_miss;
      bit [31:0] miss_before;
      bit [31:0] bank_before;
      bit [31:0] miss_after;
      bit [31:0] bank_after;
      reg_read(REG_CNT_REPLAY_MISS, miss_before);
      reg_read(REG_CNT_REPLAY_BANK, bank_before);
      first = cyc;
      mshr_count = any ? 1 : 4;
      line_present[line_pool[line_a]] = 0;
      if (any) line_present[line_pool[line_b]] = 0;
      l0 = push_load(at(line_a, 0), SIZE_DOUBLE, 0);
      l1 = push_load(any ? at(line_b, 8) : at(line_a, 8), SIZE_DOUBLE, 0);
      hold(l1);
      wait_sent(l0);
      tick(4);
      tag = mshr_of(line_pool[line_a]);
      if (tag < 0) fail("setup: first load left no miss outstanding");
      let_addr(l1);
      n = cyc;
      tick(1 + k);
      fill_requests.push_back(tag);
      t0 = cyc;
      if (any) begin
        while (mshr_of(line_pool[line_b]) < 0) begin
          if (cyc - t0 > 60) fail($sformatf("load waiting for any MSHR lost the fill in its S%0d", k + 1));
          tick();
        end
        fill_requests.push_back(mshr_of(line_pool[line_b]));
      end
      wait_done(l1, 80);
      wait_done(l0, 80);
      if (prog[slot(l1)].t_addr != n) fail("setup: second load address not in the planned cycle");
      $display("wake: fill of %s in S%0d, load written back %0d cycles after the fill", any ? "any tag" : "its tag",
               k + 1, prog[slot(l1)].t_done - t0);
      wait_idle();
      tick(2);

      // The request of S1 is not later than the fill, so the second load misses. With one MSHR it misses
      // again on its own line, in the MSHR that the fill has freed.
      if (accepted_requests(l0, first) != 2 || requests_between(l0, first, cyc) != 2)
        fail($sformatf("round %0d: first load made %0d L1D requests, %0d accepted, expected a miss and a hit", round,
                       requests_between(l0, first, cyc), accepted_requests(l0, first)));
      want_requests = any ? 3 : 2;
      if (accepted_requests(l1, first) != want_requests || requests_between(l1, first, cyc) != want_requests)
        fail($sformatf("round %0d: second load made %0d L1D requests, %0d accepted, expected %0d", round,
                       requests_between(l1, first, cyc), accepted_requests(l1, first), want_requests));
      if (first_request(l1, first) != n + 1)
        fail($sformatf("setup: second load requested in cycle %0d, planned for S1 in %0d", first_request(l1, first),
                       n + 1));

      // one miss of the first load, and one for every request of the second but its last
      want_miss = want_requests;
      reg_read(REG_CNT_REPLAY_MISS, miss_after);
      reg_read(REG_CNT_REPLAY_BANK, bank_after);
      $display("wake: fill of %s in S%0d, REPLAY_MISS +%0d, REPLAY_BANK +%0d", any ? "any tag" : "its tag", k + 1,
               miss_after - miss_before, bank_after - bank_before);
      if (miss_after - miss_before != 32'(want_miss) && counter_error == "")
        counter_error = $sformatf("round %0d: REPLAY_MISS rose by %0d with the fill of %s in S%0d, expected %0d", round,
                                  miss_after - miss_before, any ? "any tag" : "its tag", k + 1, want_miss);
      if (bank_after != bank_before && counter_error == "")
        counter_error = $sformatf("round %0d: REPLAY_BANK rose by %0d with the fill of %s in S%0d, expected 0", round,
                                  bank_after - bank_before, any ? "any tag" : "its tag", k + 1);
    end
    fill_manual = 0;

    // counters are checked last, so that the timing of every round is checked first
    if (counter_error != "") fail(counter_error);
  endtask

  // line-crossing load whose first half misses, fill of its tag near the second half's S3
  task automatic t_split_fill();
    bit [7:0] counters[7] = '{REG_CNT_REPLAY_MISS, REG_CNT_REPLAY_BANK, REG_CNT_REPLAY_DATA, REG_CNT_REPLAY_ADDR,
                              REG_CNT_REPLAY_OVERLAP, REG_CNT_FORWARDS, REG_CNT_PRED_WAIT};
    string names[7] = '{"REPLAY_MISS", "REPLAY_BANK", "REPLAY_DATA", "REPLAY_ADDR", "REPLAY_OVERLAP", "FORWARDS",
                        "PRED_WAIT"};
    int offsets[4] = '{60, 57, 62, 63};
    bit [1:0] sizes[4] = '{SIZE_DOUBLE, SIZE_DOUBLE, SIZE_WORD, SIZE_HALF};
    string counter_error = "";
    make_pools(8, 0);
    all_present();
    fill_manual = 1;
    for (int round = 0; round < 8; round++) begin
      int pipe = round / 4;
      int plan = round % 4;
      bit second_miss = plan == 1;
      int lag = plan == 2 ? 3 : (plan == 3 ? 5 : 4);
      int last_event = lag > 4 ? lag : 4;
      longint line = line_pool[round];
      bit [31:0] base[7];
      bit [31:0] rise[7];
      bit [31:0] got;
      bit [63:0] want;
      int ld;
      int n;
      int tag = -1;
      int tag2 = -1;
      bit [1:0] status[2];
      int rsp_tag[2];
      bit rsp_seen[2];
      bit fill_seen;
      int reissue;

      line_present[line] = 0;
      line_present[line+1] = !second_miss;
      ld = push_load(at(round, offsets[plan]), sizes[plan], 1);
      hold(ld);
      prog[slot(ld)].port = pipe;
      wait_disp(ld);
      foreach (counters[i]) reg_read(counters[i], base[i]);
      tick(3);

      // first half S1 in N+1, second half S1 in N+2, their S3 in N+3 and N+4
      let_addr(ld);
      n = cyc;
      rsp_seen = '{0, 0};
      fill_seen = 0;
      for (int c = n; c <= n + 5; c++) begin
        if (c == n + 2) tag = mshr_of(line);
        if (c == n + 3 && second_miss) tag2 = mshr_of(line + 1);
        if (c == n + lag && tag >= 0) fill_requests.push_back(tag);
        if (c == n + 5 && tag2 >= 0) fill_requests.push_back(tag2);
        @(negedge clk);
        #1;
        if (c == n + 3 || c == n + 4) begin
          int h = c - n - 3;
          rsp_seen[h] = pipe ? l1ld1_rsp_valid : l1ld0_rsp_valid;
          status[h] = pipe ? l1ld1_rsp_status : l1ld0_rsp_status;
          rsp_tag[h] = pipe ? int'(l1ld1_rsp_tag) : int'(l1ld0_rsp_tag);
        end
        if (c == n + lag) fill_seen = l1fill_valid && tag >= 0 && int'(l1fill_tag) == tag;
        tick();
      end

      wait_done(ld, 60);
      if (prog[slot(ld)].t_addr != n || prog[slot(ld)].addr_pipe != pipe)
        fail($sformatf("setup: load address in cycle %0d on la%0d, wanted %0d on la%0d", prog[slot(ld)].t_addr,
                       prog[slot(ld)].addr_pipe, n, pipe));
      if (!request_at(pipe, n + 1, line) || !request_at(pipe, n + 2, line + 1))
        fail("setup: halves not requested in N+1 and N+2 on the load's own pipe");
      if (tag < 0) fail("setup: first half left no miss outstanding");
      if (!rsp_seen[0] || status[0] != L1_MISS || rsp_tag[0] != tag)
        fail($sformatf("setup: first half answered valid %0d status %0d tag %0d in N+3, wanted a miss with tag %0d",
                       rsp_seen[0], status[0], rsp_tag[0], tag));
      if (second_miss && (tag2 < 0 || tag2 == tag || !rsp_seen[1] || status[1] != L1_MISS || rsp_tag[1] != tag2))
        fail($sformatf("setup: second half answered valid %0d status %0d tag %0d in N+4, wanted a miss with tag %0d",
                       rsp_seen[1], status[1], rsp_tag[1], tag2));
      if (!second_miss && (!rsp_seen[1] || status[1] != L1_HIT))
        fail($sformatf("setup: second half answered valid %0d status %0d in N+4, wanted a hit", rsp_seen[1],
                       status[1]));
      if (!fill_seen) fail($sformatf("setup: no fill of tag %0d in N+%0d", tag, lag));

      // the wait is recorded at the end of N+4 and ends at most one cycle after its fill
      reissue = first_request(ld, n + 5);
      if (reissue < 0 || reissue > n + last_event + 3)
        fail($sformatf("round %0d: load with its fill in N+%0d reissued with S1 in N+%0d, expected by N+%0d", round, lag,
                       reissue - n, last_event + 3));
      if (prog[slot(ld)].t_done > n + last_event + 7)
        fail($sformatf("round %0d: load with its fill in N+%0d written back in N+%0d, expected by N+%0d", round, lag,
                       prog[slot(ld)].t_done - n, last_event + 7));
      want = 0;
      for (int i = 0; i < nbytes(sizes[plan]); i++) want[8*i+:8] = ref_byte(longint'(at(round, offsets[plan])) + i);
      want = extend(want, sizes[plan], 1);
      if (prog[slot(ld)].res !== want)
        fail($sformatf("round %0d: load returned %h, the reference model gives %h", round, prog[slot(ld)].res, want));
      wait_idle();
      tick(2);

      // one miss replay and nothing else
      foreach (counters[i]) begin
        reg_read(counters[i], got);
        rise[i] = got - base[i];
        if (rise[i] != 32'(i == 0) && counter_error == "")
          counter_error = $sformatf("round %0d: %s rose by %0d, expected %0d", round, names[i], rise[i], i == 0);
      end
      $display("split: la%0d, second half %s, fill in N+%0d, reissue S1 in N+%0d, written back in N+%0d, %s",
               pipe, second_miss ? "missing" : "hitting", lag, reissue - n, prog[slot(ld)].t_done - n,
               $sformatf("REPLAY_MISS +%0d, REPLAY_BANK +%0d", rise[0], rise[1]));
    end
    fill_manual = 0;

    // counters are checked last, so that the timing and data of every round are checked first
    if (counter_error != "") fail(counter_error);
  endtask

  // dispatch after flush
  task automatic t_flush_dispatch();
    int checked = 0;
    bit ready_next;
    make_pools(6, 0);
    all_present();
    pct_rob_gap = 20;
    group_max = 4;
    addr_delay_max = 4;
    data_delay_max = 4;
    for (int i = 0; i < 240; i++) begin
      if (pct(50)) void'(push_store(at(urand(0, 5), 8 * urand(0, 7)), SIZE_DOUBLE, urand64()));
      else void'(push_load(at(urand(0, 5), 8 * urand(0, 7)), 2'(urand(0, 3)) == 0 ? SIZE_BYTE : SIZE_DOUBLE, 1));
    end
    for (int n = 0; n < 30; n++) begin
      int v;
      int fc;
      tick(urand(1, 12));
      if (disp_seq <= ret_seq + 1) continue;
      case (n % 3)
        0: v = ret_seq;
        1: v = disp_seq - 1;
        default: v = urand(ret_seq, disp_seq - 1);
      endcase
      commit_limit = v;
      flush_at = v;
      tick();
      while (flush_at >= 0) tick();
      fc = last_flush_cyc;
      ready_next = dp_ready;
      commit_limit = NEVER;
      tick(2);
      if (ready_next) begin
        checked++;
        if (prog[slot(v)].t_disp != fc + 1)
          fail($sformatf("op %0d flushed in cycle %0d was allocated again in cycle %0d, expected %0d", v, fc,
                         prog[slot(v)].t_disp, fc + 1));
      end
    end
    $display("flush: %0d of 30 flushes had dp_ready in the next cycle and were checked", checked);
    if (checked < 10) fail("too few flushes were followed by a free dispatch cycle");
  endtask

  // two-lane drain
  task automatic t_drain_lanes();
    int n = SB_ENTRIES >= 12 ? 8 : 2;
    int pair_cycles = 0;
    make_pools(4, 0);
    all_present();
    for (int batch = 0; batch < 2; batch++) begin
      int sts[$];
      lane_hold = 1;
      commit_limit = gen_seq;
      for (int i = 0; i < n; i++) sts.push_back(push_store(at(i % 2, 8 * (i / 2)), SIZE_DOUBLE, urand64()));
      foreach (sts[i]) wait_done(sts[i]);
      // two stores a commit, so a four-entry buffer takes both before it is full
      commit_limit = NEVER;
      wait_retired(sts[n-1]);
      tick(2);
      if (drain_q.size() != n) fail("setup: stores left the store buffer while the lanes were held");
      if (batch == 0) begin
        lane1_hold = 1;
        lane_hold = 0;
        tick();
        lane_hold = 1;
        lane1_hold = 0;
        tick(2);
        if (st_lane1_held == 0) fail("lane 1 was not offered while lane 0 alone was ready");
        if (drain_q.size() != n - 1) fail("lane 1 transferred while it was not ready");
      end
      lane_hold = 0;
      wait_idle();
      for (int i = 0; i + 1 < n; i++) begin
        if (prog[slot(sts[i])].t_drain[0] == prog[slot(sts[i+1])].t_drain[0]) pair_cycles++;
        if (prog[slot(sts[i])].t_drain[0] > prog[slot(sts[i+1])].t_drain[0]) fail("drain out of order");
      end
    end
    if (pair_cycles == 0) fail("no two store buffer entries drained in one cycle");
    $display("drain: %0d pairs, lane 1 held in %0d cycles", pair_cycles, st_lane1_held);
    drain_random_stalls();
  endtask

  // each lane stalls on its own draw while stores keep committing
  task automatic drain_random_stalls();
    int pairs = st_drain_pairs;
    int held = st_lane1_held;
    int both_stalled = 0;
    int t0 = cyc;
    pct_lane_stall = 30;
    pct_lane1_stall = 50;
    for (int i = 0; i < 48; i++) void'(push_store(at(i % 4, 8 * (i % 8)), SIZE_DOUBLE, urand64()));
    while (!program_idle()) begin
      @(negedge clk);
      #1;
      if (l1st0_valid && !l1st0_ready && l1st1_valid) both_stalled++;
      tick();
      if (cyc - t0 > 2000) fail("stores did not drain under random lane stalls");
    end
    pct_lane_stall = 0;
    pct_lane1_stall = 0;
    $display("drain: random stalls, %0d pairs, lane 1 held in %0d cycles, both lanes held in %0d cycles",
             st_drain_pairs - pairs, st_lane1_held - held, both_stalled);
    if (st_drain_pairs == pairs || st_lane1_held == held || both_stalled == 0)
      fail("random lane stalls did not reach a pair, a held lane 1 and two held lanes");
  endtask

  // move the SQ tail
  task automatic walk_sq_tail(int target);
    int t0 = cyc;
    while (int'(dp_sq0_idx) != target) begin
      int f = push_store(at(3, 8 * urand(0, 7)), SIZE_DOUBLE, urand64());
      group_max = 1;
      wait_disp(f);
      group_max = 4;
      tick();
      if (cyc - t0 > 2000) fail("setup: SQ tail did not reach the planned index");
    end
  endtask

  // store and load in one group
  task automatic t_group_tail();
    int targets[2] = '{10 % SQ_ENTRIES, 0};
    make_pools(4, 0);
    all_present();
    foreach (targets[r]) begin
      int prior;
      int st;
      int ld;
      int k = targets[r];
      walk_sq_tail((k + SQ_ENTRIES - 1) % SQ_ENTRIES);
      wait_idle();
      commit_limit = gen_seq;
      prior = push_store(at(0, 0), SIZE_DOUBLE, 64'h1);
      wait_disp(prior);
      tick();
      disp_limit = gen_seq;
      st = push_store(at(0, 0), SIZE_DOUBLE, 64'h2);
      ld = push_load(at(0, 0), SIZE_DOUBLE, 0);
      group_max = 2;
      group_full = 1;
      disp_limit = NEVER;
      wait_disp(ld);
      group_max = 4;
      group_full = 0;
      if (prog[slot(st)].t_disp != prog[slot(ld)].t_disp) fail("setup: store and load not in one group");
      if (prog[slot(st)].idx != k || prog[slot(prior)].idx != (k + SQ_ENTRIES - 1) % SQ_ENTRIES)
        fail($sformatf("setup: stores in SQ %0d and %0d", prog[slot(prior)].idx, prog[slot(st)].idx));
      wait_done(ld);
      commit_limit = NEVER;
      wait_idle();
    end
  endtask

  // linked load and entry reuse
  task automatic t_linked_reuse();
    int nbusy = 12;
    int nold = LQ_ENTRIES - 3 - nbusy < 24 ? LQ_ENTRIES - 3 - nbusy : 24;
    int s;
    int stores[$];
    int busy[$];
    int others[$];
    int ld;
    int ys[$];
    int tag;
    int last_addr;
    int first;
    int m;
    int d;
    int t;
    int t0;
    bit [31:0] replay_data;
    bit [31:0] replay_addr;
    make_pools(7, 0);
    all_present();
    line_present[line_pool[6]] = 0;
    fill_manual = 1;
    s = push_store(at(0, 0), SIZE_DOUBLE, urand64());
    prog[slot(s)].data_hold = 1;
    stores.push_back(s);
    for (int i = 0; i < SQ_ENTRIES - 3; i++)
      stores.push_back(push_store(at(1 + i % 4, 8 * (i % 8)), SIZE_DOUBLE, urand64()));
    for (int i = 0; i < nbusy; i++) busy.push_back(push_load(at(6, 8 * (i % 8)), SIZE_DOUBLE, 0));
    for (int i = 0; i < nold; i++) others.push_back(push_load(at(0, i % 8), SIZE_BYTE, 0));
    ld = push_load(at(0, 0), SIZE_DOUBLE, 0);
    foreach (busy[i]) hold(busy[i]);
    foreach (others[i]) hold(others[i]);
    hold(ld);
    for (int i = 0; i < 3; i++) begin
      int y = push_store(at(i == 2 ? 0 : 5, 8 * i), SIZE_DOUBLE, urand64());
      prog[slot(y)].data_hold = 1;
      ys.push_back(y);
    end

    // every older address is in before the loads search, so they wait for the data and not for addresses
    foreach (stores[i]) wait_sent(stores[i]);
    last_addr = 0;
    foreach (stores[i]) if (prog[slot(stores[i])].t_addr > last_addr) last_addr = prog[slot(stores[i])].t_addr;

    // older loads of a missing line
    foreach (busy[i]) let_addr(busy[i]);
    foreach (busy[i]) wait_sent(busy[i]);
    tick(8);
    tag = mshr_of(line_pool[6]);
    if (tag < 0) fail("setup: no miss outstanding for the older loads");
    foreach (others[i]) let_addr(others[i]);
    let_addr(ld);
    wait_sent(ld);
    foreach (others[i]) wait_sent(others[i]);
    wait_disp(ys[0]);
    tick(10);
    first = first_request(ld, 0);
    foreach (busy[i]) if (prog[slot(busy[i])].done) fail("setup: an older load finished before its fill");
    if (prog[slot(ld)].done) fail("setup: load finished before its store's data");
    if (first < 0 || first <= last_addr)
      fail($sformatf("setup: load searched in cycle %0d, the last older store address came in cycle %0d", first,
                     last_addr));

    // with every request refused, the loads woken by the fill keep both pipes busy while the data comes, the
    // store commits and its entry goes to the youngest store, so the load is still waiting after the reuse
    conflict_force = '{1000, 1000};
    fill_requests.push_back(tag);
    tick(3);
    let_data(s);
    t0 = cyc;
    while (!prog[slot(ys[2])].disp) begin
      if (cyc - t0 > 200) fail("setup: the younger store was not dispatched");
      tick();
    end
    tick(3);
    conflict_force = '{0, 0};
    wait_done(ld, 400);
    m = prog[slot(s)].t_data;
    d = prog[slot(ys[2])].t_disp;
    t = first_request(ld, m + 1);
    $display("reuse: data in M, store committed M+%0d, entry given to a younger store M+%0d, load S1 M+%0d",
             prog[slot(s)].t_commit - m, d - m, t - m);
    if (first >= m) fail("setup: load searched after its store's data");
    if (prog[slot(ys[2])].idx != prog[slot(s)].idx) fail("setup: younger store did not reuse the entry");
    if (t <= d) fail("setup: load reissued before the entry was reused");
    if (prog[slot(s)].t_commit >= d) fail("setup: entry reused before its store committed");
    if (t < d + 3)
      fail($sformatf("setup: reissue picked in M+%0d, before the cycle after the reuse (M+%0d)", t - 2 - m,
                     d + 1 - m));
    if (prog[slot(ys[2])].data_sent) fail("setup: the store that reused the entry has its data");
    if (prog[slot(ld)].exc || prog[slot(ld)].res != prog[slot(s)].data)
      fail($sformatf("load returned %h, the committed store holds %h", prog[slot(ld)].res, prog[slot(s)].data));
    foreach (ys[i]) let_data(ys[i]);
    fill_manual = 0;

    // every load of the store's line waited once for the data, and no load waited for an address
    wait_idle();
    reg_read(REG_CNT_REPLAY_DATA, replay_data);
    reg_read(REG_CNT_REPLAY_ADDR, replay_addr);
    if (replay_data != 32'(nold + 1) || replay_addr != 0)
      fail($sformatf("REPLAY_DATA %0d and REPLAY_ADDR %0d, expected %0d and 0", replay_data, replay_addr, nold + 1));
  endtask

  // ROB position wrap
  task automatic t_rob_wrap();
    int wraps[2] = '{512, 256};
    make_pools(4, 0);
    all_present();
    foreach (wraps[w]) begin
      int a;
      int b;
      int c;
      int d;
      int e;
      int f;
      wait_idle();
      next_pos = (wraps[w] - 3) & 511;
      commit_limit = gen_seq;
      group_full = 1;
      a = push_store(at(0, 0), SIZE_DOUBLE, urand64());
      b = push_load(at(1, 0), SIZE_DOUBLE, 0);
      c = push_store(at(1, 0), SIZE_DOUBLE, urand64());
      d = push_load(at(0, 0), SIZE_DOUBLE, 0);
      e = push_store(at(0, 0), SIZE_DOUBLE, urand64());
      f = push_load(at(0, 0), SIZE_DOUBLE, 1);
      hold(b);
      hold(d);
      hold(f);
      wait_sent(a);
      wait_sent(c);
      wait_sent(e);
      group_full = 0;
      if (prog[slot(a)].t_disp != prog[slot(d)].t_disp) fail("setup: wrap group split");
      tick(3);
      let_addr(b);
      let_addr(d);
      let_addr(f);
      wait_done(b);
      wait_done(d);
      wait_done(f);
      flush_at = d;
      tick();
      while (flush_at >= 0) tick();
      tick(2);
      wait_done(f);
      flush_at = b;
      tick();
      while (flush_at >= 0) tick();
      commit_limit = NEVER;
      wait_idle();
    end
    noisy();
    pct_present = 100;
    make_pools(4, 0);
    all_present();
    next_pos = 500;
    pml_flush = 10;
    run_random(1500);
  endtask

  // a store whose data comes last commits in the cycle after its earliest completion, while the older
  // stores commit just ahead of it, so it reaches the head of the SQ in the last cycles before its commit
  task automatic t_commit_after_data();
    make_pools(6, 0);
    all_present();
    for (int round = 0; round < 9; round++) begin
      int k = round < 6 ? round : 2 * round - 11;
      bit with_last = round >= 6;
      int pairs = with_last ? (k - 1) / 2 : (k + 1) / 2;
      int olders[$];
      bit [1:0] size = 2'(urand(0, 3));
      int n = nbytes(size);
      bit [PA_W-1:0] a = at(0, 8 * urand(0, 7) + n * urand(0, 8 / n - 1));
      bit [PA_W-1:0] dw = {a[PA_W-1:3], 3'b000};
      int x;
      int ld_sb;
      int ld_l1;
      int m;
      // cm_ready needs four free entries, so older stores committed before the store must leave them
      if (SB_ENTRIES - (with_last ? k - 1 : k) < 4) continue;
      wait_idle();
      commit_limit = gen_seq;
      for (int i = 0; i < k; i++) olders.push_back(push_store(at(1 + i % 4, 8 * i), SIZE_DOUBLE, urand64()));
      x = push_store(a, size, urand64());
      prog[slot(x)].data_hold = 1;
      ld_sb = push_load(dw, SIZE_DOUBLE, 0);
      ld_l1 = push_load(dw, SIZE_DOUBLE, 1);
      hold(ld_sb);
      hold(ld_l1);
      foreach (olders[i]) wait_done(olders[i]);
      wait_sent(x);
      tick(4);

      // data in cycle M, older commits end in M+2 or share M+3 with the store
      let_data(x);
      m = cyc;
      tick(3 - pairs);
      commit_limit = x + 1;
      wait_retired(x, 50);
      if (prog[slot(x)].t_data != m || prog[slot(x)].t_commit != m + 3)
        fail($sformatf("setup: round %0d, %s has data in cycle %0d and commits in cycle %0d, expected %0d and %0d",
                       round, op_state(x), prog[slot(x)].t_data, prog[slot(x)].t_commit, m, m + 3));
      if (with_last && prog[slot(olders[k-1])].t_commit != m + 3)
        fail($sformatf("setup: round %0d, the last older store commits in cycle %0d, not with the store", round,
                       prog[slot(olders[k-1])].t_commit));
      if (!with_last && k > 0 && prog[slot(olders[k-1])].t_commit != m + 2)
        fail($sformatf("setup: round %0d, the last older store commits in cycle %0d, not in the cycle before the store",
                       round, prog[slot(olders[k-1])].t_commit));

      // one load while the store is buffered, one after it has drained
      let_addr(ld_sb);
      commit_limit = NEVER;
      while (prog[slot(x)].t_drain[0] == NEVER) begin
        if (cyc - m > 100) fail($sformatf("round %0d: %s did not drain", round, op_state(x)));
        tick();
      end
      let_addr(ld_l1);
      wait_retired(ld_l1);
      for (int i = 0; i < n; i++) begin
        int b = int'(a[2:0]) + i;
        if (prog[slot(ld_sb)].res[8*b+:8] != prog[slot(x)].data[8*i+:8] ||
            prog[slot(ld_l1)].res[8*b+:8] != prog[slot(x)].data[8*i+:8])
          fail($sformatf("round %0d: loads of %h return %h and %h, byte %0d of the store is %h", round, dw,
                         prog[slot(ld_sb)].res, prog[slot(ld_l1)].res, b, prog[slot(x)].data[8*i+:8]));
      end
    end
  endtask

  // reset under traffic, and once with the unit idle
  task automatic t_reset_traffic();
    for (int r = 0; r < 4; r++) begin
      int first[4];
      bit alone = r == 3;
      noisy();
      make_pools(8, 1);
      presence_random();
      pml_flush = 5;
      pml_coh = 10;
      if (alone) begin
        run_random(urand(100, 400));
        pml_coh = 0;
        wait_idle();
        tick(urand(1, 20));
      end else begin
        gen_random = 1;
        gen_target = st_loads + st_stores + 100000;
        tick(urand(300, 1500));
      end
      @(posedge clk);
      #(urand(0, 1) ? urand(1, 4) : urand(6, 9)) rst_n = 1'b0;
      ctrl_value = 0;
      ctrl_write_cyc = -1;
      repeat (urand(1, 4)) @(posedge clk);
      #1;

      // two loads and two stores for the first group, their addresses and data due one cycle later
      first[0] = push_load(at(urand(0, 7), 8 * urand(0, 7)), SIZE_DOUBLE, 0);
      first[1] = push_load(at(urand(0, 7), 8 * urand(0, 7)), SIZE_DOUBLE, 0);
      first[2] = push_store(at(urand(0, 7), 8 * urand(0, 7)), SIZE_DOUBLE, urand64());
      first[3] = push_store(at(urand(0, 7), 8 * urand(0, 7)), SIZE_DOUBLE, urand64());
      foreach (first[i]) begin
        prog[slot(first[i])].addr_delay = 1;
        prog[slot(first[i])].data_delay = 1;
      end
      prog[slot(first[0])].port = 0;
      prog[slot(first[1])].port = 1;
      gen_random = 1;
      gen_target = st_loads + st_stores + 100000;
      coh_force = 1;
      pct_dispatch_idle = 0;
      pct_agu_idle = 0;
      group_full = 1;
      pml_flush = 0;
      pml_coh = 10;
      reg_req_valid = 1'b1;
      reg_req_write = 1'b0;
      reg_req_addr = REG_BUILD;
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      reset_first_cycle = cyc;
      loads_at_reset = st_loads;
      stores_at_reset = st_stores;
      tick();
      reg_req_valid = 1'b0;
      if (!(prog[slot(0)].disp && prog[slot(0)].t_disp == reset_first_cycle))
        fail($sformatf("dispatch offered in the first cycle after reset (%0d) not taken then", reset_first_cycle));
      foreach (first[i])
        if (prog[slot(first[i])].t_disp != reset_first_cycle)
          fail($sformatf("%s not dispatched in the first cycle after reset (%0d)", op_state(first[i]),
                         reset_first_cycle));
      if (u_coh.sent_cycle != reset_first_cycle) fail("coherence request in the first cycle after reset not taken");
      if (!reg_rsp_valid) fail("register read in the first cycle after reset not taken");

      // the earliest address and data transfers are in the second cycle
      tick();
      for (int i = 0; i < 2; i++)
        if (prog[slot(first[i])].t_addr != reset_first_cycle + 1 || prog[slot(first[i])].addr_pipe != i)
          fail($sformatf("address of %s not taken on la%0d in the second cycle after reset (%0d)",
                         op_state(first[i]), i, reset_first_cycle + 1));
      if (prog[slot(first[2])].t_addr != reset_first_cycle + 1 && prog[slot(first[3])].t_addr != reset_first_cycle + 1)
        fail($sformatf("no store address taken in the second cycle after reset (%0d)", reset_first_cycle + 1));
      if (prog[slot(first[2])].t_data != reset_first_cycle + 1 && prog[slot(first[3])].t_data != reset_first_cycle + 1)
        fail($sformatf("no store data taken in the second cycle after reset (%0d)", reset_first_cycle + 1));
      group_full = 0;
      pml_flush = 5;
      pct_agu_idle = urand(0, 20);
      reg_write(REG_CTRL, ctrl_mode());
      run_random(1500);
      end_checks();
    end
  endtask

  task automatic t_regs();
    bit [31:0] build;
    bit [31:0] v;
    int st;
    int lds[$];
    build = (LQ_ENTRIES << BUILD_LQ_LSB) | (SQ_ENTRIES << BUILD_SQ_LSB) | (SB_ENTRIES << BUILD_SB_LSB) |
        (MDP_EN << BUILD_MDP_EN_BIT) | (SB_COALESCE << BUILD_COALESCE_BIT) | (BUILD_VERSION << BUILD_VERSION_LSB);
    reg_expect(REG_CTRL, 0, "CTRL reset");
    reg_expect(REG_MDP_CLEAR, MDP_CLEAR_RESET, "MDP_CLEAR reset");
    reg_expect(REG_BUILD, build, "BUILD");
    for (int a = REG_CNT_LOADS; a <= REG_CNT_PRED_WAIT; a += 4) reg_expect(8'(a), 0, "counter reset");
    reg_expect(8'h0c, 0, "unmapped offset");
    reg_expect(8'h3c, 0, "unmapped offset");
    reg_expect(8'hfc, 0, "unmapped offset");

    // writes
    reg_write(REG_CTRL, 32'h7);
    reg_expect(REG_CTRL, 32'h7, "CTRL write");
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_CTRL, 32'h2, "CTRL write");
    v = rand32();
    reg_write(REG_MDP_CLEAR, v);
    reg_expect(REG_MDP_CLEAR, v, "MDP_CLEAR write");
    reg_write(REG_MDP_CLEAR, MDP_CLEAR_RESET);
    reg_write(REG_BUILD, ~build);
    reg_expect(REG_BUILD, build, "BUILD after a write");
    reg_write(8'h0c, 32'hffff_ffff);
    reg_expect(8'h0c, 0, "unmapped offset after a write");
    for (int a = REG_CNT_LOADS; a <= REG_CNT_PRED_WAIT; a += 4) begin
      v = rand32();
      reg_write(8'(a), v);
      reg_expect(8'(a), v, "counter write");
      reg_write(8'(a), 0);
    end
    reg_write(REG_CTRL, (1 << CTRL_CONSERVATIVE_BIT) | (1 << CTRL_COALESCE_DISABLE_BIT));

    // counters follow commits and forwards
    make_pools(8, 0);
    all_present();
    commit_limit = 0;
    st = push_store(at(0, 0), SIZE_DOUBLE, urand64());
    for (int i = 0; i < 5; i++) begin
      int s = push_load(at(0, i), SIZE_BYTE, 0);
      hold(s);
      lds.push_back(s);
    end
    wait_sent(st);
    tick(2);
    foreach (lds[i]) let_addr(lds[i]);
    foreach (lds[i]) wait_done(lds[i]);
    commit_limit = NEVER;
    wait_idle();
    tick(2);
    reg_expect(REG_CNT_LOADS, 5, "LOADS after five loads");
    reg_expect(REG_CNT_STORES, 1, "STORES after one store");
    reg_expect(REG_CNT_FORWARDS, 5, "FORWARDS after five forwarded loads");

    // counters wrap
    reg_write(REG_CNT_LOADS, 32'hffff_ffff);
    lds.delete();
    for (int i = 0; i < 2; i++) lds.push_back(push_load(at(1, 8 * i), SIZE_DOUBLE, 0));
    wait_idle();
    tick(2);
    reg_expect(REG_CNT_LOADS, 1, "LOADS wrap");

    // one replay of each kind
    begin
      int s;
      int l;
      reg_write(REG_CNT_REPLAY_MISS, 0);
      line_present[line_pool[2]] = 0;
      void'(push_load(at(2, 0), SIZE_DOUBLE, 0));
      wait_idle();
      tick(2);
      reg_expect(REG_CNT_REPLAY_MISS, 1, "REPLAY_MISS after one miss");

      s = push_store(at(3, 0), SIZE_DOUBLE, urand64());
      prog[slot(s)].addr_hold = 1;
      l = push_load(at(4, 0), SIZE_DOUBLE, 0);
      wait_sent(l);
      tick(10);
      let_addr(s);
      wait_idle();
      tick(2);
      reg_expect(REG_CNT_REPLAY_ADDR, 1, "REPLAY_ADDR after one load waiting for an address");

      s = push_store(at(3, 8), SIZE_DOUBLE, urand64());
      prog[slot(s)].data_hold = 1;
      l = push_load(at(3, 8), SIZE_DOUBLE, 0);
      wait_sent(l);
      tick(10);
      let_data(s);
      wait_idle();
      tick(2);
      reg_expect(REG_CNT_REPLAY_DATA, 1, "REPLAY_DATA after one load waiting for data");

      l = push_load(at(4, 8), SIZE_DOUBLE, 0);
      prog[slot(l)].port = 0;
      hold(l);
      wait_disp(l);
      tick();
      let_addr(l);
      tick();
      conflict_force[0] = 1;
      wait_idle();
      tick(2);
      reg_expect(REG_CNT_REPLAY_BANK, 1, "REPLAY_BANK after one refused request");

      s = push_store(at(5, 3), SIZE_BYTE, urand64());
      l = push_load(at(5, 0), SIZE_DOUBLE, 0);
      wait_idle();
      tick(2);
      reg_read(REG_CNT_REPLAY_OVERLAP, v);
      if (v < 1 || v > 2) fail($sformatf("REPLAY_OVERLAP reads %0d after one partly covered load", v));
      reg_expect(REG_CNT_FLUSH_STORE_LOAD, 0, "FLUSH_STORE_LOAD");
      reg_expect(REG_CNT_FLUSH_ORDER, 0, "FLUSH_ORDER");
    end
  endtask

  // line-crossing accesses
  function automatic bit requested_line(int s, longint line, int from);
    foreach (req_log[i])
      if (req_log[i].cyc > from && req_log[i].pipe == prog[slot(s)].addr_pipe && longint'(req_log[i].addr >> 6) == line)
        return 1;
    return 0;
  endfunction

  function automatic bit request_at(int pipe, int when, longint line);
    foreach (req_log[i])
      if (req_log[i].cyc == when && req_log[i].pipe == pipe && longint'(req_log[i].addr >> 6) == line) return 1;
    return 0;
  endfunction

  // both halves requested, the first at the address of the first byte and the second at the start of its line
  function automatic bit requested_halves(int s);
    bit first = 0;
    bit second = 0;
    foreach (req_log[i]) begin
      if (req_log[i].cyc <= prog[slot(s)].t_addr || req_log[i].pipe != prog[slot(s)].addr_pipe) continue;
      if (req_log[i].addr == prog[slot(s)].addr) first = 1;
      if (longint'(req_log[i].addr) == last_line(s) <<< 6) second = 1;
    end
    return first && second;
  endfunction

  task automatic t_line_crossing();
    int lds[$];
    int missed = -1;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 4; i++) line_present[line_pool[i]+1] = round != 1;
      void'(push_load(at(0, 8), SIZE_DOUBLE, 0));
      lds.push_back(push_load(at(0, 62), SIZE_WORD, 1));
      void'(push_store(at(1, 8), SIZE_WORD, urand64()));
      lds.push_back(push_load(at(0, 63), SIZE_HALF, 1));
      void'(push_store(at(2, 60), SIZE_DOUBLE, urand64()));
      lds.push_back(push_load(at(1, 57), SIZE_DOUBLE, 0));
      void'(push_store(at(2, 57), SIZE_DOUBLE, urand64()));
      void'(push_store(at(3, 63), SIZE_HALF, urand64()));
      void'(push_load(at(0, 5), SIZE_WORD, 1));
      void'(push_store(at(3, 6), SIZE_WORD, urand64()));
      void'(push_load(at(3, 4), SIZE_DOUBLE, 0));
      void'(push_load(at(3, 7), SIZE_HALF, 1));

      // reads of the crossing stores, in both lines
      lds.push_back(push_load(at(2, 58), SIZE_DOUBLE, 1));
      void'(push_load(at(2, 64), SIZE_BYTE, 0));
      lds.push_back(push_load(at(3, 62), SIZE_WORD, 0));
      void'(push_load(at(3, 64), SIZE_HALF, 1));
      wait_idle();
      foreach (lds[i])
        if (!requested_halves(lds[i]) && missed < 0) missed = lds[i];
      lds.delete();
      addr_delay_max = 5;
      data_delay_max = 5;
    end
    if (st_exc != 0) fail($sformatf("%0d exceptions taken, none expected", st_exc));

    // the request address is checked last, so that the values and drains of every round are checked first
    if (missed >= 0)
      fail($sformatf("%s made no L1D request at its address or at the start of its second line", op_state(missed)));
  endtask

  // the second half of a crossing load is a second pass down the same pipe
  task automatic t_lat_line_crossing();
    int offsets[4] = '{60, 62, 63, 57};
    bit [1:0] sizes[4] = '{SIZE_DOUBLE, SIZE_WORD, SIZE_HALF, SIZE_DOUBLE};
    make_pools(4, 0);
    all_present();
    foreach (offsets[r]) begin
      int ld;
      int t;
      int lat;
      line_present[line_pool[r]+1] = 1;
      ld = push_load(at(r, offsets[r]), sizes[r], 1);
      hold(ld);
      prog[slot(ld)].port = r % 2;
      wait_disp(ld);
      tick(3);
      let_addr(ld);
      t = cyc;
      wait_done(ld);
      lat = prog[slot(ld)].t_done - prog[slot(ld)].t_addr;
      if (prog[slot(ld)].t_addr != t || prog[slot(ld)].addr_pipe != r % 2) fail("setup: address not sent as planned");
      if (r == 0) $display("latency: line-crossing %0d cycles", lat);
      if (lat != 5)
        fail($sformatf("line-crossing load of %0d bytes at offset %0d written back in %0d cycles, expected 5",
                       nbytes(sizes[r]), offsets[r], lat));
      if (!request_at(r % 2, t + 1, first_line(ld)) || !request_at(r % 2, t + 2, last_line(ld)))
        fail("line-crossing load did not request its first line in N+1 and its second line in N+2");
      wait_idle();
    end
  endtask

  // helpers of the ordering tests
  function automatic int fr_first(int s, int from, int cause = -1);
    foreach (fr_log[i])
      if (fr_log[i].cyc >= from && fr_log[i].rob == prog[slot(s)].rob && (cause < 0 || fr_log[i].cause == cause))
        return fr_log[i].cyc;
    return -1;
  endfunction

  function automatic int wb_first(int s, int from);
    foreach (wb_log[i]) if (wb_log[i].seq == s && wb_log[i].cyc >= from) return i;
    return -1;
  endfunction

  function automatic bit [63:0] covered_value(int st, int ld);
    int shift = int'(prog[slot(ld)].addr - prog[slot(st)].addr);
    return extend(prog[slot(st)].data >> (8 * shift), prog[slot(ld)].size, prog[slot(ld)].sign);
  endfunction

  task automatic send_coh(longint line, bit kind, output int sent);
    int count = st_coh;
    int t0 = cyc;
    coh_next_line = line;
    coh_next_kind = kind;
    while (st_coh == count) begin
      if (cyc - t0 > 50) fail("coherence request not taken");
      tick();
    end
    sent = coh_last_cyc;
  endtask

  task automatic wait_drained(int limit = 200);
    int t0 = cyc;
    while (drain_q.size() > 0) begin
      if (cyc - t0 > limit) fail("store buffer did not drain");
      tick();
    end
  endtask

  // a flush kills a store that a load waits on
  task automatic t_flush_linked();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      int st;
      int ld;
      int sq_idx;
      int lq_idx;
      commit_limit = gen_seq;
      st = push_store(at(0, 8 * round), SIZE_DOUBLE, urand64());
      ld = push_load(at(0, 8 * round), round == 0 ? SIZE_DOUBLE : SIZE_WORD, 1);
      prog[slot(st)].data_hold = 1;
      hold(ld);
      wait_sent(st);
      tick();
      let_addr(ld);
      wait_sent(ld);
      tick(10);
      if (prog[slot(ld)].done) fail("setup: load finished before the data of its store");
      sq_idx = prog[slot(st)].idx;
      lq_idx = prog[slot(ld)].idx;
      flush_drop = round == 1;
      flush_at = st;
      tick();
      while (flush_at >= 0) tick();
      flush_drop = 0;
      if (round == 0) begin
        // the same store and load come back, and the data is still held
        hold(ld);
        wait_sent(st);
        tick();
        let_addr(ld);
        wait_sent(ld);
        tick(10);
        if (prog[slot(ld)].done) fail("load finished before the data of its store after the flush");
        let_data(st);
        wait_done(ld, 60);
        commit_limit = NEVER;
        wait_idle();
      end else begin
        // new ops take both entries, the load must not inherit the old wait
        int st2 = push_store(at(1, 0), SIZE_DOUBLE, urand64());
        int ld2 = push_load(at(0, 8), SIZE_DOUBLE, 0);
        prog[slot(st2)].data_hold = 1;
        wait_sent(ld2);
        if (prog[slot(st2)].idx != sq_idx || prog[slot(ld2)].idx != lq_idx)
          fail($sformatf("setup: new ops in SQ %0d and LQ %0d, the killed ones were in SQ %0d and LQ %0d",
                         prog[slot(st2)].idx, prog[slot(ld2)].idx, sq_idx, lq_idx));
        wait_done(ld2, 40);
        let_data(st2);
        commit_limit = NEVER;
        wait_idle();
      end
    end
  endtask

  // store address in the S0 or S1 cycle of a younger load of its address, the last two rounds with a
  // line-crossing load and the address in the S1 cycle of its first pass
  task automatic t_meet_store_addr();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 6; round++) begin
      int stage = round < 4 ? round % 2 : 1;
      int pipe = round < 4 ? round / 2 : round - 4;
      bit split = round >= 4;
      int limit = (split && round == 4) ? 4 : 3;
      int st;
      int ld;
      int t;
      int n;
      int f;
      int w;
      commit_limit = gen_seq;
      if (!split) begin
        st = push_store(at(round, 8), SIZE_DOUBLE, urand64());
        ld = push_load(at(round, 8), SIZE_DOUBLE, 0);
      end else begin
        line_present[line_pool[round-4]+1] = 1;
        st = push_store(at(round - 4, round == 4 ? 60 : 64), SIZE_WORD, urand64());
        ld = push_load(at(round - 4, 60), SIZE_DOUBLE, 0);
      end
      prog[slot(st)].addr_hold = 1;
      hold(ld);
      prog[slot(ld)].port = pipe;
      wait_disp(ld);
      tick(3);
      let_addr(ld);
      t = cyc;
      if (stage == 0) let_addr(st);
      tick();
      if (stage == 1) let_addr(st);
      n = t + stage;
      tick();
      if (prog[slot(ld)].t_addr != t || prog[slot(st)].t_addr != n || prog[slot(ld)].addr_pipe != pipe)
        fail("setup: addresses not sent in the planned cycles");
      commit_limit = NEVER;
      wait_idle();

      // the value that committed was checked against the reference model
      f = fr_first(ld, n, FLUSH_STORE_LOAD);
      w = wb_first(ld, t);
      if (f >= 0 && f <= n + limit)
        $display("meet: store address with the %sload in S%0d on pipe %0d, flush request in N+%0d",
                 split ? string'("line-crossing ") : "", stage, pipe, f - n);
      else if (w >= 0 && wb_log[w].data == prog[slot(ld)].res)
        $display("meet: store address with the %sload in S%0d on pipe %0d, first writeback correct",
                 split ? string'("line-crossing ") : "", stage, pipe);
      else
        fail($sformatf("store address with the load in S%0d: first writeback %h, committed %h, flush request %s",
                       stage, w >= 0 ? wb_log[w].data : 64'hx, prog[slot(ld)].res,
                       f < 0 ? string'("none") : $sformatf("in N+%0d", f - n)));
    end
  endtask

  // target 2
  task automatic t_lat_flush_request();
    int worst = 0;
    bit [1:0] st_size[4] = '{SIZE_DOUBLE, SIZE_WORD, SIZE_DOUBLE, SIZE_DOUBLE};
    bit [1:0] ld_size[4] = '{SIZE_DOUBLE, SIZE_HALF, SIZE_BYTE, SIZE_WORD};
    int ld_off[4] = '{8, 10, 15, 12};
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      int st;
      int l1;
      int l2 = -1;
      int n;
      int f;
      int t0;
      commit_limit = gen_seq;
      st = push_store(at(round, 8), st_size[round], urand64());
      l1 = push_load(at(round, ld_off[round]), ld_size[round], 1);
      if (round == 3) l2 = push_load(at(round, 8), SIZE_DOUBLE, 0);
      prog[slot(st)].addr_hold = 1;
      hold(l1);
      if (l2 >= 0) hold(l2);
      wait_disp(l2 >= 0 ? l2 : l1);
      tick(3);
      let_addr(l1);
      if (l2 >= 0) let_addr(l2);
      wait_done(l1);
      if (l2 >= 0) wait_done(l2);
      tick(2);
      let_addr(st);
      tick();
      n = prog[slot(st)].t_addr;
      t0 = cyc;
      commit_limit = NEVER;
      while (fr_first(l1, n) < 0 && cyc - t0 < 30) tick();
      f = fr_first(l1, n, FLUSH_STORE_LOAD);
      if (f < 0) fail($sformatf("no store-load flush request for the load that the store address passed (round %0d)", round));
      $display("flush request: %0d cycles after the store address", f - n);
      if (f - n > 3) fail($sformatf("flush request %0d cycles after the store address, the limit is 3", f - n));
      if (l2 >= 0 && fr_first(l2, n) >= 0 && fr_first(l2, n) <= f)
        fail("flush request named the younger of two violating loads");
      if (f - n > worst) worst = f - n;
      wait_idle();
    end
    tick(2);
    reg_expect(REG_CNT_FLUSH_STORE_LOAD, 4, "FLUSH_STORE_LOAD after four violations");
    reg_expect(REG_CNT_FLUSH_ORDER, 0, "FLUSH_ORDER");
  endtask

  // design review: forward source of a committed store
  task automatic t_fwd_source();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      int x;
      int y;
      int l;
      int w;
      int n;
      int f;
      commit_limit = gen_seq;
      x = push_store(at(0, 0), SIZE_DOUBLE, urand64());
      y = push_store(at(0, 0), SIZE_DOUBLE, urand64());
      l = push_load(at(0, 0), SIZE_DOUBLE, 0);
      prog[slot(y)].addr_hold = 1;
      hold(l);
      wait_sent(x);
      tick(2);
      let_addr(l);
      wait_done(l);
      w = wb_first(l, 0);
      if (wb_log[w].data != prog[slot(x)].data) fail("setup: load did not forward from the older store");

      // the store commits, and in the second round stays in the store buffer
      lane_hold = round == 1;
      commit_limit = y;
      wait_retired(x);
      if (round == 0) wait_drained();
      tick(3);
      let_addr(y);
      tick();
      n = prog[slot(y)].t_addr;
      commit_limit = NEVER;
      tick(8);
      lane_hold = 0;
      wait_idle();
      f = fr_first(l, n, FLUSH_STORE_LOAD);
      if (f < 0 || f > n + 3)
        fail($sformatf("load that forwarded from a committed store was not flushed by N+3 when a younger store resolved (%s)",
                       f < 0 ? string'("no request") : $sformatf("request in N+%0d", f - n)));
      $display("forward source: store %s, flush request in N+%0d", round == 0 ? string'("drained") : "in the store buffer", f - n);
    end
  endtask

  // design review: forwarded younger load marked by an invalidation
  task automatic t_fwd_marked();
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 2; round++) begin
      int x;
      int lo;
      int ly;
      int w;
      int c;
      int f;
      commit_limit = gen_seq;
      x = push_store(at(0, 8 * round), SIZE_DOUBLE, urand64());
      lo = push_load(at(0, 8 * round), SIZE_DOUBLE, 0);
      ly = push_load(at(0, 8 * round + 4 * round), round == 0 ? SIZE_DOUBLE : SIZE_WORD, 0);
      hold(lo);
      hold(ly);
      wait_sent(x);
      tick(2);
      let_addr(ly);
      wait_done(ly);
      w = wb_first(ly, 0);
      if (wb_log[w].data != covered_value(x, ly)) fail("setup: younger load did not forward from the store");
      commit_limit = lo;
      wait_retired(x);
      wait_drained();
      tick(2);
      remote_next = 1;
      remote_next_dw = byte_pa(x, 0) >>> 3;
      remote_next_data = urand64();
      send_coh(first_line(x), COH_INVALIDATE, c);
      tick(2);
      let_addr(lo);
      commit_limit = NEVER;
      wait_idle();
      f = fr_first(ly, c, FLUSH_LOAD_LOAD);
      if (f < 0) fail("forwarded younger load marked by an invalidation was not flushed when the older load read the new value");
      $display("marked forward: invalidation in cycle C, load-load flush request in C+%0d", f - c);
    end
  endtask

  // design review: 8-byte load at line offset 60 and an older store to either line
  task automatic t_split_load();
    make_pools(4, 0);
    all_present();
    line_present[line_pool[0]+1] = 1;
    for (int round = 0; round < 3; round++) begin
      int st;
      int ld;
      int t;
      int n;
      int f;
      commit_limit = gen_seq;
      case (round)
        0: st = push_store(at(0, 60), SIZE_WORD, urand64());
        1: st = push_store(at(0, 64), SIZE_WORD, urand64());
        default: st = push_store(at(0, 56), SIZE_DOUBLE, urand64());
      endcase
      ld = push_load(at(0, 60), SIZE_DOUBLE, 0);
      prog[slot(st)].addr_hold = 1;
      hold(ld);
      wait_disp(ld);
      tick(3);
      let_addr(ld);
      t = cyc;
      wait_done(ld);
      if (prog[slot(ld)].t_done != t + 5) fail("setup: line-crossing load did not complete in 5 cycles");
      tick(2);
      let_addr(st);
      tick();
      n = prog[slot(st)].t_addr;
      commit_limit = NEVER;
      wait_idle();
      f = fr_first(ld, n, FLUSH_STORE_LOAD);
      if (f < 0 || f > n + 3)
        fail($sformatf("line-crossing load not flushed by N+3 when an older store to its %s line resolved (%s)",
                       round == 1 ? string'("second") : "first", f < 0 ? string'("no request") : $sformatf("request in N+%0d", f - n)));
      $display("split load: store to the %s line, flush request in N+%0d", round == 1 ? string'("second") : "first", f - n);
    end
  endtask

  // invalidation between two loads of one line that performed out of order
  task automatic t_order_inval();
    longint r;
    int writes = 0;
    make_pools(4, 0);
    make_remote(1);
    all_present();
    r = remote_pool[0];
    line_present[r] = 1;
    for (int round = 0; round < 3; round++) begin
      int lo;
      int ly;
      int c;
      int f;
      bit kind = round == 1 ? COH_EVICT : COH_INVALIDATE;
      commit_limit = gen_seq;
      lo = push_load(PA_W'((r <<< 6) + 8), SIZE_DOUBLE, 0);
      ly = push_load(PA_W'((r <<< 6) + (round == 2 ? 16 : 8)), SIZE_DOUBLE, 0);
      hold(lo);
      hold(ly);
      wait_disp(ly);
      tick(2);
      let_addr(ly);
      wait_done(ly);
      send_coh(r, kind, c);
      tick(2);
      let_addr(lo);
      commit_limit = NEVER;
      wait_idle();
      f = fr_first(ly, c, FLUSH_LOAD_LOAD);
      if (f < 0)
        fail($sformatf("younger load not flushed after an %s between it and an older load of its line",
                       kind == COH_EVICT ? string'("eviction") : "invalidation"));
      if (load_version(ly) != remote_version[r])
        fail($sformatf("younger load retired version %0d, the line is at version %0d", load_version(ly), remote_version[r]));
      $display("load-load: %s in cycle C, flush request in C+%0d", kind == COH_EVICT ? string'("eviction") : "invalidation", f - c);
    end
    if (remote_version[r] != 2) fail("setup: remote writes not made");
  endtask

  // page-crossing accesses whose second page is not the next one
  task automatic t_page_crossing();
    longint page;
    longint other;
    longint p1;
    int ld;
    int st;
    int n;
    int f;
    bit [PA_W-1:0] edge_addr;
    make_pools(4, 0);
    all_present();
    page = longint'(urand64() & 64'h0000_00ff_ffff_fffe);
    other = page + 2 + 2 * longint'(urand(1, 1000));
    p1 = page + 1;
    edge_addr = PA_W'((page <<< 12) + 12'hffc);
    line_present[(page<<<6)|63] = 1;
    line_present[p1<<<6] = 1;
    line_present[other<<<6] = 1;

    // loads from both mappings
    ld = push_load(edge_addr, SIZE_DOUBLE, 0);
    prog[slot(ld)].ppn2 = PPN_W'(other);
    void'(push_load(edge_addr, SIZE_DOUBLE, 0));
    wait_idle();
    if (!requested_line(ld, other <<< 6, prog[slot(ld)].t_addr)) fail("second half of the load not read from the ppn2 page");

    // a store through the remapped page, read back through both
    st = push_store(edge_addr, SIZE_DOUBLE, urand64());
    prog[slot(st)].ppn2 = PPN_W'(other);
    void'(push_load(PA_W'(other <<< 12), SIZE_WORD, 0));
    void'(push_load(edge_addr, SIZE_WORD, 1));
    ld = push_load(edge_addr, SIZE_DOUBLE, 0);
    prog[slot(ld)].ppn2 = PPN_W'(other);
    void'(push_load(PA_W'(p1 <<< 12), SIZE_WORD, 0));
    ld = push_load(edge_addr + 2, SIZE_WORD, 0);
    prog[slot(ld)].ppn2 = PPN_W'(other);
    wait_idle();

    // the same store resolving after a younger load of its second half
    commit_limit = gen_seq;
    st = push_store(edge_addr, SIZE_DOUBLE, urand64());
    prog[slot(st)].ppn2 = PPN_W'(other);
    ld = push_load(PA_W'((other <<< 12) + 2), SIZE_HALF, 0);
    prog[slot(st)].addr_hold = 1;
    hold(ld);
    wait_disp(ld);
    tick(3);
    let_addr(ld);
    wait_done(ld);
    tick(2);
    let_addr(st);
    tick();
    n = prog[slot(st)].t_addr;
    commit_limit = NEVER;
    wait_idle();
    f = fr_first(ld, n, FLUSH_STORE_LOAD);
    if (f < 0 || f > n + 3) fail("load of the ppn2 page not flushed by N+3 when the page-crossing store resolved");
    $display("page crossing: page %h offset ffc, second page %h, flush request in N+%0d", page, other, f - n);
  endtask

  // reference-simulator traces
  typedef struct {
    bit is_store;
    bit [PA_W-1:0] addr;
    bit [1:0] size;
    bit sign;
    bit [63:0] value;
    bit [63:0] pc;
  } trace_op_t;

  function automatic string source_dir();
    string f = `__FILE__;
    for (int i = f.len() - 1; i >= 0; i--) if (f[i] == "/") return f.substr(0, i);
    return "./";
  endfunction

  task automatic t_spike(string name);
    string path;
    string text;
    int fd;
    int number = 0;
    trace_op_t ops[$];
    bit lines[longint];
    int next = 0;
    int loads = 0;
    int checked = 0;
    int t0;
    if (!$value$plusargs("TRACE=%s", path)) path = {source_dir(), "../tests/cases/spike/", name, ".trace"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    noisy();
    make_pools(1, 0);
    line_pool.delete();
    while ($fgets(text, fd) > 0) begin
      bit [63:0] a;
      bit [63:0] v;
      bit [63:0] pc;
      int size;
      byte kind;
      byte sign;
      trace_op_t o;
      number++;
      if (number <= 2 || text.len() < 2) continue;
      kind = text[0];
      if (kind == "M") begin
        if ($sscanf(text, "M %h %h", a, v) != 2) fail($sformatf("%s line %0d: cannot read", path, number));
        mem_l1[longint'(a >> 3)] = v;
        mem_ref[longint'(a >> 3)] = v;
        lines[longint'(a >> 6)] = 1;
        continue;
      end
      if (kind == "L") begin
        if ($sscanf(text, "L %h %d %c %h %h", a, size, sign, v, pc) != 5)
          fail($sformatf("%s line %0d: cannot read", path, number));
        o.sign = sign == "s";
      end else if (kind == "S") begin
        if ($sscanf(text, "S %h %d %h %h", a, size, v, pc) != 4) fail($sformatf("%s line %0d: cannot read", path, number));
        o.sign = 0;
      end else begin
        fail($sformatf("%s line %0d: unknown record", path, number));
        continue;
      end
      o.is_store = kind == "S";
      o.addr = PA_W'(a);
      o.size = 2'($clog2(size));
      o.value = v;
      o.pc = pc;
      if (size != nbytes(o.size)) fail($sformatf("%s line %0d: size %0d", path, number, size));
      ops.push_back(o);
      lines[longint'(a >> 6)] = 1;
    end
    $fclose(fd);
    foreach (lines[l]) line_pool.push_back(l);
    presence_random();
    pml_coh = 10;
    pml_flush = 2;
    $display("trace %s: %0d ops on %0d lines", path, ops.size(), line_pool.size());

    t0 = cyc;
    while (next < ops.size() || !program_idle()) begin
      while (next < ops.size() && gen_seq - ret_seq < RING / 2) begin
        int s = push_op(ops[next].is_store, ops[next].addr, ops[next].size, ops[next].sign, ops[next].value);
        prog[slot(s)].pc = ops[next].pc;
        if (!ops[next].is_store) begin
          prog[slot(s)].has_expect = 1;
          prog[slot(s)].expect_value = ops[next].value;
          loads++;
        end
        next++;
      end
      if (cyc - t0 > 40 * ops.size() + 20000) fail("trace did not finish");
      tick();
    end
    if (st_loads != loads) fail($sformatf("%0d loads retired, the trace has %0d", st_loads, loads));
  endtask

  // address generation faults and L1D errors
  task automatic t_exceptions();
    int n = 0;
    make_pools(4, 2);
    all_present();
    line_present[err_pool[1]] = 0;
    for (int round = 0; round < 3; round++) begin
      int s;
      s = push_load(at(0, 0), SIZE_DOUBLE, 0);
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = CAUSE_LOAD_PAGE;
      void'(push_load(at(0, 8), SIZE_DOUBLE, 0));
      s = push_store(at(1, 0), SIZE_DOUBLE, urand64());
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = CAUSE_STORE_ACCESS;
      void'(push_store(at(1, 8), SIZE_WORD, urand64()));
      s = push_load(at(2, 16), SIZE_HALF, 1);
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = 5'(urand(0, 31));
      s = push_store(at(2, 16), SIZE_HALF, urand64());
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = CAUSE_STORE_PAGE;
      void'(push_load(at(2, 16), SIZE_HALF, 1));
      void'(push_load(PA_W'((err_pool[0] <<< 6) + 16), SIZE_WORD, 0));
      void'(push_load(PA_W'((err_pool[1] <<< 6) + 8), SIZE_DOUBLE, 1));
      void'(push_load(at(0, 5), SIZE_WORD, 1));
      n += 6;
      wait_idle();
      addr_delay_max = 5;
      data_delay_max = 5;
    end
    if (st_exc != n) fail($sformatf("%0d exceptions taken, %0d expected", st_exc, n));
  endtask

  function automatic bit speculative_by_name(string name);
    int n = name.len();
    if (n > 5 && name.substr(n - 5, n - 1) == "_spec") return 1;
    if (n > 6 && name.substr(0, 5) == "spike_") return 1;
    case (name)
      "throughput", "flush_linked_store", "meet_store_addr", "latency_flush_request", "review_forward_source",
          "review_forward_marked", "review_split_load", "order_invalidate", "latency_line_crossing", "page_crossing",
          "commit_after_data":
        return 1;
      default: return 0;
    endcase
  endfunction

  // the speculative random tests and the traces run with merging on, as CTRL comes out of reset
  function automatic bit coalesce_by_name(string name);
    int n = name.len();
    if (n > 10 && name.substr(0, 4) == "rand_" && name.substr(n - 5, n - 1) == "_spec") return 1;
    if (n > 6 && name.substr(0, 5) == "spike_") return 1;
    return ctrl_test_owns(name);
  endfunction

  // Each group of tests runs in a process of its own, and each test task is called from one place.
  // Every task is inlined into its caller in the C++ model, and a single process that held every
  // test became one function that the C++ compiler took about ten minutes to optimize.
  string test_base;
  int test_group = 0;
  bit test_done = 0;

  localparam int GROUP_DIRECTED = 1;
  localparam int GROUP_RANDOM = 2;
  localparam int GROUP_FORWARD = 3;
  localparam int GROUP_REVIEW = 4;
  localparam int GROUP_ATOMIC = 5;
  localparam int GROUP_MDP = 6;
  localparam int GROUP_SB = 7;
  localparam int GROUP_CTRL = 8;
  localparam int GROUP_TIMING = 9;

  function automatic int test_group_of(string name);
    if (atomic_test_owns(name)) return GROUP_ATOMIC;
    if (mdp_test_owns(name)) return GROUP_MDP;
    if (sb_test_owns(name)) return GROUP_SB;
    if (ctrl_test_owns(name)) return GROUP_CTRL;
    if (timing_test_owns(name)) return GROUP_TIMING;
    case (name)
      "smoke", "throughput", "regs", "exceptions", "line_crossing", "page_crossing", "reset_traffic",
          "commit_after_data", "rob_wrap", "flush_then_dispatch", "drain_two_lanes", "conservative_wait",
          "fill_wake_many":
        return GROUP_DIRECTED;
      "rand_basic", "rand_mixed", "rand_flush", "rand_misaligned", "rand_inline", "rand_basic_spec",
          "rand_mixed_spec", "rand_flush_spec", "rand_misaligned_spec", "rand_inline_spec", "rand_nonalias",
          "rand_nonalias_spec", "rand_remote_spec", "spike_list", "spike_memmove", "spike_mixed",
          "spike_recurse":
        return GROUP_RANDOM;
      "fwd_full", "fwd_partial", "fwd_span", "fwd_store_buffer", "fwd_store_buffer_pipe1", "sb_wrap_forward",
          "latency_hit", "latency_forward", "latency_data_wake", "latency_contended", "latency_flush_request",
          "latency_line_crossing", "meet_data_in_s2", "meet_store_addr":
        return GROUP_FORWARD;
      "review_commit_snapshot", "review_wake_data_s1", "review_wake_data_s2", "review_wake_data_s3",
          "review_wake_fill_s1", "review_wake_fill_s2", "review_wake_fill_s3", "review_link_reuse",
          "review_group_split", "review_forward_source", "review_forward_marked", "review_split_load",
          "flush_linked_store", "order_invalidate", "split_fill_s3":
        return GROUP_REVIEW;
      default: return 0;
    endcase
  endfunction

  // random level of each program name
  function automatic int rand_level(string name);
    case (name)
      "rand_basic", "rand_basic_spec": return 0;
      "rand_mixed", "rand_mixed_spec": return 1;
      "rand_flush", "rand_flush_spec": return 2;
      "rand_misaligned", "rand_misaligned_spec": return 3;
      default: return 4;
    endcase
  endfunction

  // stage of a review test named ..._s1 to _s3
  function automatic int stage_of(string name);
    return name.substr(name.len() - 1, name.len() - 1).atoi();
  endfunction

  initial begin
    wait (test_group == GROUP_DIRECTED);
    case (test_base)
      "smoke": t_smoke();
      "throughput": t_throughput();
      "regs": t_regs();
      "exceptions": t_exceptions();
      "line_crossing": t_line_crossing();
      "page_crossing": t_page_crossing();
      "reset_traffic": t_reset_traffic();
      "commit_after_data": t_commit_after_data();
      "rob_wrap": t_rob_wrap();
      "flush_then_dispatch": t_flush_dispatch();
      "drain_two_lanes": t_drain_lanes();
      "conservative_wait": t_conservative_wait();
      "fill_wake_many": t_fill_wake_many();
      default: fail($sformatf("test %s is not in its group", test_base));
    endcase
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_RANDOM);
    case (test_base)
      "rand_nonalias", "rand_nonalias_spec": t_rand_nonalias();
      "rand_remote_spec": t_rand_remote();
      "spike_list", "spike_memmove", "spike_mixed", "spike_recurse":
        t_spike(test_base.substr(6, test_base.len() - 1));
      default: t_rand(rand_level(test_base), test_base.len() > 5 && test_base.substr(test_base.len() - 5, test_base.len() - 1) == "_spec");
    endcase
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_FORWARD);
    case (test_base)
      "fwd_full": t_fwd_full();
      "fwd_partial": t_fwd_partial();
      "fwd_span": t_fwd_span();
      "fwd_store_buffer": t_fwd_sb();
      "fwd_store_buffer_pipe1": t_fwd_sb_pipe1();
      "sb_wrap_forward": t_sb_wrap_forward();
      "latency_hit": t_lat_hit();
      "latency_forward": t_lat_forward();
      "latency_data_wake": t_lat_data_wake();
      "latency_contended": t_lat_contended();
      "latency_flush_request": t_lat_flush_request();
      "latency_line_crossing": t_lat_line_crossing();
      "meet_data_in_s2": t_meet_data_s2();
      "meet_store_addr": t_meet_store_addr();
      default: fail($sformatf("test %s is not in its group", test_base));
    endcase
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_REVIEW);
    case (test_base)
      "review_commit_snapshot": t_snapshot_commit();
      "review_wake_data_s1", "review_wake_data_s2", "review_wake_data_s3": t_wake_data(stage_of(test_base));
      "review_wake_fill_s1", "review_wake_fill_s2", "review_wake_fill_s3": t_wake_fill(stage_of(test_base));
      "review_link_reuse": t_linked_reuse();
      "review_group_split": t_group_tail();
      "review_forward_source": t_fwd_source();
      "review_forward_marked": t_fwd_marked();
      "review_split_load": t_split_load();
      "flush_linked_store": t_flush_linked();
      "order_invalidate": t_order_inval();
      "split_fill_s3": t_split_fill();
      default: fail($sformatf("test %s is not in its group", test_base));
    endcase
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_ATOMIC);
    run_atomic_test(test_base);
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_MDP);
    run_mdp_test(test_base);
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_SB);
    run_sb_test(test_base);
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_CTRL);
    run_ctrl_test(test_base);
    test_done = 1;
  end

  initial begin
    wait (test_group == GROUP_TIMING);
    run_timing_test(test_base);
    test_done = 1;
  end

  task automatic run_test();
    bit counts = test_name != "regs";
    int mode;
    int n = test_name.len();
    string base = test_name;

    // name_nocoal runs test name with COALESCE_DISABLE set
    if (n > 7 && test_name.substr(n - 7, n - 1) == "_nocoal") base = test_name.substr(0, n - 8);
    coalesce_on = base == test_name && coalesce_by_name(base);
    conservative = !speculative_by_name(base);
    if (atomic_test_owns(base)) conservative = !atomic_test_speculative(base);
    if (mdp_test_owns(base)) conservative = !mdp_test_speculative(base);
    if (sb_test_owns(base)) conservative = !sb_test_speculative(base);
    if (ctrl_test_owns(base)) conservative = 0;
    if ($value$plusargs("CONSERVATIVE=%d", mode)) conservative = mode != 0;
    else if ($test$plusargs("CONSERVATIVE")) conservative = 1;
    if (test_group_of(base) == 0) fail($sformatf("unknown test %s", test_name));
    if (counts) start();
    else begin
      quiet();
      do_reset();
    end
    test_base = base;
    own_pcs = test_group_of(base) != GROUP_MDP;
    test_group = test_group_of(base);
    wait (test_done);
    end_checks(counts, 1);
    print_stats();
  endtask

`include "tb_tests_timing.svh"
