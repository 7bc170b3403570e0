  function automatic bit sb_test_owns(string name);
    case (name)
      "flush_crossing_source", "flush_cancel_candidate", "flush_wait_s3": return 1;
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
  // request or a miss, and stays a candidate of that store
  task automatic t_flush_wait_s3();
    bit [31:0] count;
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 4; round++) begin
      int pipe = round % 2;
      bit miss = round >= 2;
      int st;
      int ld;
      int t;
      int n;
      int f;
      int w;
      bit found = 0;
      bit refused = 0;

      commit_limit = gen_seq;
      st = push_store(at(round, 16), SIZE_DOUBLE, urand64());
      ld = push_load(at(round, 16), SIZE_DOUBLE, 0);
      prog[slot(st)].addr_hold = 1;
      prog[slot(ld)].port = pipe;
      hold(ld);
      wait_disp(ld);
      while (!prog[slot(st)].data_sent) tick();
      tick(3);
      if (miss) line_present[line_pool[round]] = 0;

      // load address in N-1, store address and the load's S1 in N
      let_addr(ld);
      t = cyc;
      tick();
      let_addr(st);
      n = cyc;
      if (!miss) conflict_force[pipe] = 1;
      tick();
      wait_request(ld, n);
      f = fr_first(ld, n, FLUSH_STORE_LOAD);
      foreach (req_log[i])
        if (req_log[i].cyc == n && req_log[i].pipe == pipe && req_log[i].addr == prog[slot(ld)].addr) begin
          found = 1;
          refused = !req_log[i].accepted;
        end
      w = wb_first(ld, t);
      if (prog[slot(ld)].t_addr != t || prog[slot(ld)].addr_pipe != pipe || prog[slot(st)].t_addr != n || t != n - 1)
        fail("setup: load and store addresses not sent in the planned cycles");
      if (!found || refused == miss)
        fail($sformatf("setup: the load's S1 request in cycle %0d was not %s", n, miss ? "a miss" : "refused"));
      if (w >= 0 && wb_log[w].cyc == t + 4) fail("setup: the load wrote back from its first pass");
      $display("wait in S3: %s on pipe %0d, flush request %s", miss ? "miss" : "bank refusal", pipe,
               f < 0 ? string'("none") : $sformatf("in N+%0d", f - n));
      if (f < 0 || f > n + 3)
        fail($sformatf("load sent to a wait in S3 in N+2 (%s) by the store address in N was not requested by N+3",
                       miss ? "miss" : "bank refusal"));
      commit_limit = NEVER;
      wait_idle();
      tick(2);
      reg_read(REG_CNT_FLUSH_STORE_LOAD, count);
      if (count != 32'(round + 1))
        fail($sformatf("FLUSH_STORE_LOAD reads %0d after %0d rounds with one request each", count, round + 1));
    end
  endtask
