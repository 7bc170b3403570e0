module tb_rob
  import tb_pkg::*;
(
    input clk,
    input rst_n,

    output logic dp_valid,
    input dp_ready,
    output logic dp_ld0_valid,
    output logic [8:0] dp_ld0_rob,
    output logic [63:0] dp_ld0_pc,
    output logic [15:0] dp_ld0_op,
    output logic dp_ld1_valid,
    output logic [8:0] dp_ld1_rob,
    output logic [63:0] dp_ld1_pc,
    output logic [15:0] dp_ld1_op,
    output logic dp_sq0_valid,
    output logic [8:0] dp_sq0_rob,
    output logic [63:0] dp_sq0_pc,
    output logic [15:0] dp_sq0_op,
    output logic dp_sq1_valid,
    output logic [8:0] dp_sq1_rob,
    output logic [63:0] dp_sq1_pc,
    output logic [15:0] dp_sq1_op,
    input [LQ_IDX_W-1:0] dp_ld0_idx,
    input [LQ_IDX_W-1:0] dp_ld1_idx,
    input [SQ_IDX_W-1:0] dp_sq0_idx,
    input [SQ_IDX_W-1:0] dp_sq1_idx,

    input la0_valid,
    input la0_ready,
    input [LQ_IDX_W-1:0] la0_idx,
    input la1_valid,
    input la1_ready,
    input [LQ_IDX_W-1:0] la1_idx,
    input sa_valid,
    input sa_ready,
    input [SQ_IDX_W-1:0] sa_idx,
    input sd_valid,
    input sd_ready,
    input [SQ_IDX_W-1:0] sd_idx,

    input wb0_valid,
    input [8:0] wb0_rob,
    input [LQ_IDX_W-1:0] wb0_idx,
    input [63:0] wb0_data,
    input wb0_exc,
    input [4:0] wb0_cause,
    input wb1_valid,
    input [8:0] wb1_rob,
    input [LQ_IDX_W-1:0] wb1_idx,
    input [63:0] wb1_data,
    input wb1_exc,
    input [4:0] wb1_cause,
    input cpl0_valid,
    input [8:0] cpl0_rob,
    input cpl0_exc,
    input [4:0] cpl0_cause,
    input [63:0] cpl0_data,
    input cpl1_valid,
    input [8:0] cpl1_rob,
    input cpl1_exc,
    input [4:0] cpl1_cause,
    input [63:0] cpl1_data,

    input fr_valid,
    input [8:0] fr_rob,
    input [1:0] fr_cause,
    output logic fl_valid,
    output logic [8:0] fl_rob,
    output logic cm_valid,
    input cm_ready,
    output logic [1:0] cm_ld_cnt,
    output logic [1:0] cm_sq_cnt,
    output logic [8:0] rob_head,

    input l1ld0_req_valid,
    input l1ld0_req_ready,
    input [PA_W-1:0] l1ld0_req_addr,
    input [1:0] l1ld0_req_size,
    input l1ld0_rsp_valid,
    input [1:0] l1ld0_rsp_status,
    input l1ld1_req_valid,
    input l1ld1_req_ready,
    input [PA_W-1:0] l1ld1_req_addr,
    input [1:0] l1ld1_req_size,
    input l1ld1_rsp_valid,
    input [1:0] l1ld1_rsp_status,

    input l1st0_valid,
    input l1st0_ready,
    input [DW_W-1:0] l1st0_addr,
    input [63:0] l1st0_data,
    input [7:0] l1st0_mask,
    input l1st1_valid,
    input l1st1_ready,
    input [DW_W-1:0] l1st1_addr,
    input [63:0] l1st1_data,
    input [7:0] l1st1_mask
);

  localparam int FLUSH_KEEP = 0;
  localparam int FLUSH_REGEN = 1;
  localparam int FLUSH_EXC = 2;
  localparam int FLUSH_REQUEST = 3;

  int lq_seq[LQ_ENTRIES];
  int sq_seq[SQ_ENTRIES];
  int rob_seq[512];

  int grp_ld[2];
  int grp_sq[2];
  int grp_n;
  int grp_first;
  int grp_last;

  int cm_list[4];
  int cm_n;
  int cm_lds;
  int cm_sqs;

  bit fl_now;
  int fl_victim;
  bit [8:0] fl_pos;
  int fl_kind;

  bit fr_seen;
  bit [8:0] fr_pos;
  int fr_due;
  bit fr_was;
  bit [8:0] fr_was_rob;

  // store addresses waiting for the flush request deadline
  typedef struct {
    int seq;
    int epoch;
    int cyc;
  } watch_t;
  watch_t sa_watch[$];

  // load pipe tracking for the fixed-latency check
  typedef struct {
    int seq;
    int epoch;
    int t0;
    int pipe;
    int drain_lo;
    bit req_seen;
    bit req_acc;
    bit rsp_seen;
    bit [1:0] status;
  } track_t;
  track_t track_q[$];

  typedef struct {
    int seq;
    int epoch;
    int due;
    int pipe;
    bit fwd;
  } expect_t;
  expect_t expect_q[$];

  function automatic void clear_maps();
    for (int i = 0; i < LQ_ENTRIES; i++) lq_seq[i] = -1;
    for (int i = 0; i < SQ_ENTRIES; i++) sq_seq[i] = -1;
    for (int i = 0; i < 512; i++) rob_seq[i] = -1;
  endfunction

  task automatic reset_state();
    clear_maps();
    for (int s = 0; s < RING; s++) begin
      prog[s].epoch++;
      prog[s].disp = 0;
    end
    gen_seq = 0;
    disp_seq = 0;
    disp_high = 0;
    ret_seq = 0;
    drain_q.delete();
    merged.delete();
    track_q.delete();
    expect_q.delete();
    sa_watch.delete();
    seen_version.delete();
    lr_orphans = 0;
    acq_dispatched = 0;
    last_acq_done = -1;
    fr_seen = 0;
    fr_was = 0;
    fl_now = 0;
    grp_n = 0;
    cm_n = 0;
    last_progress = cyc;
    ctrl_log.delete();
    // the stores still in the store buffer are lost, memory keeps what drained
    mem_ref = mem_l1;
  endtask

  function automatic bit [8:0] head_pos();
    if (ret_seq < gen_seq) return prog[slot(ret_seq)].rob;
    return 9'(next_pos);
  endfunction

  function automatic string op_text(int s);
    return $sformatf("op %0d (%s rob %0d addr %h size %0d idx %0d)", s, kind_name(s), prog[slot(s)].rob,
                     prog[slot(s)].addr, nbytes(prog[slot(s)].size), prog[slot(s)].idx);
  endfunction

  function automatic bit killed_now(bit [8:0] pos);
    return fl_valid && !rob_older(pos, fl_rob);
  endfunction

  // address and data transfers
  task automatic take_load_addr(int pipe, bit [LQ_IDX_W-1:0] idx);
    int s = lq_seq[idx];
    track_t t;
    if (s < 0) begin
      fail($sformatf("testbench sent a load address for LQ %0d, which holds no load", idx));
      return;
    end
    if (prog[slot(s)].addr_sent) fail($sformatf("testbench sent the address of %s twice", op_text(s)));
    prog[slot(s)].addr_sent = 1;
    prog[slot(s)].t_addr = cyc;
    prog[slot(s)].addr_pipe = pipe;
    t.seq = s;
    t.epoch = prog[slot(s)].epoch;
    t.t0 = cyc;
    t.pipe = pipe;
    t.drain_lo = drain_q.size() > 0 ? drain_q[0].seq : ret_seq;
    t.req_seen = 0;
    t.req_acc = 0;
    t.rsp_seen = 0;
    t.status = 0;
    track_q.push_back(t);
  endtask

  task automatic count_transfers();
    int n = (la0_valid && la0_ready) + (la1_valid && la1_ready) + (sa_valid && sa_ready);
    if (n == 0) return;
    if (xfer_first < 0) xfer_first = cyc;
    xfer_last = cyc;
    xfer_count += n;
  endtask

  task automatic sample_addresses();
    count_transfers();
    if (la0_valid && la0_ready) take_load_addr(0, la0_idx);
    if (la1_valid && la1_ready) take_load_addr(1, la1_idx);
    if (sa_valid && sa_ready) begin
      int s = sq_seq[sa_idx];
      if (s < 0) fail($sformatf("testbench sent a store address for SQ %0d, which is free", sa_idx));
      else begin
        watch_t w;
        bit [4:0] cause;
        prog[slot(s)].addr_sent = 1;
        prog[slot(s)].t_addr = cyc;
        w.seq = s;
        w.epoch = prog[slot(s)].epoch;
        w.cyc = cyc;
        if (!prog[slot(s)].fault && writes_mem(s) && !(is_atomic(s) && atomic_exc(s, cause))) sa_watch.push_back(w);
      end
    end
    if (sd_valid && sd_ready) begin
      int s = sq_seq[sd_idx];
      if (s < 0) fail($sformatf("testbench sent store data for SQ %0d, which is free", sd_idx));
      else begin
        prog[slot(s)].data_sent = 1;
        prog[slot(s)].t_data = cyc;
      end
    end
  endtask

  // writebacks and completions
  task automatic take_wb(int pipe, bit [8:0] pos, bit [LQ_IDX_W-1:0] idx, bit [63:0] data,
                         bit exc, bit [4:0] cause);
    int s;
    if (killed_now(pos)) return;
    s = lq_seq[idx];
    if (s < 0) begin
      fail($sformatf("wb%0d for LQ %0d (rob %0d), which holds no live load", pipe, idx, pos));
      return;
    end
    if (prog[slot(s)].rob != pos)
      fail($sformatf("wb%0d for LQ %0d names rob %0d, the entry holds %s", pipe, idx, pos, op_text(s)));
    if (prog[slot(s)].done) fail($sformatf("second writeback of %s", op_text(s)));
    if (!prog[slot(s)].addr_sent) fail($sformatf("writeback of %s before its address", op_text(s)));
    else if (cyc < prog[slot(s)].t_addr + ((op_crosses(s) && !prog[slot(s)].fault) ? 5 : 4))
      fail($sformatf("writeback of %s in cycle %0d, address in cycle %0d", op_text(s), cyc,
                     prog[slot(s)].t_addr));
    if (req_log_on) begin
      wb_rec_t r;
      r.cyc = cyc;
      r.seq = s;
      r.pipe = pipe;
      r.rob = pos;
      r.data = data;
      r.exc = exc;
      wb_log.push_back(r);
    end
    prog[slot(s)].done = 1;
    prog[slot(s)].t_done = cyc;
    prog[slot(s)].done_pipe = pipe;
    prog[slot(s)].res = data;
    prog[slot(s)].exc = exc;
    prog[slot(s)].ecause = cause;
    lat_hist[(cyc - prog[slot(s)].t_addr) > 15 ? 15 : (cyc - prog[slot(s)].t_addr)]++;
  endtask

  task automatic take_cpl(int port, bit [8:0] pos, bit exc, bit [4:0] cause, bit [63:0] data);
    int s;
    if (killed_now(pos)) return;
    s = rob_seq[pos];
    if (s < 0) begin
      fail($sformatf("cpl%0d for rob %0d, which is no live SQ op", port, pos));
      return;
    end
    if (prog[slot(s)].done) fail($sformatf("second completion of %s", op_text(s)));
    if (takes_addr(s) && !prog[slot(s)].addr_sent)
      fail($sformatf("completion of %s before its address", op_text(s)));
    if (!exc && takes_data(s) && !prog[slot(s)].data_sent)
      fail($sformatf("completion of %s without exception before its data", op_text(s)));
    if (!exc && !is_atomic(s) && data != 0)
      fail($sformatf("completion of %s carries data %h, a store returns 0", op_text(s), data));
    if (!exc && is_atomic(s)) check_atomic_result(s, data);
    prog[slot(s)].done = 1;
    prog[slot(s)].t_done = cyc;
    prog[slot(s)].done_pipe = port;
    prog[slot(s)].exc = exc;
    prog[slot(s)].ecause = cause;
  endtask

  // the result of the op's own request, which is the last one the L1D took
  task automatic check_atomic_result(int s, bit [63:0] data);
    atom_rec_t r;
    bit [63:0] want;
    if (atom_log.size() == 0) begin
      fail($sformatf("completion of %s without an L1D atomic request", op_text(s)));
      return;
    end
    r = atom_log[$];
    if (r.seq != s || r.epoch != prog[slot(s)].epoch) begin
      fail($sformatf("completion of %s, the last L1D atomic request (cycle %0d, addr %h) is not its own", op_text(s),
                     r.cyc, r.addr));
      return;
    end
    if (r.t_rsp < 0 || r.t_rsp >= cyc)
      fail($sformatf("completion of %s in cycle %0d before the L1D response", op_text(s), cyc));
    if (r.err) fail($sformatf("%s completed without exception after an L1D error", op_text(s)));
    want = prog[slot(s)].kind == KIND_SC ? 64'(r.sc_fail) : extend(r.old, prog[slot(s)].size, 1);
    if (data !== want)
      fail($sformatf("completion of %s carries %h, the L1D answered %h, so %h is expected", op_text(s), data,
                     prog[slot(s)].kind == KIND_SC ? 64'(r.sc_fail) : r.old, want));
    prog[slot(s)].res = data;
  endtask

  task automatic sample_results();
    if (wb0_valid && wb1_valid) st_wb_both++;
    if (wb0_valid) take_wb(0, wb0_rob, wb0_idx, wb0_data, wb0_exc, wb0_cause);
    if (wb1_valid) take_wb(1, wb1_rob, wb1_idx, wb1_data, wb1_exc, wb1_cause);
    if (cpl0_valid) take_cpl(0, cpl0_rob, cpl0_exc, cpl0_cause, cpl0_data);
    if (cpl1_valid) take_cpl(1, cpl1_rob, cpl1_exc, cpl1_cause, cpl1_data);
  endtask

  // store buffer drain against the committed stream
  int drained_now = 0;

  task automatic take_drain(int lane, bit [DW_W-1:0] dw, bit [63:0] data, bit [7:0] mask);
    drain_t e;
    bit [63:0] keep = 0;
    if (drain_q.size() == 0) begin
      fail($sformatf("lane %0d drained doubleword %h with no committed store left", lane, dw));
      return;
    end
    e = drain_q.pop_front();
    drained_now++;
    for (int i = 0; i < 8; i++) if (e.mask[i]) keep[8*i+:8] = 8'hff;
    if (longint'(dw) != e.dw || mask != e.mask || (data & keep) != e.data)
      fail($sformatf("lane %0d drained dw %h mask %b data %h, expected dw %h mask %b data %h (%s)",
                     lane, dw, mask, data & keep, e.dw, e.mask, e.data, op_text(e.seq)));
    if (cyc < prog[slot(e.seq)].t_commit + 2)
      fail($sformatf("lane %0d drained a doubleword of %s in cycle %0d, committed in cycle %0d", lane,
                     op_text(e.seq), cyc, prog[slot(e.seq)].t_commit));
    prog[slot(e.seq)].t_drain[e.part] = cyc;
    take_merged(lane, e.id);
  endtask

  // store buffer coalescing
  typedef struct {
    int id;
    int seq;
    int part;
  } merge_t;
  merge_t merged[$];
  int entry_ids = 0;

  function automatic bit coalescing();
    return SB_COALESCE != 0 && !ctrl_value[CTRL_COALESCE_DISABLE_BIT];
  endfunction

  // Entries transferred in this cycle have already left drain_q but were in the buffer at its start,
  // so they count among the older entries of a target.
  function automatic int merge_target(int k);
    for (int j = k - 1; j >= 0; j--) begin
      if (drain_q[j].dw != drain_q[k].dw || drain_q[j].t_write == cyc) continue;
      if (j + drained_now >= SB_MERGE_OLDER && !drain_q[j].closed) return j;
      st_merges_refused++;
      return -1;
    end
    return -1;
  endfunction

  // the store's own entries are the last ones of the drain stream
  function automatic void place_store(int s);
    bit [15:0] op = op_word(s);
    int k = drain_q.size() - prog[slot(s)].n_parts;
    if (op[2:0] != KIND_STORE) begin
      sb_barrier();
      return;
    end
    for (int i = k; i < drain_q.size(); i++) drain_q[i].t_write = cyc;
    while (k < drain_q.size()) begin
      int j;
      drain_q[k].id = entry_ids++;
      j = coalescing() ? merge_target(k) : -1;
      if (j < 0) begin
        k++;
        continue;
      end
      for (int i = 0; i < 8; i++)
        if (drain_q[k].mask[i]) begin
          drain_q[j].mask[i] = 1'b1;
          drain_q[j].data[8*i+:8] = drain_q[k].data[8*i+:8];
        end
      merged.push_back('{drain_q[j].id, drain_q[k].seq, drain_q[k].part});
      drain_q.delete(k);
      st_merges++;
    end
  endfunction

  // an SQ op other than a store closes every entry written before it, also in its own commit cycle
  function automatic void sb_barrier();
    foreach (drain_q[j]) drain_q[j].closed = 1'b1;
  endfunction

  task automatic take_merged(int lane, int id);
    int m = 0;
    while (m < merged.size()) begin
      int s = merged[m].seq;
      if (merged[m].id != id) begin
        m++;
        continue;
      end
      if (cyc < prog[slot(s)].t_commit + 2)
        fail($sformatf("lane %0d drained a merged doubleword of %s in cycle %0d, committed in cycle %0d", lane,
                       op_text(s), cyc, prog[slot(s)].t_commit));
      prog[slot(s)].t_drain[merged[m].part] = cyc;
      merged.delete(m);
    end
  endtask

  // entries counted as the drain stream holds them, merged ones once
  task automatic check_sb_room();
    if (drain_q.size() > SB_ENTRIES)
      fail($sformatf("%0d store buffer entries in use, the buffer has %0d", drain_q.size(), SB_ENTRIES));
    if (cm_ready && SB_ENTRIES - drain_q.size() < 4)
      fail($sformatf("cm_ready high with %0d store buffer entries free", SB_ENTRIES - drain_q.size()));
  endtask

  task automatic sample_drain();
    drained_now = 0;
    if (l1st1_valid && l1st1_ready && !(l1st0_valid && l1st0_ready))
      fail("lane 1 transferred without lane 0");
    if (l1st0_valid && l1st0_ready) take_drain(0, l1st0_addr, l1st0_data, l1st0_mask);
    if (l1st1_valid && l1st1_ready) take_drain(1, l1st1_addr, l1st1_data, l1st1_mask);
    if (l1st0_valid && l1st0_ready && l1st1_valid && l1st1_ready) st_drain_pairs++;
    if (l1st0_valid && l1st0_ready && l1st1_valid && !l1st1_ready) st_lane1_held++;
  endtask

  // final S1 cycle of the pass that read byte i of a written-back load
  function automatic int search_cycle(int l, int i);
    if (op_crosses(l) && (byte_pa(l, i) >>> LINE_OFF_W) == first_line(l)) return prog[slot(l)].t_done - 4;
    return prog[slot(l)].t_done - 3;
  endfunction

  function automatic bit shares_byte(int a, int b, int i);
    longint x = byte_pa(b, i);
    for (int j = 0; j < nbytes(prog[slot(a)].size); j++) if (byte_pa(a, j) == x) return 1;
    return 0;
  endfunction

  function automatic bit second_half(int l, int i);
    return op_crosses(l) && (byte_pa(l, i) >>> LINE_OFF_W) != first_line(l);
  endfunction

  // the address of store st came after load l searched a byte they share, and l did not forward from
  // a store between them. A line-crossing load keeps the older source of its two halves, so a store
  // between them exempts it only when each half had such a store known at its search.
  function automatic bit resolved_past(int st, int l);
    int n = nbytes(prog[slot(l)].size);
    bit late = 0;
    bit [1:0] exempt = op_crosses(l) ? 2'b00 : 2'b10;
    if (!prog[slot(st)].addr_sent || prog[slot(st)].fault || !lines_meet(st, l)) return 0;
    for (int i = 0; i < n && !late; i++)
      if (prog[slot(st)].t_addr >= search_cycle(l, i) && shares_byte(st, l, i)) late = 1;
    if (!late) return 0;
    for (int x = st + 1; x < l; x++) begin
      if (!writes_mem(x) || prog[slot(x)].fault || !lines_meet(x, l)) continue;
      for (int i = 0; i < n; i++)
        if (prog[slot(x)].t_addr < search_cycle(l, i) && shares_byte(x, l, i)) exempt[second_half(l, i)] = 1'b1;
    end
    return exempt != 2'b11;
  endfunction

  function automatic void check_not_passed(int l);
    int first = prog[slot(l)].t_done - (op_crosses(l) ? 4 : 3);
    for (int o = l - 1; o >= 0 && o > l - RING / 2; o--) begin
      bit [4:0] cause;
      if (!writes_mem(o) || (is_atomic(o) && atomic_exc(o, cause))) continue;
      if (prog[slot(o)].t_commit < first) break;
      st_late_checks++;
      if (resolved_past(o, l))
        fail($sformatf("%s retired, though the address of the older %s came in cycle %0d, after its search in cycle %0d",
                       op_text(l), op_text(o), prog[slot(o)].t_addr, first));
    end
  endfunction

  function automatic void check_version(int s);
    int v = load_version(s);
    longint line = first_line(s);
    st_remote_loads++;
    if (v < 0) begin
      fail($sformatf("%s returned %h, which mixes versions of a remote line", op_text(s), prog[slot(s)].res));
      return;
    end
    if (v > remote_version[line])
      fail($sformatf("%s returned version %0d, the line is at version %0d", op_text(s), v, remote_version[line]));
    if (v < prog[slot(s)].ver_disp)
      fail($sformatf("%s returned version %0d, older than version %0d current at its dispatch", op_text(s), v,
                     prog[slot(s)].ver_disp));
    // the acquire check runs two cycles before the completion and counts the invalidations of the cycle before it
    if (last_acq_done >= 0) begin
      int least = version_at(line, last_acq_done - 3);
      st_acq_checks++;
      if (v < least)
        fail($sformatf("%s returned version %0d after an acquire op that completed in cycle %0d, version %0d was current before its check",
                       op_text(s), v, last_acq_done, least));
    end
    for (int i = 0; i < nbytes(prog[slot(s)].size); i++) begin
      longint a = byte_pa(s, i);
      if (seen_version.exists(a) && seen_version[a] > v)
        fail($sformatf("%s returned version %0d of byte %h, an older load returned version %0d", op_text(s), v, a,
                       seen_version[a]));
      seen_version[a] = v;
    end
  endfunction

  // commit and reference check
  task automatic retire(int s);
    bit [4:0] cause;
    if (s != ret_seq) fail($sformatf("commit out of order at op %0d, head is op %0d", s, ret_seq));
    if (!prog[slot(s)].done || prog[slot(s)].exc)
      fail($sformatf("testbench committed %s before a clean result", op_text(s)));
    if (expected_exc(s, cause))
      fail($sformatf("%s completed without the expected exception (cause %0d)", op_text(s), cause));
    if (prog[slot(s)].is_store) begin
      // atomics entered the image when the L1D model performed them
      if (prog[slot(s)].kind == KIND_STORE) begin
        ref_store(s);
        st_stores++;
      end
      if (acquire_op(s)) last_acq_done = prog[slot(s)].t_done;
      sq_seq[prog[slot(s)].idx] = -1;
      rob_seq[prog[slot(s)].rob] = -1;
    end else begin
      if (touches_remote(s)) check_version(s);
      else begin
        bit [63:0] want = ref_load_value(s);
        if (prog[slot(s)].res !== want)
          fail($sformatf("%s returned %h, program order gives %h", op_text(s), prog[slot(s)].res, want));
      end
      if (prog[slot(s)].has_expect && prog[slot(s)].res !== prog[slot(s)].expect_value)
        fail($sformatf("%s returned %h, the reference simulator gives %h", op_text(s), prog[slot(s)].res,
                       prog[slot(s)].expect_value));
      check_not_passed(s);
      st_loads++;
      lq_seq[prog[slot(s)].idx] = -1;
    end
    prog[slot(s)].t_commit = cyc;
    if (prog[slot(s)].is_store) place_store(s);
    ret_seq++;
    last_progress = cyc;
  endtask

  task automatic sample_commit();
    if (cm_valid && cm_ready) for (int i = 0; i < cm_n; i++) retire(cm_list[i]);
  endtask

  task automatic sample_dispatch();
    if (!(dp_valid && dp_ready && !fl_valid)) return;
    for (int s = grp_first; s <= grp_last; s++) begin
      if (s != disp_seq) fail($sformatf("dispatch out of order at op %0d", s));
      prog[slot(s)].disp = 1;
      prog[slot(s)].t_disp = cyc;
      prog[slot(s)].epoch++;
      disp_seq = s + 1;
      if (disp_seq > disp_high) disp_high = disp_seq;
    end
    for (int i = 0; i < 2; i++) begin
      if (grp_ld[i] >= 0) begin
        int idx = (i == 0) ? int'(dp_ld0_idx) : int'(dp_ld1_idx);
        prog[slot(grp_ld[i])].idx = idx;
        if (touches_remote(grp_ld[i])) prog[slot(grp_ld[i])].ver_disp = remote_version[first_line(grp_ld[i])];
        if (lq_seq[idx] >= 0)
          fail($sformatf("LQ %0d given to %s still holds op %0d", idx, op_text(grp_ld[i]), lq_seq[idx]));
        lq_seq[idx] = grp_ld[i];
      end
      if (grp_sq[i] >= 0) begin
        int idx = (i == 0) ? int'(dp_sq0_idx) : int'(dp_sq1_idx);
        prog[slot(grp_sq[i])].idx = idx;
        if (sq_seq[idx] >= 0)
          fail($sformatf("SQ %0d given to %s still holds op %0d", idx, op_text(grp_sq[i]), sq_seq[idx]));
        sq_seq[idx] = grp_sq[i];
        rob_seq[prog[slot(grp_sq[i])].rob] = grp_sq[i];
        if (acquire_op(grp_sq[i])) acq_dispatched = 1;
      end
    end
  endtask

  // flush
  task automatic kill(int s);
    if (s == ret_seq && prog[slot(s)].kind == KIND_LR) lr_orphans++;
    if (prog[slot(s)].is_store) begin
      if (sq_seq[prog[slot(s)].idx] == s) sq_seq[prog[slot(s)].idx] = -1;
      if (rob_seq[prog[slot(s)].rob] == s) rob_seq[prog[slot(s)].rob] = -1;
    end else if (lq_seq[prog[slot(s)].idx] == s) lq_seq[prog[slot(s)].idx] = -1;
    prog[slot(s)].epoch++;
    op_clear(s);
  endtask

  task automatic sample_flush();
    if (!fl_valid) return;
    st_flush++;
    last_flush_cyc = cyc;
    if (fl_victim == ret_seq) st_flush_head++;
    if (fl_kind == FLUSH_REQUEST) st_flush_request++;
    if (fl_kind == FLUSH_EXC) begin
      bit [4:0] cause;
      int s = fl_victim;
      st_exc++;
      if (!expected_exc(s, cause))
        fail($sformatf("%s took exception cause %0d, none expected", op_text(s), prog[slot(s)].ecause));
      else if (cause != prog[slot(s)].ecause)
        fail($sformatf("%s took exception cause %0d, expected %0d", op_text(s), prog[slot(s)].ecause,
                       cause));
    end
    for (int s = fl_victim; s < disp_seq; s++) kill(s);
    disp_seq = fl_victim;
    if (fl_kind == FLUSH_REGEN) begin
      gen_seq = fl_victim;
      next_pos = int'(fl_pos);
    end else if (fl_kind == FLUSH_EXC) begin
      for (int s = fl_victim; s < gen_seq - 1; s++) begin
        int e = prog[slot(s)].epoch;
        prog[slot(s)] = prog[slot(s + 1)];
        prog[slot(s)].epoch = e + 1;
      end
      gen_seq--;
      if (gen_seq == fl_victim) next_pos = int'(fl_pos);
      if (commit_limit != NEVER && commit_limit > fl_victim) commit_limit--;
      if (disp_limit != NEVER && disp_limit > fl_victim) disp_limit--;
    end
    if (fr_seen && !rob_older(fr_pos, fl_pos)) fr_seen = 0;
  endtask

  // The request trains the load's index and that of the store whose address found it. The store is
  // not known here, so every older SQ op that had not committed a few cycles before is taken.
  function automatic void mark_trained(bit [8:0] rob);
    for (int s = ret_seq; s < disp_seq; s++) begin
      if (prog[slot(s)].rob != rob || prog[slot(s)].is_store) continue;
      index_trained[pc_index(prog[slot(s)].pc)] = 1;
      for (int older = s - 1; older >= 0 && older >= ret_seq - 64; older--)
        if (prog[slot(older)].is_store && (older >= ret_seq || prog[slot(older)].t_commit >= cyc - 4))
          index_trained[pc_index(prog[slot(older)].pc)] = 1;
      return;
    end
  endfunction

  task automatic sample_flush_request();
    if (!fr_valid) begin
      fr_was = 0;
      return;
    end
    if (!fr_was || fr_rob != fr_was_rob) begin
      fr_rec_t r;
      r.cyc = cyc;
      r.rob = fr_rob;
      r.cause = fr_cause;
      fr_log.push_back(r);
      st_fr[fr_cause]++;
      if (fr_cause == FLUSH_STORE_LOAD) mark_trained(fr_rob);
      if (fr_cause != FLUSH_STORE_LOAD && fr_cause != FLUSH_LOAD_LOAD && !(fr_cause == FLUSH_ACQUIRE && acq_dispatched))
        fail($sformatf("flush request for rob %0d with cause %0d, though no fence or atomic was dispatched", fr_rob,
                       fr_cause));
      // a load whose first S1 was in conservative mode waits for every older store address, also after
      // CONSERVATIVE is cleared, and is never a candidate
      if (fr_cause == FLUSH_STORE_LOAD)
        for (int s = ret_seq; s < disp_seq; s++)
          if (prog[slot(s)].rob == fr_rob && !prog[slot(s)].is_store && prog[slot(s)].addr_sent &&
              conservative_at(prog[slot(s)].t_addr + 1))
            fail($sformatf("store-load flush request for %s, which entered S1 in conservative mode in cycle %0d (CTRL written in cycle %0d)",
                           op_text(s), prog[slot(s)].t_addr + 1, ctrl_written_before(prog[slot(s)].t_addr + 1)));
    end
    fr_was = 1;
    fr_was_rob = fr_rob;
  endtask

  // the oldest load that a store address resolved past must be named by cycle N+3, or an older one,
  // and by N+4 a line-crossing load whose first pass was in S1 in cycle N
  task automatic check_flush_deadline();
    while (sa_watch.size() > 0 && sa_watch[0].cyc + 4 < cyc) void'(sa_watch.pop_front());
    foreach (sa_watch[k]) begin
      watch_t w = sa_watch[k];
      int st = w.seq;
      int after = cyc - w.cyc;
      if (after < 3 || prog[slot(st)].epoch != w.epoch || prog[slot(st)].t_addr != w.cyc) continue;
      for (int l = st + 1; l < disp_seq; l++) begin
        if (prog[slot(l)].is_store || !prog[slot(l)].done || prog[slot(l)].exc || prog[slot(l)].t_done > cyc) continue;
        if (after == 4 && !(op_crosses(l) && prog[slot(l)].t_done == cyc)) continue;
        if (!resolved_past(st, l)) continue;
        if (!fr_valid || (fr_rob != prog[slot(l)].rob && !rob_older(fr_rob, prog[slot(l)].rob)))
          fail($sformatf("no flush request at or older than %s in cycle %0d, the address of %s came in cycle %0d",
                         op_text(l), cyc, op_text(st), w.cyc));
        break;
      end
    end
  endtask

  // a request is answered 0 to fr_delay_max cycles after it is first seen, or once fr_hold is cleared
  function automatic void watch_request();
    if (!fr_valid) begin
      fr_seen = 0;
      return;
    end
    if (fr_seen && fr_rob == fr_pos) return;
    fr_seen = 1;
    fr_pos = fr_rob;
    fr_due = cyc + urand(0, fr_delay_max);
  endfunction

  // fixed-latency check
  function automatic bit fast_outcome(track_t t, output bit fwd);
    int s = t.seq;
    int n = nbytes(prog[slot(s)].size);
    bit [PA_W-1:0] a = prog[slot(s)].addr;
    int youngest = -1;
    bit young_sb = 0;
    int young_part = 0;
    fwd = 0;
    if (prog[slot(s)].fault || op_crosses(s)) return 0;
    if (s - t.drain_lo > RING / 2) return 0;
    for (int o = s - 1; o >= t.drain_lo && o >= 0; o--) begin
      bit in_sb;
      if (!prog[slot(o)].is_store) continue;
      if (prog[slot(o)].kind != KIND_STORE) begin
        // the S1 search in the cycle after a commit can still find the SC or AMO, and the load then replays
        if (prog[slot(o)].t_commit < t.t0 || (prog[slot(o)].t_commit == t.t0 && !writes_mem(o))) continue;
        if (prog[slot(o)].t_addr > t.t0) return 0;
        if (writes_mem(o) && ranges_overlap(prog[slot(o)].addr, nbytes(prog[slot(o)].size), a, n)) return 0;
        continue;
      end
      if (prog[slot(o)].fault || op_crosses(o)) return 0;
      in_sb = prog[slot(o)].t_commit <= t.t0;
      if (!in_sb && prog[slot(o)].t_addr > t.t0) return 0;
      if (youngest >= 0) continue;
      if (!in_sb) begin
        if (ranges_overlap(prog[slot(o)].addr, nbytes(prog[slot(o)].size), a, n)) youngest = o;
      end else begin
        longint b0 = longint'(prog[slot(o)].addr);
        longint dw0 = b0 >>> 3;
        for (int p = 0; p < prog[slot(o)].n_parts; p++) begin
          longint lo = (p == 0) ? b0 : (dw0 + 1) <<< 3;
          longint hi = (p == 0) ? ((dw0 + 1) <<< 3) : b0 + nbytes(prog[slot(o)].size);
          if (hi > b0 + nbytes(prog[slot(o)].size)) hi = b0 + nbytes(prog[slot(o)].size);
          if (prog[slot(o)].t_drain[p] <= t.t0) continue;
          if (ranges_overlap(PA_W'(lo), int'(hi - lo), a, n)) begin
            youngest = o;
            young_sb = 1;
            young_part = p;
          end
        end
      end
    end
    if (youngest < 0) begin
      if (!t.req_seen)
        fail($sformatf("%s with its address in cycle %0d made no L1D request of its own address and size in S1",
                       op_text(s), t.t0));
      return t.req_acc && t.rsp_seen && t.status == L1_HIT;
    end
    if (!young_sb) begin
      if (!covers(prog[slot(youngest)].addr, nbytes(prog[slot(youngest)].size), a, n)) return 0;
      if (prog[slot(youngest)].t_data > t.t0 + 1) return 0;
      fwd = 1;
      return 1;
    end
    begin
      longint b0 = longint'(prog[slot(youngest)].addr);
      longint lo = (young_part == 0) ? b0 : ((b0 >>> 3) + 1) <<< 3;
      longint hi = (young_part == 0) ? (((b0 >>> 3) + 1) <<< 3) : b0 + nbytes(prog[slot(youngest)].size);
      if (hi > b0 + nbytes(prog[slot(youngest)].size)) hi = b0 + nbytes(prog[slot(youngest)].size);
      if (!covers(PA_W'(lo), int'(hi - lo), a, n)) return 0;
    end
    fwd = 1;
    return 1;
  endfunction

  task automatic sample_pipes();
    bit req_v[2];
    bit req_r[2];
    bit [PA_W-1:0] req_a[2];
    bit [1:0] req_s[2];
    bit rsp_v[2];
    bit [1:0] rsp_s[2];
    track_t keep[$];
    req_v = '{l1ld0_req_valid, l1ld1_req_valid};
    req_r = '{l1ld0_req_ready, l1ld1_req_ready};
    req_a = '{l1ld0_req_addr, l1ld1_req_addr};
    req_s = '{l1ld0_req_size, l1ld1_req_size};
    rsp_v = '{l1ld0_rsp_valid, l1ld1_rsp_valid};
    rsp_s = '{l1ld0_rsp_status, l1ld1_rsp_status};
    for (int p = 0; p < 2; p++) begin
      if (req_v[p] && req_log_on) begin
        req_rec_t r;
        r.cyc = cyc;
        r.pipe = p;
        r.addr = req_a[p];
        r.size = req_s[p];
        r.accepted = req_r[p];
        req_log.push_back(r);
      end
      if (req_v[p] && !req_r[p]) st_conflicts++;
      if (rsp_v[p] && rsp_s[p] == L1_MISS_NO_MSHR) st_nomshr++;
      if (rsp_v[p] && rsp_s[p] == L1_ERROR) st_errors++;
    end
    foreach (track_q[i]) begin
      track_t t = track_q[i];
      int s = t.seq;
      if (prog[slot(s)].epoch != t.epoch) continue;
      if (cyc == t.t0 + 1 && req_v[t.pipe] && req_a[t.pipe] == prog[slot(s)].addr &&
          req_s[t.pipe] == prog[slot(s)].size) begin
        t.req_seen = 1;
        t.req_acc = req_r[t.pipe];
      end
      if (cyc == t.t0 + 3) begin
        bit fwd;
        t.rsp_seen = rsp_v[t.pipe];
        t.status = rsp_s[t.pipe];
        if (fast_outcome(t, fwd)) begin
          expect_t x;
          x.seq = s;
          x.epoch = t.epoch;
          x.due = t.t0 + 4;
          x.pipe = t.pipe;
          x.fwd = fwd;
          expect_q.push_back(x);
        end
        continue;
      end
      keep.push_back(t);
    end
    track_q = keep;
  endtask

  task automatic check_expectations();
    expect_t keep[$];
    foreach (expect_q[i]) begin
      expect_t x = expect_q[i];
      int s = x.seq;
      if (x.due > cyc) begin
        keep.push_back(x);
        continue;
      end
      if (prog[slot(s)].epoch != x.epoch) continue;
      if (!prog[slot(s)].done || prog[slot(s)].t_done != x.due || prog[slot(s)].done_pipe != x.pipe)
        fail($sformatf("%s (%s) with its address in cycle %0d must write back on wb%0d in cycle %0d",
                       op_text(s), x.fwd ? "full forward" : "L1D hit", x.due - 4, x.pipe, x.due));
      if (x.fwd) st_fast_fwd++;
      else st_fast_hit++;
    end
    expect_q = keep;
  endtask

  task automatic at_rise();
    rng_stream = RNG_ROB;
    if (!rst_n) reset_state();
    else if (reset_applied) begin
      check_sb_room();
      sample_addresses();
      sample_results();
      check_flush_deadline();
      sample_pipes();
      sample_drain();
      sample_commit();
      sample_dispatch();
      sample_flush();
      sample_flush_request();
      check_expectations();
    end
  endtask

  // drive side
  function automatic void plan_commit();
    int lds = 0;
    int sqs = 0;
    cm_n = 0;
    cm_lds = 0;
    cm_sqs = 0;
    if (pct(pct_commit_idle)) return;
    for (int s = ret_seq; s < disp_seq && cm_n < 4; s++) begin
      if (s >= commit_limit) break;
      if (!prog[slot(s)].done || prog[slot(s)].exc) break;
      if (fr_seen && !rob_older(prog[slot(s)].rob, fr_pos)) break;
      if (fr_valid && !rob_older(prog[slot(s)].rob, fr_rob)) break;
      if (prog[slot(s)].is_store) begin
        if (sqs == 2) break;
        sqs++;
      end else begin
        if (lds == 2) break;
        lds++;
      end
      cm_list[cm_n++] = s;
      if (pct(pct_commit_cut)) break;
    end
    cm_lds = lds;
    cm_sqs = sqs;
  endfunction

  // an SC or AMO at the head may already have been performed by the L1D
  function automatic bit head_locked(int v);
    return v == ret_seq && prog[slot(v)].kind inside {KIND_SC, KIND_AMO} && !(prog[slot(v)].done && prog[slot(v)].exc);
  endfunction

  function automatic void plan_flush();
    int first = ret_seq + cm_n;
    fl_now = 0;
    if (ret_seq < disp_seq && prog[slot(ret_seq)].done && prog[slot(ret_seq)].exc) begin
      cm_n = 0;
      cm_lds = 0;
      cm_sqs = 0;
      fl_now = 1;
      fl_victim = ret_seq;
      fl_pos = prog[slot(ret_seq)].rob;
      fl_kind = FLUSH_EXC;
      return;
    end
    if (fr_seen && cyc >= fr_due && !fr_hold) begin
      int v = -1;
      for (int s = first; s < disp_seq; s++) if (prog[slot(s)].rob == fr_pos) v = s;
      if (v < 0 || prog[slot(v)].is_store) begin
        fail($sformatf("flush request names rob %0d, which is no live load", fr_pos));
        return;
      end
      fl_now = 1;
      fl_victim = v;
      fl_pos = fr_pos;
      fl_kind = FLUSH_REQUEST;
      return;
    end
    if (flush_at >= 0 && flush_at >= first && flush_at < disp_seq && head_locked(flush_at)) begin
      st_head_deferred++;
      return;
    end
    if (flush_at >= 0 && flush_at >= first && flush_at < disp_seq) begin
      fl_now = 1;
      fl_victim = flush_at;
      fl_pos = prog[slot(flush_at)].rob;
      fl_kind = flush_drop ? FLUSH_REGEN : FLUSH_KEEP;
      flush_at = -1;
      return;
    end
    if (first < disp_seq && pml(pml_flush)) begin
      int v = pct(pct_flush_head) ? first : urand(first, disp_seq - 1);
      if (head_locked(v)) begin
        st_head_deferred++;
        return;
      end
      fl_now = 1;
      fl_victim = v;
      fl_pos = prog[slot(v)].rob;
      if (v > ret_seq && pct(30)) begin
        int room = pos_diff(prog[slot(v)].rob, prog[slot(v - 1)].rob);
        if (room > 1) fl_pos = 9'((int'(prog[slot(v - 1)].rob) + urand(1, room - 1)) & 511);
      end
      fl_kind = (gen_random && pct(pct_flush_regen)) ? FLUSH_REGEN : FLUSH_KEEP;
    end
  endfunction

  function automatic void plan_dispatch();
    int lds = 0;
    int sqs = 0;
    int limit = group_full ? group_max : urand(1, group_max);
    bit [8:0] head = head_pos();
    grp_n = 0;
    grp_ld = '{-1, -1};
    grp_sq = '{-1, -1};
    if (fl_now || pct(pct_dispatch_idle)) return;
    for (int s = disp_seq; grp_n < limit; s++) begin
      if (s >= disp_limit) break;
      if (s == gen_seq) begin
        if (gen_random && st_loads + st_stores + in_flight() < gen_target) begin
          random_push = 1;
          gen_random_op();
          random_push = 0;
        end
        if (s == gen_seq) break;
      end
      if (pos_diff(prog[slot(s)].rob, head) >= ROB_SPAN) break;
      if (prog[slot(s)].is_store) begin
        if (sqs == 2) break;
        grp_sq[sqs++] = s;
      end else begin
        if (lds == 2) break;
        grp_ld[lds++] = s;
      end
      if (grp_n == 0) grp_first = s;
      grp_last = s;
      grp_n++;
    end
  endfunction

  task automatic drive_idle();
    dp_valid = 0;
    dp_ld0_valid = 0;
    dp_ld1_valid = 0;
    dp_sq0_valid = 0;
    dp_sq1_valid = 0;
    fl_valid = 0;
    cm_valid = 0;
    cm_ld_cnt = 0;
    cm_sq_cnt = 0;
  endtask

  task automatic drive();
    dp_valid = grp_n > 0;
    dp_ld0_valid = grp_ld[0] >= 0;
    dp_ld1_valid = grp_ld[1] >= 0;
    dp_sq0_valid = grp_sq[0] >= 0;
    dp_sq1_valid = grp_sq[1] >= 0;
    dp_ld0_rob = grp_ld[0] >= 0 ? prog[slot(grp_ld[0])].rob : 9'(rand32());
    dp_ld1_rob = grp_ld[1] >= 0 ? prog[slot(grp_ld[1])].rob : 9'(rand32());
    dp_sq0_rob = grp_sq[0] >= 0 ? prog[slot(grp_sq[0])].rob : 9'(rand32());
    dp_sq1_rob = grp_sq[1] >= 0 ? prog[slot(grp_sq[1])].rob : 9'(rand32());
    dp_ld0_pc = grp_ld[0] >= 0 ? prog[slot(grp_ld[0])].pc : 64'(rand32());
    dp_ld1_pc = grp_ld[1] >= 0 ? prog[slot(grp_ld[1])].pc : 64'(rand32());
    dp_sq0_pc = grp_sq[0] >= 0 ? prog[slot(grp_sq[0])].pc : 64'(rand32());
    dp_sq1_pc = grp_sq[1] >= 0 ? prog[slot(grp_sq[1])].pc : 64'(rand32());
    dp_ld0_op = grp_ld[0] >= 0 ? op_word(grp_ld[0]) : 16'(rand32());
    dp_ld1_op = grp_ld[1] >= 0 ? op_word(grp_ld[1]) : 16'(rand32());
    dp_sq0_op = grp_sq[0] >= 0 ? op_word(grp_sq[0]) : 16'(rand32());
    dp_sq1_op = grp_sq[1] >= 0 ? op_word(grp_sq[1]) : 16'(rand32());
    cm_valid = cm_n > 0;
    cm_ld_cnt = 2'(cm_lds);
    cm_sq_cnt = 2'(cm_sqs);
    fl_valid = fl_now;
    fl_rob = fl_now ? fl_pos : 9'(rand32());
    rob_head = head_pos();
  endtask

  task automatic at_fall();
    rng_stream = RNG_ROB;
    if (!rst_n || !reset_applied) begin
      grp_n = 0;
      cm_n = 0;
      fl_now = 0;
      drive_idle();
      rob_head = 0;
    end else if (!finished) begin
      watch_request();
      plan_commit();
      plan_flush();
      plan_dispatch();
      drive();
    end
  endtask

endmodule
