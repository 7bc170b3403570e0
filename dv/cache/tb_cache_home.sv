module tb_cache_home
  import tb_cache_pkg::*;
(
    input clk,
    input rst_n,
    input acq_valid,
    output logic acq_ready,
    input [MSHR_TAG_W-1:0] acq_id,
    input [LINE_W-1:0] acq_line,
    input acq_kind,
    output logic gnt_valid,
    input gnt_ready,
    output logic [MSHR_TAG_W-1:0] gnt_id,
    output logic gnt_perm,
    output logic gnt_err,
    output logic [LINE_DATA_W-1:0] gnt_data,
    input gack_valid,
    output logic gack_ready,
    input [MSHR_TAG_W-1:0] gack_id,
    output logic snp_valid,
    input snp_ready,
    output logic [LINE_W-1:0] snp_line,
    output logic snp_kind,
    input srsp_valid,
    output logic srsp_ready,
    input srsp_held,
    input srsp_dirty,
    input [LINE_DATA_W-1:0] srsp_data,
    input wb_valid,
    output logic wb_ready,
    input [LINE_W-1:0] wb_line,
    input wb_kind,
    input [LINE_DATA_W-1:0] wb_data,
    output logic wback_valid,
    input coh_valid,
    input coh_ready,
    input [LINE_W-1:0] coh_line,
    input coh_kind,
    input l1fill_valid,
    input [MSHR_TAG_W-1:0] l1fill_tag
);

  // transaction kinds and phases
  localparam int TX_GETS = 0;
  localparam int TX_GETM = 1;
  localparam int TX_READ = 2;
  localparam int TX_WRITE = 3;
  localparam int TX_PROBE = 4;

  localparam int PH_WAIT = 0;
  localparam int PH_DELAY = 1;
  localparam int PH_GRANT = 2;
  localparam int PH_ACK = 3;
  localparam int PH_SNOOP = 4;
  localparam int PH_PERFORM = 5;
  localparam int PH_DONE = 6;

  typedef struct {
    int seq;
    int kind;
    longint line;
    int id;
    int arrive;
    int start;
    int phase;
    int due;
    bit err;
    bit perm;
    bit probe_kind;
    bit upgrade;
    int grant_cyc;
    int fill_cyc;
    int snoop_cyc;
  } tx_t;

  typedef struct {
    int seq;
    longint line;
    bit kind;
    int cyc;
    bit owner_hs;
    bit present_hs;
    bit wb_hs;
    int first_rsp;
  } snoop_t;

  typedef struct {
    int cyc;
    longint line;
    bit kind;
    bit held;
    bit dirty;
    int latency;
  } srsp_log_t;

  typedef struct {
    int cyc;
    longint line;
    bit kind;
  } snp_log_t;

  typedef struct {
    int first_valid;
    int cyc;
    longint line;
    int id;
    bit kind;
  } acq_log_t;

  typedef struct {
    int grant_cyc;
    int fill_cyc;
    longint line;
    bit err;
  } grant_log_t;

  typedef struct {
    int cyc;
    longint line;
    bit kind;
    bit stale;
  } wb_log_t;

  typedef struct {
    int cyc;
    longint line;
    bit kind;
  } notice_log_t;

  tx_t txs[$];
  int next_seq = 0;
  bit busy[longint];

  int gnt_q[$];
  bit gnt_shown;
  int gnt_cur;
  int gfill_q[TAGS][$];
  int gack_q[TAGS][$];
  bit id_busy[TAGS];

  int snp_q[$];
  bit snp_shown;
  int snp_cur;
  int snp_show_at;
  snoop_t snp_out[$];

  int wb_open[longint];
  longint wb_lines[$];
  int wback_due[$];
  int stale_ok[longint];
  int wb_expect[longint];

  typedef struct {
    int cyc;
    int id;
  } gack_due_t;
  gack_due_t gack_due[$];

  int acq_valid_since = -1;
  int last_grant = -10;
  bit fill_now;
  longint fill_line;
  bit fill_err;

  // knobs
  int grant_min = 1;
  int grant_max = 8;
  int hart_delay_max = 6;
  int snoop_gap_max = 3;
  int wback_min = 1;
  int wback_max = 8;
  int pct_acq_stall = 10;
  int pct_gnt_gap = 10;
  int pct_gack_stall = 10;
  int pct_srsp_stall = 10;
  int pct_wb_stall = 10;
  int pct_shared = 30;
  int pml_err_grant = 0;
  int pct_chase = 0;
  bit acq_hold = 0;
  bit gnt_hold = 0;
  bit gack_hold = 0;
  bit snp_hold = 0;
  bit srsp_hold = 0;
  bit wb_hold = 0;
  bit wback_hold = 0;
  bit gnt_hold_line[longint];
  bit err_grant_line[longint];
  bit share_line[longint];
  bit exclusive_line[longint];

  // logs for the directed tests
  acq_log_t acq_log[$];
  grant_log_t grant_log[$];
  srsp_log_t srsp_log[$];
  snp_log_t snp_log[$];
  wb_log_t wb_log[$];
  notice_log_t notice_log[$];
  int acq_count[longint];
  int fill_latency_max = 0;
  int snoop_latency_max = 0;
  int open_max = 0;

  function automatic int find(int seq);
    foreach (txs[i]) if (txs[i].seq == seq) return i;
    fail($sformatf("home: transaction %0d is gone", seq));
    return 0;
  endfunction

  function automatic bit line_busy(longint line);
    return busy.exists(line) && busy[line];
  endfunction

  function automatic bit wb_pending(longint line);
    return (wb_open.exists(line) && wb_open[line] > 0) || (wb_expect.exists(line) && wb_expect[line] > 0);
  endfunction

  function automatic string tx_name(tx_t t);
    string kinds[5] = '{"GetS", "GetM", "read", "write", "probe"};
    return $sformatf("%s of line %h (id %0d, phase %0d, since %0d)", kinds[t.kind], t.line, t.id, t.phase, t.arrive);
  endfunction

  // test interface
  function automatic int hart(longint line, bit write);
    tx_t t;
    touch_line(line);
    t.seq = next_seq++;
    t.kind = write ? TX_WRITE : TX_READ;
    t.line = line;
    t.id = -1;
    t.arrive = cyc;
    t.phase = PH_WAIT;
    t.grant_cyc = -1;
    t.fill_cyc = -1;
    t.snoop_cyc = -1;
    t.err = 0;
    t.perm = 0;
    t.probe_kind = 0;
    t.upgrade = 0;
    txs.push_back(t);
    return t.seq;
  endfunction

  function automatic int probe(longint line, bit kind);
    int s = hart(line, 0);
    txs[txs.size()-1].kind = TX_PROBE;
    txs[txs.size()-1].probe_kind = kind;
    return s;
  endfunction

  // a snoop shown from the next falling edge on, ahead of every other transaction of its line
  function automatic int probe_now(longint line, bit kind);
    int s = probe(line, kind);
    int i = txs.size() - 1;
    busy[line] = 1;
    txs[i].start = cyc;
    txs[i].phase = PH_SNOOP;
    snp_q.push_front(s);
    snp_show_at = 0;
    return s;
  endfunction

  function automatic bit done(int seq);
    foreach (txs[i]) if (txs[i].seq == seq) return 0;
    return 1;
  endfunction

  function automatic bit idle();
    return txs.size() == 0 && wback_due.size() == 0 && snp_out.size() == 0;
  endfunction

  function automatic int oldest();
    int age = 0;
    foreach (txs[i]) if (cyc - txs[i].arrive > age) age = cyc - txs[i].arrive;
    return age;
  endfunction

  function automatic string describe();
    string s = "";
    foreach (txs[i]) if (i < 6) s = {s, " [", tx_name(txs[i]), "]"};
    return s;
  endfunction

  function automatic void reset_state();
    txs.delete();
    busy.delete();
    gnt_q.delete();
    gnt_shown = 0;
    snp_q.delete();
    snp_shown = 0;
    snp_out.delete();
    for (int t = 0; t < TAGS; t++) begin
      gfill_q[t].delete();
      gack_q[t].delete();
      id_busy[t] = 0;
    end
    wb_open.delete();
    wb_lines.delete();
    wback_due.delete();
    stale_ok.delete();
    wb_expect.delete();
    acq_valid_since = -1;
    last_grant = -10;
    fill_now = 0;
    gack_due.delete();
  endfunction

  // fills are matched before the load ports see the cycle, so their miss checks find them
  function automatic void note_fill();
    int t;
    int i;
    fill_now = 0;
    fill_set_now = -1;
    if (!l1fill_valid) return;
    t = int'(l1fill_tag);
    events[EV_FILL]++;
    if (gfill_q[t].size() == 0) begin
      fail($sformatf("fill of tag %0d with no grant of that id waiting for it", t));
      return;
    end
    i = find(gfill_q[t].pop_front());
    txs[i].fill_cyc = cyc;
    if (cyc != txs[i].grant_cyc + 3)
      fail($sformatf("fill of tag %0d (line %h) in cycle %0d, the grant was taken in %0d", t, txs[i].line, cyc,
                     txs[i].grant_cyc));
    if (!txs[i].err) fill_set_now = set_of(txs[i].line);
    if (cyc - txs[i].grant_cyc > fill_latency_max) fill_latency_max = cyc - txs[i].grant_cyc;
    foreach (grant_log[k])
      if (grant_log[k].grant_cyc == txs[i].grant_cyc && grant_log[k].line == txs[i].line)
        grant_log[k].fill_cyc = cyc;
    while (fill_hist[t].size() > 0 && fill_hist[t][0].cyc < cyc - 16) void'(fill_hist[t].pop_front());
    fill_hist[t].push_back('{cyc, txs[i].line});
    settle_misses(t, cyc, txs[i].line);
    id_busy[t] = 0;
    fill_now = 1;
    fill_line = txs[i].line;
    fill_err = txs[i].err;
  endfunction

  function automatic void notice();
    longint line = longint'(coh_line);
    bit found = 0;
    st_notices++;
    notice_log.push_back('{cyc, line, coh_kind});
    if (!held(line))
      fail($sformatf("coherence notice kind %0d for line %h, which the cache does not hold", coh_kind, line));
    if (coh_kind == COH_INVALIDATE) begin
      foreach (snp_out[i]) if (snp_out[i].line == line && snp_out[i].kind == SNP_TOI && snp_out[i].cyc == cyc - 2) found = 1;
      if (!found) fail($sformatf("invalidation notice for line %h without a ToI snoop of it two cycles before", line));
    end else begin
      foreach (txs[i])
        if ((txs[i].kind == TX_GETS || txs[i].kind == TX_GETM) && txs[i].phase == PH_ACK && txs[i].fill_cyc < 0 &&
            !txs[i].err && set_of(txs[i].line) == set_of(line) && txs[i].line != line && txs[i].grant_cyc == cyc - 2) begin
          found = 1;
          if (txs[i].upgrade)
            fail($sformatf("eviction of line %h by the grant of line %h, which upgrades a copy in S", line, txs[i].line));
        end
      if (!found)
        fail($sformatf("eviction notice for line %h without a grant of another line of its set two cycles before", line));
      if (owner_of(line) == OWN_CACHE) begin
        wb_expect[line] = (wb_expect.exists(line) ? wb_expect[line] : 0) + 1;
        if (gen_harts && pct(pct_chase)) void'(hart(line, pct(50)));
      end
    end
    present[line] = 0;
    clear_cyc[line] = cyc;
  endfunction

  function automatic void take_acquire();
    longint line = longint'(acq_line);
    int id = int'(acq_id);
    tx_t t;
    if (acq_kind == ACQ_GETM) events[EV_GETM]++;
    acq_count[line] = (acq_count.exists(line) ? acq_count[line] : 0) + 1;
    acq_log.push_back('{acq_valid_since, cyc, line, id, acq_kind});
    acq_valid_since = -1;
    if (id >= L1D_MSHRS) fail($sformatf("acquire with id %0d, past the MSHRs", id));
    if (id_busy[id]) fail($sformatf("acquire of line %h with id %0d while an acquire of that id has no fill", line, id));
    if (gack_q[id].size() > 0)
      fail($sformatf("acquire of line %h with id %0d before the GrantAck of that id's last grant", line, id));
    if (acq_kind == ACQ_GETS && held(line))
      fail($sformatf("GetS of line %h, which the cache holds since its fill", line));
    if (wb_open.exists(line) && wb_open[line] > 0)
      fail($sformatf("acquire of line %h while its writeback is not acknowledged", line));
    foreach (txs[i])
      if ((txs[i].kind == TX_GETS || txs[i].kind == TX_GETM) && txs[i].line == line && txs[i].fill_cyc < 0)
        fail($sformatf("second acquire of line %h (id %0d) while id %0d has no fill", line, id, txs[i].id));
    id_busy[id] = 1;
    touch_line(line);
    t.seq = next_seq++;
    t.kind = acq_kind == ACQ_GETM ? TX_GETM : TX_GETS;
    t.line = line;
    t.id = id;
    t.arrive = cyc;
    t.phase = PH_WAIT;
    t.grant_cyc = -1;
    t.fill_cyc = -1;
    t.snoop_cyc = -1;
    t.err = 0;
    t.perm = 0;
    t.probe_kind = 0;
    t.upgrade = 0;
    txs.push_back(t);
    if (txs.size() > open_max) open_max = txs.size();
  endfunction

  // the directory takes the cache as owner or sharer when the cache accepts the grant
  function automatic void grant_taken();
    int i = find(gnt_cur);
    longint line = txs[i].line;
    foreach (gnt_q[k])
      if (gnt_q[k] == gnt_cur) begin
        gnt_q.delete(k);
        break;
      end
    gnt_shown = 0;
    if (cyc < last_grant + 4) fail($sformatf("grants taken in cycles %0d and %0d", last_grant, cyc));
    last_grant = cyc;
    txs[i].phase = PH_ACK;
    txs[i].grant_cyc = cyc;
    txs[i].upgrade = held(line);
    while (ma_log.size() > 0 && ma_log[0].cyc < cyc - 8) void'(ma_log.pop_front());
    ma_log.push_back('{cyc, set_of(line), !txs[i].err});
    grant_log.push_back('{cyc, -1, line, txs[i].err});
    st_grants++;
    if (txs[i].err) begin
      err_hist[line] = 1;
      st_err_grants++;
    end else begin
      err_hist[line] = 0;
      if (txs[i].perm == PERM_E) begin
        dir_owner[line] = OWN_CACHE;
        dir_cache_sharer[line] = 0;
        dir_other_sharer[line] = 0;
      end else dir_cache_sharer[line] = 1;
    end
    gfill_q[txs[i].id].push_back(txs[i].seq);
    gack_q[txs[i].id].push_back(txs[i].seq);
    gack_due.push_back('{cyc + 3, txs[i].id});
  endfunction

  function automatic void take_gack();
    int id = int'(gack_id);
    int i;
    if (gack_q[id].size() == 0) begin
      fail($sformatf("GrantAck for id %0d with no grant of that id", id));
      return;
    end
    i = find(gack_q[id].pop_front());
    if (txs[i].fill_cyc < 0) fail($sformatf("GrantAck for id %0d (line %h) before its fill", id, txs[i].line));
    busy[txs[i].line] = 0;
    txs[i].phase = PH_DONE;
  endfunction

  function automatic void snoop_taken();
    int i = find(snp_cur);
    longint line = txs[i].line;
    bit kind = txs[i].kind == TX_PROBE ? txs[i].probe_kind : (txs[i].kind == TX_WRITE ? SNP_TOI : SNP_TOS);
    foreach (snp_q[k])
      if (snp_q[k] == snp_cur) begin
        snp_q.delete(k);
        break;
      end
    snp_shown = 0;
    snp_show_at = cyc + 1 + urand(0, snoop_gap_max);
    snp_out.push_back('{snp_cur, line, kind, cyc, owner_of(line) == OWN_CACHE, held(line), wb_pending(line), -1});
    snp_log.push_back('{cyc, line, kind});
    txs[i].snoop_cyc = cyc;
    clear_cyc[line] = cyc;
    while (ma_log.size() > 0 && ma_log[0].cyc < cyc - 8) void'(ma_log.pop_front());
    ma_log.push_back('{cyc, set_of(line), 1'b0});
    events[EV_SNOOP]++;
    st_snoops++;
  endfunction

  function automatic string line_diff(line_t got, line_t want);
    for (int w = 0; w < 8; w++)
      if (got[64*w+:64] != want[64*w+:64])
        return $sformatf("doubleword %0d is %h, expected %h", w, got[64*w+:64], want[64*w+:64]);
    return "equal";
  endfunction

  function automatic void take_response();
    snoop_t r;
    longint line;
    int i;
    if (snp_out.size() == 0) begin
      fail("snoop response with no snoop outstanding");
      return;
    end
    r = snp_out.pop_front();
    line = r.line;
    i = find(r.seq);
    srsp_log.push_back('{cyc, line, r.kind, srsp_held, srsp_dirty, r.first_rsp - r.cyc});
    if (srsp_dirty) events[EV_SNOOP_DIRTY]++;
    if (srsp_dirty && !srsp_held) fail($sformatf("snoop response for line %h dirty but not held", line));
    if (!srsp_dirty && srsp_data != 0) fail($sformatf("clean snoop response for line %h with data", line));
    if (!srsp_held && owner_of(line) == OWN_CACHE)
      fail($sformatf("snoop of line %h answered not held by the cache that the directory lists as its owner", line));
    if (r.present_hs && !srsp_held)
      fail($sformatf("snoop of line %h in cycle %0d answered not held, but the cache holds the line", line, r.cyc));
    if (srsp_held && !r.present_hs && !r.wb_hs && !wb_pending(line))
      fail($sformatf("snoop of line %h answered held, but the line is neither held nor written back", line));
    if (srsp_held && !r.present_hs) stale_ok[line] = (stale_ok.exists(line) ? stale_ok[line] : 0) + 1;
    // a writeback entry that the home has already taken may answer again, with the data it carried
    if (srsp_dirty) begin
      if (r.owner_hs) begin
        if (srsp_data != gmem[line])
          fail($sformatf("snoop response data of line %h: %s", line, line_diff(srsp_data, gmem[line])));
        hmem[line] = srsp_data;
      end else if (!r.wb_hs && !wb_pending(line))
        fail($sformatf("dirty snoop response for line %h, which the cache did not own", line));
    end else if (hmem[line] != gmem[line])
      fail($sformatf("clean snoop response for line %h, which holds stores the home has not seen: %s", line,
                     line_diff(hmem[line], gmem[line])));
    if (r.kind == SNP_TOI && held(line))
      fail($sformatf("ToI of line %h answered while the cache still holds the line", line));
    if (owner_of(line) == OWN_CACHE) dir_owner[line] = OWN_NONE;
    dir_cache_sharer[line] = r.kind == SNP_TOS && srsp_held;
    txs[i].phase = PH_PERFORM;
    txs[i].due = cyc + urand(0, 2);
  endfunction

  function automatic void take_writeback();
    longint line = longint'(wb_line);
    bit stale = 0;
    events[EV_WB]++;
    st_wbs++;
    foreach (txs[i])
      if ((txs[i].kind == TX_GETS || txs[i].kind == TX_GETM) && txs[i].line == line && txs[i].fill_cyc < 0)
        fail($sformatf("writeback of line %h while an acquire of it is outstanding", line));
    if (held(line)) fail($sformatf("writeback of line %h while the cache still holds it", line));
    if (wb_kind == WB_PUTE && wb_data != 0) fail($sformatf("PutE of line %h with data", line));
    if (wb_expect.exists(line) && wb_expect[line] > 0) wb_expect[line]--;
    if (owner_of(line) == OWN_CACHE) begin
      if (wb_kind == WB_PUTM) begin
        if (wb_data != gmem[line]) fail($sformatf("PutM data of line %h: %s", line, line_diff(wb_data, gmem[line])));
        hmem[line] = wb_data;
      end else if (hmem[line] != gmem[line])
        fail($sformatf("PutE of line %h, which holds stores the home has not seen: %s", line,
                       line_diff(hmem[line], gmem[line])));
      dir_owner[line] = OWN_NONE;
      dir_cache_sharer[line] = 0;
    end else if (stale_ok.exists(line) && stale_ok[line] > 0) begin
      stale_ok[line]--;
      stale = 1;
      st_stale++;
    end else
      fail($sformatf("%s of line %h, which the directory does not list as owned by the cache",
                     wb_kind == WB_PUTM ? "PutM" : "PutE", line));
    wb_log.push_back('{cyc, line, wb_kind, stale});
    wb_open[line] = (wb_open.exists(line) ? wb_open[line] : 0) + 1;
    wb_lines.push_back(line);
    wback_due.push_back(cyc + urand(wback_min, wback_max));
  endfunction

  function automatic void new_data(longint line);
    line_t v = gmem[line];
    line_t fresh;
    version[line]++;
    fresh = fresh_line(line, version[line]);
    if (pct(50)) v = fresh;
    else begin
      int n = urand(1, 8);
      for (int k = 0; k < n; k++) begin
        int b = urand(0, 63);
        v[8*b+:8] = fresh[8*b+:8] ^ 8'(k + 1);
      end
    end
    gmem[line] = v;
    hmem[line] = v;
  endfunction

  function automatic void perform(int i);
    longint line = txs[i].line;
    if (txs[i].kind == TX_WRITE) begin
      if (held(line)) fail($sformatf("another hart writes line %h while the cache still holds it", line));
      new_data(line);
      dir_owner[line] = pct(30) ? OWN_OTHER : OWN_NONE;
      dir_cache_sharer[line] = 0;
      dir_other_sharer[line] = dir_owner[line] == OWN_NONE && pct(50);
    end else if (txs[i].kind == TX_READ) begin
      if (owner_of(line) == OWN_OTHER) dir_owner[line] = OWN_NONE;
      dir_other_sharer[line] = 1;
    end
    st_hart_ops++;
    busy[line] = 0;
    txs[i].phase = PH_DONE;
  endfunction

  function automatic bit needs_snoop(int i);
    longint line = txs[i].line;
    if (txs[i].kind == TX_PROBE) return 1;
    if (owner_of(line) == OWN_CACHE) return 1;
    return txs[i].kind == TX_WRITE && cache_sharer(line);
  endfunction

  // the grant takes its permission from the other holders, which are snooped by then
  function automatic void prepare_grant(int i);
    longint line = txs[i].line;
    if (txs[i].kind == TX_GETS && owner_of(line) == OWN_CACHE)
      fail($sformatf("GetS of line %h from the cache that the directory lists as its owner", line));
    if (txs[i].kind == TX_GETM && owner_of(line) == OWN_CACHE)
      fail($sformatf("GetM of line %h from the cache that the directory lists as its owner", line));
    if (err_grant_line.exists(line)) begin
      txs[i].err = 1;
      err_grant_line.delete(line);
    end else txs[i].err = pml(pml_err_grant);
    if (txs[i].kind == TX_GETM) begin
      if (owner_of(line) == OWN_OTHER) dir_owner[line] = OWN_NONE;
      txs[i].perm = PERM_E;
    end else begin
      if (owner_of(line) == OWN_OTHER) begin
        dir_owner[line] = OWN_NONE;
        dir_other_sharer[line] = 1;
      end
      if (share_line.exists(line) || (!exclusive_line.exists(line) && pct(pct_shared))) dir_other_sharer[line] = 1;
      if (exclusive_line.exists(line)) dir_other_sharer[line] = 0;
      txs[i].perm = other_sharer(line) ? PERM_S : PERM_E;
    end
    txs[i].phase = PH_GRANT;
    txs[i].due = cyc;
    gnt_q.push_back(txs[i].seq);
  endfunction

  function automatic void advance();
    foreach (txs[i]) begin
      if (txs[i].phase == PH_WAIT && !line_busy(txs[i].line)) begin
        busy[txs[i].line] = 1;
        txs[i].start = cyc;
        txs[i].phase = PH_DELAY;
        if (txs[i].kind == TX_GETS || txs[i].kind == TX_GETM) txs[i].due = cyc + urand(grant_min, grant_max);
        else txs[i].due = cyc + urand(0, hart_delay_max);
      end
      if (txs[i].phase == PH_DELAY && txs[i].due <= cyc) begin
        if (txs[i].kind == TX_GETS || txs[i].kind == TX_GETM) prepare_grant(i);
        else if (needs_snoop(i)) begin
          txs[i].phase = PH_SNOOP;
          snp_q.push_back(txs[i].seq);
        end else perform(i);
      end else if (txs[i].phase == PH_PERFORM && txs[i].due <= cyc) perform(i);
    end
    for (int i = txs.size() - 1; i >= 0; i--) if (txs[i].phase == PH_DONE) txs.delete(i);
  endfunction

  // channel events, one line each
  function automatic void show();
    if (coh_valid && coh_ready) $display("[%0d] notice %h kind %0d", cyc, coh_line, coh_kind);
    if (acq_valid && acq_ready) $display("[%0d] acquire %h id %0d kind %0d", cyc, acq_line, acq_id, acq_kind);
    if (gnt_shown && gnt_ready) $display("[%0d] grant id %0d perm %0d err %0d", cyc, gnt_id, gnt_perm, gnt_err);
    if (l1fill_valid) $display("[%0d] fill tag %0d", cyc, l1fill_tag);
    if (gack_valid && gack_ready) $display("[%0d] grant ack id %0d", cyc, gack_id);
    if (snp_shown && snp_ready) $display("[%0d] snoop %h kind %0d", cyc, snp_line, snp_kind);
    if (srsp_valid && srsp_ready) $display("[%0d] snoop response held %0d dirty %0d", cyc, srsp_held, srsp_dirty);
    if (wb_valid && wb_ready) $display("[%0d] writeback %h kind %0d", cyc, wb_line, wb_kind);
    if (wback_valid) $display("[%0d] writeback ack", cyc);
  endfunction

  task automatic at_rise();
    rng_stream = RNG_HOME;
    if (trace) show();
    if (fill_now && !fill_err) present[fill_line] = 1;
    fill_now = 0;
    if (coh_valid && coh_ready) notice();
    if (acq_valid && acq_valid_since < 0) acq_valid_since = cyc;
    if (acq_valid && acq_ready) take_acquire();
    if (gnt_shown && gnt_ready) grant_taken();
    if (gack_valid && gack_ready) take_gack();
    if (snp_shown && snp_ready) snoop_taken();
    while (gack_due.size() > 0 && gack_due[0].cyc <= cyc) begin
      gack_due_t d = gack_due.pop_front();
      if (!gack_valid || int'(gack_id) != d.id)
        fail($sformatf("no GrantAck of id %0d three cycles after its grant (valid %0d id %0d)", d.id, gack_valid,
                       gack_id));
    end
    if (srsp_valid && snp_out.size() > 0 && snp_out[0].first_rsp < 0) begin
      snp_out[0].first_rsp = cyc;
      if (cyc < snp_out[0].cyc + 4)
        fail($sformatf("response to the snoop of cycle %0d in %0d, before M2+1", snp_out[0].cyc, cyc));
      if (cyc - snp_out[0].cyc > snoop_latency_max) snoop_latency_max = cyc - snp_out[0].cyc;
    end
    if (srsp_valid && srsp_ready) take_response();
    if (wb_valid && wb_ready) take_writeback();
    if (wback_valid) begin
      longint line = wb_lines.pop_front();
      wb_open[line]--;
      void'(wback_due.pop_front());
    end
    if (gen_harts && pool.size() > 0 && pml(pml_hart)) void'(hart(pick_line(), pct(pct_hart_write)));
    advance();
    rng_stream = RNG_TEST;
  endtask

  task automatic at_fall();
    rng_stream = RNG_HOME;
    if (!live) begin
      {acq_ready, gnt_valid, gack_ready, snp_valid, srsp_ready, wb_ready, wback_valid} = '0;
      gnt_shown = 0;
      snp_shown = 0;
    end else begin
      acq_ready = !acq_hold && !pct(pct_acq_stall);
      gack_ready = !gack_hold && !pct(pct_gack_stall);
      srsp_ready = !srsp_hold && !pct(pct_srsp_stall);
      wb_ready = !wb_hold && !pct(pct_wb_stall);

      // grants in any order, each held until taken
      if (!gnt_shown && !gnt_hold && !pct(pct_gnt_gap))
        foreach (gnt_q[k]) begin
          int i = find(gnt_q[k]);
          if (gnt_hold_line.exists(txs[i].line)) continue;
          gnt_cur = gnt_q[k];
          gnt_shown = 1;
          break;
        end
      gnt_valid = gnt_shown;
      if (gnt_shown) begin
        int i = find(gnt_cur);
        gnt_id = MSHR_TAG_W'(txs[i].id);
        gnt_err = txs[i].err;
        gnt_perm = txs[i].err ? 1'(rand32()) : txs[i].perm;
        gnt_data = txs[i].err ? {16{rand32()}} : gmem[txs[i].line];
      end else begin
        gnt_id = MSHR_TAG_W'(rand32());
        gnt_err = 1'(rand32());
        gnt_perm = 1'(rand32());
        gnt_data = {16{rand32()}};
      end

      // a snoop that the directory no longer needs, because the writeback arrived first, is dropped
      while (!snp_shown && snp_q.size() > 0) begin
        int i = find(snp_q[0]);
        if (needs_snoop(i)) break;
        void'(snp_q.pop_front());
        txs[i].phase = PH_PERFORM;
        txs[i].due = cyc;
      end
      if (!snp_shown && !snp_hold && snp_q.size() > 0 && cyc >= snp_show_at) begin
        snp_cur = snp_q[0];
        snp_shown = 1;
      end
      snp_valid = snp_shown;
      if (snp_shown) begin
        int i = find(snp_cur);
        snp_line = LINE_W'(txs[i].line);
        snp_kind = txs[i].kind == TX_PROBE ? txs[i].probe_kind : (txs[i].kind == TX_WRITE ? SNP_TOI : SNP_TOS);
      end else begin
        snp_line = LINE_W'(urand64());
        snp_kind = 1'(rand32());
      end

      wback_valid = !wback_hold && wback_due.size() > 0 && wback_due[0] <= cyc;
    end
    rng_stream = RNG_TEST;
  endtask

endmodule
