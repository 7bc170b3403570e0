  function automatic bit ctrl_test_owns(string name);
    return name == "ctrl_traffic" || name == "ctrl_traffic_speculative" || name == "ctrl_conservative_edge";
  endfunction

  task automatic run_ctrl_test(string name);
    case (name)
      "ctrl_traffic": t_ctrl_traffic(1);
      "ctrl_traffic_speculative": t_ctrl_traffic(0);
      "ctrl_conservative_edge": t_ctrl_conservative_edge();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  int ctrl_next_check;
  int ctrl_held_loads;
  int ctrl_flips[3];

  // MDP_DISABLE phase: the loads allocated before it started, and PRED_WAIT once they have left
  bit blind_on;
  int blind_write_cyc;
  int blind_mark;
  bit blind_base_valid;
  bit [31:0] blind_base;
  int blind_windows;

  // A load whose first S1 was in conservative mode waits for every older address it did not have
  // there, so it writes back no earlier than 4 cycles after the last of them.
  function automatic void check_conservative_loads();
    while (ctrl_next_check < ret_seq) begin
      int s = ctrl_next_check;
      int first;
      int last = -1;
      ctrl_next_check++;
      if (prog[slot(s)].is_store) continue;
      first = prog[slot(s)].t_addr + 1;
      if (!conservative_at(first)) continue;
      for (int o = s - 1; o >= 0 && o > s - RING / 2; o--) begin
        if (prog[slot(o)].t_commit < first) break;
        if (takes_addr(o) && prog[slot(o)].t_addr >= first && prog[slot(o)].t_addr > last) last = prog[slot(o)].t_addr;
      end
      if (last < 0) continue;
      ctrl_held_loads++;
      if (prog[slot(s)].t_done < last + 4)
        fail($sformatf("%s entered S1 in conservative mode (CTRL written in cycle %0d) in cycle %0d and wrote back in cycle %0d, an older address came in cycle %0d",
                       op_text(s), ctrl_written_before(first), first, prog[slot(s)].t_done, last));
    end
  endfunction

  function automatic bit blind_loads_left();
    for (int s = ret_seq; s < blind_mark && s < disp_seq; s++)
      if (!prog[slot(s)].is_store && prog[slot(s)].disp && prog[slot(s)].t_disp <= blind_write_cyc) return 0;
    return 1;
  endfunction

  // the counter is read a few cycles after the last predicted load has left, since events land a cycle late
  task automatic blind_step();
    if (!blind_on || blind_base_valid || !blind_loads_left()) return;
    tick(4);
    reg_read(REG_CNT_PRED_WAIT, blind_base);
    blind_base_valid = 1;
  endtask

  task automatic ctrl_write(bit [31:0] value);
    bit [31:0] old = ctrl_value;
    bit [31:0] waits;
    if (old[CTRL_MDP_DISABLE_BIT] && !value[CTRL_MDP_DISABLE_BIT] && blind_base_valid) begin
      reg_read(REG_CNT_PRED_WAIT, waits);
      blind_windows++;
      if (waits != blind_base)
        fail($sformatf("PRED_WAIT went from %0d to %0d while every live load was allocated with MDP_DISABLE set",
                       blind_base, waits));
    end
    for (int i = 0; i < 3; i++) if (old[i] != value[i]) ctrl_flips[i]++;
    reg_write(REG_CTRL, value);
    if (!old[CTRL_MDP_DISABLE_BIT] && value[CTRL_MDP_DISABLE_BIT]) begin
      blind_on = 1;
      blind_write_cyc = ctrl_write_cyc;
      blind_mark = disp_seq;
      blind_base_valid = 0;
    end
    if (!value[CTRL_MDP_DISABLE_BIT]) blind_on = 0;
  endtask

  // random traffic with CTRL written at random times, each field flipping on its own draw, CONSERVATIVE
  // only when flip_conservative is set
  task automatic t_ctrl_traffic(bit flip_conservative);
    int ops = 4000;
    int t0 = cyc;
    int writes = 0;
    bit [31:0] waits;
    bit [31:0] replays;
    noisy();
    make_pools(urand(2, 4), 0);
    add_page_pair();
    presence_random();
    next_pos = urand(0, 511);
    pct_load = 45;
    pct_misaligned = 10;
    pml_cross = 8;
    pml_flush = 6;
    pml_coh = 10;
    pct_late_store = 30;
    pct_lane_stall = urand(30, 70);
    pc_pool = 8;
    ctrl_next_check = ret_seq;
    ctrl_held_loads = 0;
    ctrl_flips = '{default: 0};
    blind_on = 0;
    blind_base_valid = 0;
    blind_windows = 0;
    reg_write(REG_MDP_CLEAR, urand(500, 3000));

    gen_random = 1;
    gen_target = st_loads + st_stores + ops;
    while (st_loads + st_stores < gen_target) begin
      int gap = pct(15) ? 0 : urand(10, 150);
      bit [31:0] value = ctrl_value;
      if (cyc - t0 > 60 * ops + 20000) fail("random program did not finish");
      for (int i = 0; i < gap; i++) begin
        tick();
        check_conservative_loads();
        blind_step();
      end
      for (int i = 0; i < 3; i++) if (pct(40) && (flip_conservative || i != CTRL_CONSERVATIVE_BIT)) value[i] = !value[i];
      ctrl_write(value);
      writes++;
    end
    gen_random = 0;
    ctrl_write(0);
    wait_idle();
    check_conservative_loads();
    tick(2);

    reg_read(REG_CNT_PRED_WAIT, waits);
    reg_read(REG_CNT_REPLAY_ADDR, replays);
    $display("ctrl: %0d writes, flips of CONSERVATIVE %0d, MDP_DISABLE %0d, COALESCE_DISABLE %0d", writes,
             ctrl_flips[CTRL_CONSERVATIVE_BIT], ctrl_flips[CTRL_MDP_DISABLE_BIT], ctrl_flips[CTRL_COALESCE_DISABLE_BIT]);
    $display("ctrl: %0d loads held in conservative mode, %0d store-load requests, REPLAY_ADDR %0d, PRED_WAIT %0d, %0d windows of PRED_WAIT held, %0d merges",
             ctrl_held_loads, st_fr[FLUSH_STORE_LOAD], replays, waits, blind_windows, st_merges);
    for (int i = 0; i < 3; i++)
      if (ctrl_flips[i] < 5 && (flip_conservative || i != CTRL_CONSERVATIVE_BIT))
        fail($sformatf("setup: CTRL bit %0d flipped only %0d times", i, ctrl_flips[i]));
    if (flip_conservative && (ctrl_held_loads == 0 || replays == 0))
      fail("setup: no load waited for an older address in conservative mode");
    if (st_fr[FLUSH_STORE_LOAD] == 0) fail("setup: no store-load flush request in speculative mode");
    if (MDP_EN && (waits == 0 || blind_windows == 0))
      fail($sformatf("setup: PRED_WAIT %0d and %0d windows with MDP_DISABLE set checked", waits, blind_windows));
    if (!MDP_EN && waits != 0) fail($sformatf("PRED_WAIT is %0d in a build without the predictor", waits));
    if (SB_COALESCE && SB_ENTRIES > SB_MERGE_OLDER + 1 && st_merges == 0) fail("setup: no merge while coalescing was on");
  endtask

  // CONSERVATIVE written in the cycle before a load's address (S0-1), after it (S1) and in it (S0), in
  // both directions, while an older store of another doubleword has no address. A write in cycle W takes
  // effect at the end of W, so a load whose S1 is in W+1 or later runs in the new mode.
  task automatic t_ctrl_conservative_edge();
    int place[6] = '{-1, -1, 1, 1, 0, 0};
    make_pools(4, 0);
    all_present();
    for (int round = 0; round < 6; round++) begin
      int k = place[round];
      bit to_conservative = round % 2 == 0;
      bit [31:0] old_mode = 32'(!to_conservative) << CTRL_CONSERVATIVE_BIT;
      bit [31:0] new_mode = 32'(to_conservative) << CTRL_CONSERVATIVE_BIT;
      bit waits = k <= 0 ? to_conservative : !to_conservative;
      int st;
      int ld;
      int s0;

      reg_write(REG_CTRL, old_mode);
      commit_limit = gen_seq;
      st = push_store(at(round % 4, 0), SIZE_DOUBLE, urand64());
      ld = push_load(at(round % 4, 32), SIZE_DOUBLE, 0);
      prog[slot(st)].addr_hold = 1;
      hold(ld);
      wait_disp(ld);
      tick(3);

      if (k < 0) begin
        reg_write(REG_CTRL, new_mode);
        let_addr(ld);
        tick();
      end else if (k == 0) begin
        let_addr(ld);
        reg_write(REG_CTRL, new_mode);
      end else begin
        let_addr(ld);
        tick();
        reg_write(REG_CTRL, new_mode);
      end
      s0 = prog[slot(ld)].t_addr;
      if (!prog[slot(ld)].addr_sent || ctrl_write_cyc != s0 + k)
        fail($sformatf("setup: CTRL written in cycle %0d, load address in cycle %0d, planned %0d cycles after it",
                       ctrl_write_cyc, s0, k));
      tick(15);
      $display("conservative edge: CONSERVATIVE %0d -> %0d written in S0%s, load %s", !to_conservative,
               to_conservative, k < 0 ? string'("-1") : k == 0 ? string'("") : "+1",
               prog[slot(ld)].done ? $sformatf("written back %0d cycles after its address", prog[slot(ld)].t_done - s0) :
                                     "waits");
      if (waits && prog[slot(ld)].done)
        fail($sformatf("load with CONSERVATIVE written %s in S0%s wrote back while an older store had no address",
                       to_conservative ? "1" : "0", k < 0 ? string'("-1") : k == 0 ? string'("") : "+1"));
      if (!waits && !(prog[slot(ld)].done && prog[slot(ld)].t_done == s0 + 4))
        fail($sformatf("load with CONSERVATIVE written %s in S0%s did not write back 4 cycles after its address",
                       to_conservative ? "1" : "0", k < 0 ? string'("-1") : k == 0 ? string'("") : "+1"));
      let_addr(st);
      commit_limit = NEVER;
      wait_idle();
    end
  endtask
