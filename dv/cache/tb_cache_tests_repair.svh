  // load responses of port 0, snoop responses with their data and the first rise of l1d_err
  typedef struct {
    int cyc;
    bit [1:0] status;
    bit [63:0] data;
  } repair_rsp_t;

  typedef struct {
    int cyc;
    bit held;
    bit dirty;
    line_t data;
  } repair_srsp_t;

  repair_rsp_t repair_ld0[$];
  repair_srsp_t repair_srsp[$];
  bit repair_logging = 0;
  int repair_err_rise = -1;

  always @(posedge clk) begin
    if (rst_n && live && repair_logging) begin
      if (l1ld0_rsp_valid) repair_ld0.push_back('{cyc, l1ld0_rsp_status, l1ld0_rsp_data});
      if (srsp_valid && srsp_ready) repair_srsp.push_back('{cyc, srsp_held, srsp_dirty, srsp_data});
      if (l1d_err && repair_err_rise < 0) repair_err_rise = cyc;
    end
  end

  function automatic longint repair_fresh_apart(longint avoid);
    longint line = fresh(urand(0, L1D_SETS - 1));
    while (set_of(line) == set_of(avoid)) line = fresh(urand(0, L1D_SETS - 1));
    return line;
  endfunction

  // the bytes of a store under its mask, compared with a doubleword read back
  function automatic string repair_bytes(bit [63:0] got, bit [63:0] want, bit [7:0] mask);
    for (int i = 0; i < 8; i++)
      if (mask[i] && got[8*i+:8] != want[8*i+:8])
        return $sformatf("byte %0d is %h, the store wrote %h", i, got[8*i+:8], want[8*i+:8]);
    return "";
  endfunction

  function automatic int repair_xfer_of(bit [DW_W-1:0] dw);
    foreach (u_store.xfer_log[i]) if (u_store.xfer_log[i].dw == dw) return i;
    return -1;
  endfunction

  function automatic int repair_srsp_at(int at);
    foreach (repair_srsp[i]) if (repair_srsp[i].cyc == at) return i;
    return -1;
  endfunction

  // an error record of line x, which answers status 3 afterwards
  task automatic repair_record(longint x, output int tag);
    int first = ld_log.size();
    tag = -1;
    u_home.err_grant_line[x] = 1;
    load(x, 0);
    wait_idle();
    for (int i = first; i < ld_log.size(); i++)
      if (longint'(ld_log[i].addr >> LINE_OFF_W) == x && ld_log[i].status == L1_MISS && tag < 0) tag = ld_log[i].tag;
    if (tag < 0) fail($sformatf("the load of line %h took no MSHR", x));
    first = ld_log.size();
    load(x, 8);
    wait_idle();
    if (ld_log.size() != first + 1 || ld_log[first].status != L1_ERROR)
      fail($sformatf("line %h does not answer status 3 after its error grant", x));
  endtask

  // read one doubleword on port 0 and return the response
  task automatic repair_read(longint line, int index, output repair_rsp_t rsp);
    int first = repair_ld0.size();
    int start = cyc;
    u_load0.push(addr_at(line, 8 * index), SIZE_DOUBLE);
    while (repair_ld0.size() == first) begin
      tick();
      if (cyc - start > 100) fail($sformatf("no response to the load of line %h", line));
    end
    rsp = repair_ld0[first];
    wait_idle();
  endtask

  // snoop a line ToI now and return its response
  task automatic repair_take(longint line, output repair_srsp_t rsp);
    int since = cyc;
    int seq = u_home.probe_now(line, SNP_TOI);
    int r;
    wait_tx(seq, 200);
    r = srsp_of(line, since);
    if (r < 0 || repair_srsp_at(u_home.srsp_log[r].cyc) < 0)
      fail($sformatf("no response to the snoop of line %h", line));
    rsp = repair_srsp[repair_srsp_at(u_home.srsp_log[r].cyc)];
    wait_idle();
  endtask

  // A payload of a line with an error record waits on lane 1 behind a GetM while the record is taken for a new
  // miss. After the grant it moves to lane 0 and must be written after a GetM of its own, never dropped.
  task automatic test_repair_err_record_taken();
    quiet();
    u_home.grant_min = 150;
    u_home.grant_max = 150;
    u_store.logging = 1;
    ld_log.delete();
    ld_logging = 1;
    repair_logging = 1;
    for (int round = 0; round < 2; round++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      longint y = repair_fresh_apart(x);
      int index = urand(0, 7);
      bit [63:0] value = urand64();
      bit [7:0] mask = round == 0 ? 8'hff : 8'(rand32()) | 8'h81;
      int record;
      int since;
      int start;
      int first;
      int taken = -1;
      int boundary;
      int drops_before;
      int t;
      int a;
      bit [31:0] status;
      repair_rsp_t rsp;
      repair_srsp_t snoop;
      string bad = "";

      repair_record(x, record);
      reg_write(L1R_ERR_STATUS, 32'h3);
      tick();
      if (l1d_err) fail("l1d_err high before the stores");

      // Y on lane 0 sends its GetM, X on lane 1 is looked up against the standing record
      u_store.xfer_log.delete();
      drops_before = drops;
      repair_err_rise = -1;
      since = cyc;
      store(y, urand(0, 7), urand64());
      store(x, index, value, mask);
      model_wait_acquire(y, 0, 50);
      tick(8);
      if (u_store.xfer_log.size() != 0) fail("a lane transferred before the grant of Y");

      // misses of other lines in consecutive cycles, one more than the MSHRs besides the record and the GetM
      first = ld_log.size();
      start = cyc + 2;
      for (int i = 0; i < L1D_MSHRS + 2; i++) begin
        longint z = repair_fresh_apart(x);
        if (i % 2 == 0) u_load0.push_at(start + i / 2, addr_at(z, 0), SIZE_DOUBLE);
        else u_load1.push_at(start + i / 2, addr_at(z, 8), SIZE_DOUBLE);
      end
      wait_idle(20000);

      for (int i = first; i < ld_log.size(); i++)
        if (ld_log[i].status == L1_MISS && ld_log[i].tag == record && taken < 0) taken = ld_log[i].cyc;
      if (taken < 0) fail($sformatf("no miss took MSHR %0d, the error record of line %h", record, x));
      boundary = taken + 1;

      // the payload of X left lane 1 only after the grant of Y, well after the record was taken
      t = repair_xfer_of(dw_at(x, index));
      if (t < 0) fail($sformatf("the payload of line %h was never transferred", x));
      if (u_store.xfer_log[t].cyc <= boundary)
        fail($sformatf("case not reached: the payload of line %h was transferred in cycle %0d, the record taken in %0d",
                       x, u_store.xfer_log[t].cyc, boundary));
      if (!u_store.xfer_log[t].written)
        bad = {bad, $sformatf("; payload of X transferred in cycle %0d was dropped", u_store.xfer_log[t].cyc)};
      if (drops != drops_before) bad = {bad, $sformatf("; %0d drops", drops - drops_before)};
      if (repair_err_rise >= 0) bad = {bad, $sformatf("; l1d_err high in cycle %0d", repair_err_rise)};
      reg_read(L1R_ERR_STATUS, status);
      if (status != 0) bad = {bad, $sformatf("; ERR_STATUS reads %h", status)};
      a = model_acquire_of(x, since);
      if (a < 0 || u_home.acq_log[a].kind != ACQ_GETM) bad = {bad, "; no GetM of X"};
      else if (u_home.acq_log[a].cyc <= boundary)
        bad = {bad, $sformatf("; GetM of X in cycle %0d, before the record was taken", u_home.acq_log[a].cyc)};

      // the bytes of X, from a load that hits and from the data of a snoop
      repair_read(x, index, rsp);
      if (rsp.status != L1_HIT) bad = {bad, $sformatf("; load of X answered status %0d", rsp.status)};
      else if (repair_bytes(rsp.data, value, mask) != "")
        bad = {bad, "; load of X: ", repair_bytes(rsp.data, value, mask)};
      repair_take(x, snoop);
      if (!snoop.held || !snoop.dirty)
        bad = {bad, $sformatf("; ToI of X answered held %0d dirty %0d", snoop.held, snoop.dirty)};
      else if (repair_bytes(snoop.data[64*index+:64], value, mask) != "")
        bad = {bad, "; snoop of X: ", repair_bytes(snoop.data[64*index+:64], value, mask)};

      $display("round %0d: record %0d of %h taken by the miss of cycle %0d, payload of X transferred in %0d%s",
               round, record, x, taken, u_store.xfer_log[t].cyc, bad == "" ? ", written" : bad);
      if (bad != "")
        fail($sformatf("payload of line %h transferred after its record was taken in cycle %0d%s", x, boundary, bad));
    end
    repair_logging = 0;
    ld_logging = 0;
    sweep();
  endtask

  // A payload of line X on lane 0 around the miss that takes its record: dropped only when transferred up to that
  // miss's C2, written after a GetM when transferred later.
  task automatic test_repair_err_record_boundary();
    int late = 0;
    quiet();
    u_store.logging = 1;
    ld_log.delete();
    ld_logging = 1;
    repair_logging = 1;
    for (int k = -3; k <= 4; k++) begin
      longint x = fresh(urand(0, L1D_SETS - 1));
      longint z = repair_fresh_apart(x);
      int index = urand(0, 7);
      bit [63:0] value = urand64();
      int record;
      int first;
      int plan;
      int taken = -1;
      int boundary;
      int t;
      int when;
      bit [31:0] status;
      bit [31:0] line_lo;

      repair_record(x, record);
      reg_write(L1R_ERR_STATUS, 32'h3);
      tick();

      // every MSHR but the record busy, grants held
      u_home.gnt_hold = 1;
      first = ld_log.size();
      for (int i = 0; i < L1D_MSHRS - 1; i++) load(repair_fresh_apart(x), 8 * (i % 8), SIZE_DOUBLE, i % 2);
      for (int n = 0; n < 200 && ld_log.size() < first + L1D_MSHRS - 1; n++) tick();
      if (ld_log.size() != first + L1D_MSHRS - 1) fail("the loads that fill the MSHRs were not answered");
      for (int i = first; i < ld_log.size(); i++)
        if (ld_log[i].status != L1_MISS || ld_log[i].tag == record)
          fail($sformatf("a load that should take a free MSHR answered status %0d tag %0d", ld_log[i].status,
                         ld_log[i].tag));

      // the miss that takes the record in cycle plan and the payload of X shown in plan + k
      u_store.xfer_log.delete();
      first = ld_log.size();
      plan = cyc + 5;
      u_load0.push_at(plan, addr_at(z, 0), SIZE_DOUBLE);
      u_store.push(dw_at(x, index), value, 8'hff, plan + k - cyc);
      tick(20);
      u_home.gnt_hold = 0;
      wait_idle(20000);

      for (int i = first; i < ld_log.size(); i++)
        if (longint'(ld_log[i].addr >> LINE_OFF_W) == z && taken < 0) begin
          if (ld_log[i].status != L1_MISS || ld_log[i].tag != record)
            fail($sformatf("the miss planned to take record %0d answered status %0d tag %0d", record,
                           ld_log[i].status, ld_log[i].tag));
          taken = ld_log[i].cyc;
        end
      if (taken < 0) fail("the miss planned to take the record was not answered");
      boundary = taken + 1;
      t = repair_xfer_of(dw_at(x, index));
      if (t < 0) fail($sformatf("the payload of line %h was never transferred", x));
      when = u_store.xfer_log[t].cyc;
      reg_read(L1R_ERR_STATUS, status);
      reg_read(L1R_ERR_LINE_LO, line_lo);
      $display("payload shown at C1%s of the miss that takes the record, transferred at C1%s, %0s",
               offset(plan + k - taken), offset(when - taken), u_store.xfer_log[t].written ? "written" : "dropped");
      if (when > boundary && !u_store.xfer_log[t].written)
        fail($sformatf("payload of line %h transferred in cycle %0d, after the C2 (%0d) of the miss that took %s",
                       x, when, boundary, "its record, was dropped"));
      if (when > boundary) late++;
      if (!u_store.xfer_log[t].written && (status != 32'h1 || line_lo != 32'(x) || !l1d_err))
        fail($sformatf("drop of line %h: ERR_STATUS %h, ERR_LINE_LO %h, l1d_err %0d", x, status, line_lo, l1d_err));
      if (u_store.xfer_log[t].written && status != 0) fail($sformatf("ERR_STATUS %h without a drop", status));
      reg_write(L1R_ERR_STATUS, 32'h3);
      tick();
    end
    if (late == 0) fail("no payload was transferred after the record was taken");
    repair_logging = 0;
    ld_logging = 0;
    sweep();
  endtask

  function automatic bit repair_grant_waiting(longint line);
    foreach (u_home.gnt_q[k]) if (u_home.txs[u_home.find(u_home.gnt_q[k])].line == line) return 1;
    return 0;
  endfunction

  // A store to line X waits for its GetM, and other operations of the set enter from the grant's M2 on. With
  // snoops, a ToS of line A in E is offered in the M2 and a ToI of A behind it. With a grant, the GetS grant of a
  // load miss W of the set is released for the cycle after the M2. A ToI of X follows, accepted once the snoop hold
  // of the grant has passed. The first snoop of X after the grant must find the store written. The home repeats the
  // pattern on every later grant of X, so a store that loses the line every time never completes.
  task automatic test_repair_getm_hold(bit by_grant);
    int bound = 100;
    quiet();
    u_store.logging = 1;
    repair_logging = 1;
    for (int round = 0; round < 4; round++) begin
      int set = urand(0, L1D_SETS - 1);
      longint x = fresh(set);
      longint a = fresh(set);
      longint w = fresh(set);
      int index = urand(0, 7);
      bit [63:0] value = urand64();
      bit [7:0] mask = round % 2 == 0 ? 8'hff : 8'(rand32()) | 8'h18;
      int since;
      int first_grant = -1;
      int grant = -1;
      int last = -1;
      int phase = 0;
      int seq_a = -1;
      int seq_x = -1;
      int takes = 0;
      int done_at = -1;
      int s;
      int r;
      int k;
      string bad = "";

      if (by_grant) begin
        u_home.gnt_hold_line[w] = 1;
        load(w, 8 * urand(0, 7), SIZE_DOUBLE, 1);
        wait_grant_ready(w);
      end else bring(a, STATE_E);
      since = cyc;
      store(x, index, value, mask);
      while (done_at < 0 || phase != 0) begin
        tick();
        if (done_at < 0 && u_store.idle()) done_at = cyc;
        if (cyc - since > bound + 200) break;
        case (phase)
          // a new grant of X
          0: begin
            int g = grant_of(x, last + 1);
            if (g >= 0) begin
              grant = g;
              last = g;
              if (first_grant < 0) first_grant = g;
              phase = 1;
            end
          end
          // snoops from its M2, or the grant of W in the cycle after, and the ToI of X
          1: begin
            if (cyc > grant + 3 + by_grant)
              fail($sformatf("cycle %0d passed the M2 of the grant of cycle %0d", cyc, grant));
            if (cyc == grant + 3 + by_grant) begin
              seq_x = u_home.probe_now(x, SNP_TOI);
              if (by_grant) u_home.gnt_hold_line.delete(w);
              else begin
                seq_a = u_home.probe_now(a, SNP_TOI);
                void'(u_home.probe_now(a, SNP_TOS));
              end
              u_home.gnt_hold_line[x] = 1;
              takes++;
              phase = 2;
            end
          end
          // a new line of the set ready for the next grant of X
          2: begin
            if (u_home.done(seq_x) && (by_grant ? grant_of(w, grant) >= 0 : u_home.done(seq_a))) begin
              if (u_store.idle()) begin
                u_home.gnt_hold_line.delete(x);
                phase = 0;
                if (done_at < 0) done_at = cyc;
              end else if (by_grant) begin
                w = fresh(set);
                u_home.gnt_hold_line[w] = 1;
                load(w, 8 * urand(0, 7), SIZE_DOUBLE, 1);
                phase = 3;
              end else begin
                u_home.exclusive_line[a] = 1;
                load(a, 8 * urand(0, 7));
                phase = 3;
              end
            end
          end
          default: begin
            if (by_grant ? repair_grant_waiting(w) : held(a) && u_load0.idle()) begin
              u_home.exclusive_line.delete(a);
              u_home.gnt_hold_line.delete(x);
              phase = 0;
            end
          end
        endcase
      end
      u_home.gnt_hold_line.delete(x);
      u_home.gnt_hold_line.delete(w);
      u_home.exclusive_line.delete(a);

      // the first snoop of X after its first grant, and the completion of the store
      if (first_grant < 0) fail($sformatf("line %h was never granted", x));
      s = model_snoop_of(x, first_grant);
      r = srsp_of(x, first_grant);
      k = r < 0 ? -1 : repair_srsp_at(u_home.srsp_log[r].cyc);
      if (s < 0 || k < 0) fail($sformatf("no answered snoop of line %h after its grant", x));
      if (!repair_srsp[k].held || !repair_srsp[k].dirty)
        bad = {bad, $sformatf("; first snoop of X after the grant (MA %0d, snoop MA %0d) answered held %0d dirty %0d",
                              first_grant, u_home.snp_log[s].cyc, repair_srsp[k].held, repair_srsp[k].dirty),
               ", the store was not written before the snoop took the line"};
      else if (repair_bytes(repair_srsp[k].data[64*index+:64], value, mask) != "")
        bad = {bad, "; first snoop of X after the grant: ",
               repair_bytes(repair_srsp[k].data[64*index+:64], value, mask)};
      if (done_at < 0 || done_at - since > bound)
        bad = {bad, $sformatf("; store stream not complete within %0d cycles, X taken in %0d rounds", bound, takes)};
      $display("round %0d: store shown in %0d, GetM grant in %0d, first ToI of X in %0d, store done %0s, rounds %0d",
               round, since, first_grant, u_home.snp_log[s].cyc, done_at < 0 ? "never" : $sformatf("in %0d", done_at),
               takes);
      if (bad != "" && by_grant)
        fail($sformatf("store to line %h against a grant and a snoop after its GetM grant%s", x, bad));
      if (bad != "") fail($sformatf("store to line %h against snoops after its GetM grant%s", x, bad));
      wait_idle();
    end
    repair_logging = 0;
    sweep();
  endtask

  // every held line of a set taken by a ToI, so no grant of the set has a victim to write back
  task automatic repair_empty_set(int set);
    longint lines[$];
    foreach (gmem[line]) if (set_of(line) == set && held(line)) lines.push_back(line);
    foreach (lines[i]) void'(u_home.probe_now(lines[i], SNP_TOI));
    wait_idle();
    foreach (lines[i]) if (held(lines[i])) fail($sformatf("line %h is still held after its ToI", lines[i]));
  endtask

  task automatic repair_until(int at);
    while (cyc < at) tick();
  endtask

  // the bytes that an AMO wrote, compared with a line read back
  function automatic string repair_amo_bytes(line_t got, bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] want);
    for (int k = 0; k < nbytes(size); k++) begin
      int b = int'(addr[5:0]) + k;
      if (got[8*b+:8] != want[8*k+:8])
        return $sformatf("byte %0d is %h, the AMO wrote %h", b, got[8*b+:8], want[8*k+:8]);
    end
    return "";
  endfunction

  // the first answered snoop of a line from a cycle on, as logged with its data
  function automatic int repair_first_snoop(longint line, int since, output int snoop_ma);
    int s = model_snoop_of(line, since);
    int r = srsp_of(line, since);
    snoop_ma = s < 0 ? -1 : u_home.snp_log[s].cyc;
    return r < 0 ? -1 : repair_srsp_at(u_home.srsp_log[r].cyc);
  endfunction

  // A store to line X waits for its GetM. An AMO to line Z, held in another set, on the bank of the store's
  // doubleword is transferred in the cycle of the grant's MA, so its step enters in MA+1 and writes that bank in
  // M2+2. A ToI of X is offered from M2+1 and the GetS grant of line Y of X's set from M2+2. The first snoop of X
  // after the grant must find the store written.
  task automatic test_repair_getm_atomic_bank();
    int bound = 60;
    int rounds = 4;
    int failed = 0;
    string first_bad = "";
    quiet();
    u_store.logging = 1;
    u_atomic.beside_lanes = 1;
    repair_logging = 1;
    for (int round = 0; round < rounds; round++) begin
      int set = urand(0, L1D_SETS - 1);
      longint x = fresh(set);
      longint y = fresh(set);
      longint z = repair_fresh_apart(x);
      int index = urand(0, 7);
      bit [63:0] value = urand64();
      bit [7:0] mask = round % 2 == 0 ? 8'hff : 8'(rand32()) | 8'h81;
      bit [3:0] fn = 4'(urand(0, 8));
      int first_result;
      int ma;
      int m2;
      int seq_x;
      int grant_y = -1;
      int done_at = -1;
      int snoop_ma;
      int k;
      int t;
      string bad = "";

      repair_empty_set(set);
      bring(z, round % 2 == 0 ? STATE_E : STATE_M);

      // the grants of Y and X wait in the home
      u_home.gnt_hold_line[y] = 1;
      load(y, 8 * urand(0, 7), SIZE_DOUBLE, 1);
      wait_grant_ready(y);
      u_home.gnt_hold_line[x] = 1;
      u_store.xfer_log.delete();
      store(x, index, value, mask);
      wait_grant_ready(x);
      tick(4);

      // the grant of X and the AMO request in one cycle
      first_result = u_atomic.results.size();
      ma = cyc;
      m2 = ma + 3;
      u_home.gnt_hold_line.delete(x);
      u_atomic.push(ATOM_AMO, fn, addr_at(z, 8 * index), SIZE_DOUBLE, urand64());
      tick();
      if (grant_of(x, ma) != ma)
        fail($sformatf("case not reached: the grant of X offered in cycle %0d was not taken then", ma));
      if (!u_atomic.busy || u_atomic.t_req != ma)
        fail($sformatf("case not reached: the AMO offered in cycle %0d was not transferred then", ma));

      // the ToI of X from M2+1, the grant of Y from M2+2
      repair_until(m2 + 1);
      seq_x = u_home.probe_now(x, SNP_TOI);
      tick();
      u_home.gnt_hold_line.delete(y);
      while (!u_home.done(seq_x) || !u_store.idle() || !u_atomic.idle()) begin
        tick();
        if (done_at < 0 && u_store.idle()) done_at = cyc;
        if (cyc - ma > bound + 200) break;
      end
      if (done_at < 0 && u_store.idle()) done_at = cyc;
      wait_idle();
      grant_y = grant_of(y, ma);

      // the first snoop of X after the grant, the transfer of the store and its completion
      k = repair_first_snoop(x, ma, snoop_ma);
      t = repair_xfer_of(dw_at(x, index));
      if (k < 0) fail($sformatf("no answered snoop of line %h after its grant", x));
      if (u_atomic.results.size() <= first_result || u_atomic.results[first_result].err)
        fail($sformatf("the AMO to line %h did not complete without an error", z));
      if (!repair_srsp[k].held || !repair_srsp[k].dirty)
        bad = {bad, $sformatf("; first snoop of X after the grant (MA %0d, snoop MA %0d) answered held %0d dirty %0d",
                              ma, snoop_ma, repair_srsp[k].held, repair_srsp[k].dirty),
               ", the store was not written before the snoop took the line"};
      else if (repair_bytes(repair_srsp[k].data[64*index+:64], value, mask) != "")
        bad = {bad, "; first snoop of X after the grant: ",
               repair_bytes(repair_srsp[k].data[64*index+:64], value, mask)};
      if (t < 0 || u_store.xfer_log[t].cyc >= snoop_ma)
        bad = {bad, $sformatf("; store not transferred before the snoop MA %0d", snoop_ma)};
      if (done_at < 0 || done_at - ma > bound)
        bad = {bad, $sformatf("; store not complete within %0d cycles of the grant", bound)};
      $display("round %0d: GetM grant of X in %0d, AMO of Z %0d to %0d, grant of Y in M2%s, ToI of X in M2%s, store %s",
               round, ma, u_atomic.results[first_result].t_req, u_atomic.results[first_result].t_rsp,
               grant_y < 0 ? " never" : offset(grant_y - m2), offset(snoop_ma - m2),
               t < 0 ? "never transferred" : $sformatf("transferred in M2%s", offset(u_store.xfer_log[t].cyc - m2)));
      if (bad != "") begin
        $display("round %0d failed%s", round, bad);
        if (failed == 0) first_bad = $sformatf("round %0d, line %h%s", round, x, bad);
        failed++;
      end
    end
    if (failed > 0)
      fail($sformatf("store against an atomic write in its bank after its GetM grant, %0d of %0d %s, first %s", failed,
                     rounds, "rounds failed", first_bad));
    u_atomic.beside_lanes = 0;
    repair_logging = 0;
    sweep();
  endtask

  // An AMO to line X waits for its GetM. From M2+1 the home offers a ToI of line A of X's set followed by a ToI of
  // X, and from M2+3 the GetS grant of line G of another set. The AMO must be performed before any snoop takes X.
  task automatic test_repair_getm_atomic_starve();
    int bound = 40;
    int rounds = 4;
    int failed = 0;
    string first_bad = "";
    quiet();
    repair_logging = 1;
    for (int round = 0; round < rounds; round++) begin
      int set = urand(0, L1D_SETS - 1);
      longint x = fresh(set);
      longint a = fresh(set);
      longint g = repair_fresh_apart(x);
      bit [1:0] size = round % 2 == 0 ? SIZE_DOUBLE : SIZE_WORD;
      bit [PA_W-1:0] addr = addr_at(x, 8 * urand(0, 7) + (size == SIZE_WORD ? 4 * urand(0, 1) : 0));
      bit [3:0] fn = 4'(urand(0, 8));
      bit [63:0] operand = urand64();
      int first_result;
      int acquired;
      int ma;
      int m2;
      int seq_x;
      int seq_a;
      int snoop_ma;
      int grant_g;
      int snoop_a;
      int k;
      bit [63:0] old;
      bit [63:0] want;
      string bad = "";

      repair_empty_set(set);
      bring(a, STATE_E);

      // the grants of G and X wait in the home
      u_home.gnt_hold_line[g] = 1;
      load(g, 8 * urand(0, 7), SIZE_DOUBLE, 1);
      wait_grant_ready(g);
      u_home.gnt_hold_line[x] = 1;
      acquired = acquires(x);
      first_result = u_atomic.results.size();
      u_atomic.push(ATOM_AMO, fn, addr, size, operand);
      wait_grant_ready(x);
      tick(4);

      ma = cyc;
      m2 = ma + 3;
      u_home.gnt_hold_line.delete(x);
      tick();
      if (grant_of(x, ma) != ma)
        fail($sformatf("case not reached: the grant of X offered in cycle %0d was not taken then", ma));

      // the ToI of A, then of X, from M2+1, the grant of G from M2+3
      repair_until(m2 + 1);
      seq_x = u_home.probe_now(x, SNP_TOI);
      seq_a = u_home.probe_now(a, SNP_TOI);
      repair_until(m2 + 3);
      u_home.gnt_hold_line.delete(g);
      while (!u_home.done(seq_x) || !u_home.done(seq_a) || !u_atomic.idle()) begin
        tick();
        if (cyc - ma > bound + 200)
          fail($sformatf("the AMO or the snoops not done %0d cycles after the grant", cyc - ma));
      end
      wait_idle();
      grant_g = grant_of(g, ma);

      // the AMO's response, the first snoop of X after the grant and the GetMs of X
      if (u_atomic.results.size() <= first_result) fail($sformatf("no response to the AMO to line %h", x));
      if (u_atomic.results[first_result].err) fail($sformatf("the AMO to line %h answered with an error", x));
      old = u_atomic.results[first_result].data & (size == SIZE_WORD ? 64'hffff_ffff : '1);
      want = amo_result(fn, old, operand, size);
      k = repair_first_snoop(x, ma, snoop_ma);
      if (k < 0) fail($sformatf("no answered snoop of line %h after its grant", x));
      if (!repair_srsp[k].held || !repair_srsp[k].dirty)
        bad = {bad, $sformatf("; first snoop of X after the grant (MA %0d, snoop MA %0d) answered held %0d dirty %0d",
                              ma, snoop_ma, repair_srsp[k].held, repair_srsp[k].dirty),
               ", the AMO was not performed before the snoop took the line"};
      else if (repair_amo_bytes(repair_srsp[k].data, addr, size, want) != "")
        bad = {bad, "; first snoop of X after the grant: ", repair_amo_bytes(repair_srsp[k].data, addr, size, want)};
      if (u_atomic.results[first_result].t_rsp - ma > bound)
        bad = {bad, $sformatf("; AMO answered %0d cycles after the grant, more than %0d",
                              u_atomic.results[first_result].t_rsp - ma, bound)};
      if (acquires(x) - acquired != 1)
        bad = {bad, $sformatf("; %0d acquires of X for the AMO", acquires(x) - acquired)};
      snoop_a = model_snoop_of(a, ma);
      $display("round %0d: GetM grant of X in %0d, ToI of A in M2%s, grant of G in M2%s, ToI of X in M2%s, %s%0d %s",
               round, ma, snoop_a < 0 ? " never" : offset(u_home.snp_log[snoop_a].cyc - m2),
               grant_g < 0 ? " never" : offset(grant_g - m2), offset(snoop_ma - m2),
               $sformatf("AMO answered in M2%s, ", offset(u_atomic.results[first_result].t_rsp - m2)),
               acquires(x) - acquired, "acquires");
      if (bad != "") begin
        $display("round %0d failed%s", round, bad);
        if (failed == 0) first_bad = $sformatf("round %0d, line %h%s", round, x, bad);
        failed++;
      end
    end
    if (failed > 0)
      fail($sformatf("AMO against snoops and a grant after its GetM grant, %0d of %0d rounds failed, first %s", failed,
                     rounds, first_bad));
    repair_logging = 0;
    sweep();
  endtask
