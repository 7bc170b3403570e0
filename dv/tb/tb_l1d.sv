module tb_l1d
  import tb_pkg::*;
(
    input clk,
    input rst_n,

    input l1ld0_req_valid,
    output logic l1ld0_req_ready,
    input [PA_W-1:0] l1ld0_req_addr,
    input [1:0] l1ld0_req_size,
    output logic l1ld0_rsp_valid,
    output logic [1:0] l1ld0_rsp_status,
    output logic [3:0] l1ld0_rsp_tag,
    output logic [63:0] l1ld0_rsp_data,
    input l1ld1_req_valid,
    output logic l1ld1_req_ready,
    input [PA_W-1:0] l1ld1_req_addr,
    input [1:0] l1ld1_req_size,
    output logic l1ld1_rsp_valid,
    output logic [1:0] l1ld1_rsp_status,
    output logic [3:0] l1ld1_rsp_tag,
    output logic [63:0] l1ld1_rsp_data,
    output logic l1fill_valid,
    output logic [3:0] l1fill_tag,

    input l1st0_valid,
    output logic l1st0_ready,
    input [DW_W-1:0] l1st0_addr,
    input [63:0] l1st0_data,
    input [7:0] l1st0_mask,
    input l1st1_valid,
    output logic l1st1_ready,
    input [DW_W-1:0] l1st1_addr,
    input [63:0] l1st1_data,
    input [7:0] l1st1_mask,

    input l1at_req_valid,
    output logic l1at_req_ready,
    input [1:0] l1at_req_kind,
    input [3:0] l1at_req_fn,
    input [PA_W-1:0] l1at_req_addr,
    input [1:0] l1at_req_size,
    input [63:0] l1at_req_data,
    output logic l1at_rsp_valid,
    output logic [63:0] l1at_rsp_data,
    output logic l1at_rsp_err,
    output logic l1at_rsp_sc_fail,

    input coh_valid,
    input coh_ready,
    input [LINE_W-1:0] coh_line,
    input coh_kind,

    input [8:0] rob_head
);

  typedef struct {
    int due;
    bit [1:0] status;
    bit [3:0] tag;
    bit [63:0] data;
  } rsp_t;
  rsp_t rsp_q[2][$];

  logic refuse0;
  logic refuse1;

  // banks are doublewords of the line, an access takes every bank it touches in the line
  function automatic bit [7:0] banks(bit [PA_W-1:0] addr, bit [1:0] size);
    bit [7:0] m = 0;
    for (int i = 0; i < nbytes(size); i++) begin
      bit [PA_W-1:0] b = addr + PA_W'(i);
      if (b[PA_W-1:6] == addr[PA_W-1:6]) m[b[5:3]] = 1'b1;
    end
    return m;
  endfunction

  // pipe 1 refused on a bank that pipe 0 needs, in every mode
  assign l1ld0_req_ready = rst_n && !refuse0;
  assign l1ld1_req_ready = rst_n && !refuse1 &&
      !(l1ld0_req_valid && |(banks(l1ld0_req_addr, l1ld0_req_size) &
                             banks(l1ld1_req_addr, l1ld1_req_size)));

  function automatic bit present(longint line);
    if (all_hit) return 1;
    if (line_present.exists(line)) return line_present[line];
    return 0;
  endfunction

  function automatic rsp_t lookup(bit [PA_W-1:0] addr);
    rsp_t r;
    longint line = longint'(addr >> 6);
    r.due = cyc + 2;
    r.tag = 4'(rand32());
    r.data = urand64();
    if (err_line.exists(line) && !all_hit) begin
      r.status = L1_ERROR;
      return r;
    end
    if (present(line)) begin
      r.status = L1_HIT;
      for (int i = 0; i < 8; i++) begin
        longint b = longint'(addr) + i;
        if ((b >>> 6) == line) r.data[8*i+:8] = l1_byte(b);
      end
      return r;
    end
    for (int t = 0; t < mshr_count; t++) begin
      if (mshr_valid[t] && mshr_line[t] == line) begin
        r.status = L1_MISS;
        r.tag = 4'(t);
        return r;
      end
    end
    for (int t = 0; t < mshr_count; t++) begin
      if (!mshr_valid[t]) begin
        mshr_valid[t] = 1;
        mshr_line[t] = line;
        mshr_due[t] = cyc + urand(fill_min, fill_max);
        r.status = L1_MISS;
        r.tag = 4'(t);
        return r;
      end
    end
    r.status = L1_MISS_NO_MSHR;
    return r;
  endfunction

  int fill_now;

  // atomic port
  int atom_pend[$];
  bit resv_valid;
  longint resv_line;
  int last_owner = -1;
  int last_owner_epoch;

  function automatic int head_op();
    for (int s = (ret_seq > 0 ? ret_seq - 1 : 0); s < disp_seq; s++)
      if (prog[slot(s)].disp && prog[slot(s)].rob == rob_head) return s;
    return -1;
  endfunction

  // the request must be the op at the ROB head, except the held request of an LR that was flushed there
  task automatic take_atomic();
    atom_rec_t r;
    int s = head_op();
    bit match;
    r.cyc = cyc;
    r.kind = l1at_req_kind;
    r.fn = l1at_req_fn;
    r.addr = l1at_req_addr;
    r.size = l1at_req_size;
    r.data = l1at_req_data;
    r.exec_due = cyc + urand(0, atom_exec_max);
    r.rsp_due = r.exec_due + urand(1, atom_rsp_max);
    r.t_exec = -1;
    r.t_rsp = -1;
    r.old = 0;
    r.err = 0;
    r.sc_fail = 0;
    r.seq = -1;
    r.epoch = 0;
    st_atomics++;
    match = s >= 0 && is_atomic(s) && int'(prog[slot(s)].kind - KIND_LR) == int'(r.kind) &&
        prog[slot(s)].addr == r.addr && prog[slot(s)].size == r.size;
    if (match && r.kind == ATOM_AMO && prog[slot(s)].junk[OP_AMO_LSB+:AMO_FN_W] != r.fn) match = 0;
    if (match && r.kind != ATOM_LR && extend(prog[slot(s)].data, r.size, 0) != extend(r.data, r.size, 0)) match = 0;
    if (match) begin
      r.seq = s;
      r.epoch = prog[slot(s)].epoch;
    end else if (r.kind == ATOM_LR && lr_orphans > 0) lr_orphans--;
    else
      fail($sformatf("atomic request kind %0d fn %0d addr %h size %0d data %h does not match the op at the ROB head (%s)",
                     r.kind, r.fn, r.addr, r.size, r.data, s >= 0 ? op_state(s) : "none"));
    if (r.kind != ATOM_LR && r.seq >= 0) begin
      if (last_owner == r.seq && last_owner_epoch == r.epoch)
        fail($sformatf("second atomic request for %s", op_state(s)));
      last_owner = r.seq;
      last_owner_epoch = r.epoch;
    end
    if (r.addr % nbytes(r.size) != 0) fail($sformatf("atomic request at %h is not aligned to its size", r.addr));
    if (r.kind != ATOM_AMO && r.fn != 0) fail($sformatf("LR or SC request at %h with function %0d", r.addr, r.fn));
    if (r.kind == ATOM_LR && r.data != 0) fail($sformatf("LR request at %h with data %h", r.addr, r.data));
    atom_log.push_back(r);
    atom_pend.push_back(atom_log.size() - 1);
  endtask

  // one indivisible step, on the image of the L1D and on the reference image together
  task automatic atomic_step(int i);
    atom_rec_t r = atom_log[i];
    longint line = longint'(r.addr >> LINE_OFF_W);
    int n = nbytes(r.size);
    bit [63:0] value = 0;
    bit write = 0;
    r.t_exec = cyc;
    for (int k = 0; k < n; k++) r.old[8*k+:8] = l1_byte(longint'(r.addr) + k);
    if (err_line.exists(line)) begin
      r.err = 1;
      if (r.kind == ATOM_SC) resv_valid = 0;
      atom_log[i] = r;
      return;
    end
    if (r.seq >= 0 && prog[slot(r.seq)].epoch == r.epoch)
      for (int k = 0; k < n; k++)
        if (ref_byte(longint'(r.addr) + k) != l1_byte(longint'(r.addr) + k))
          fail($sformatf("%s performed at the L1D before an older store reached it (byte %h)", op_state(r.seq),
                         longint'(r.addr) + k));
    line_present[line] = 1;
    case (r.kind)
      ATOM_LR: begin
        resv_valid = 1;
        resv_line = line;
      end
      ATOM_SC: begin
        r.sc_fail = !(resv_valid && resv_line == line);
        resv_valid = 0;
        write = !r.sc_fail;
        value = r.data;
        if (r.sc_fail) st_sc_fail++;
      end
      default: begin
        write = 1;
        value = amo_result(r.fn, r.old, r.data, r.size);
      end
    endcase
    if (write)
      for (int k = 0; k < n; k++) begin
        bit [7:0] b = value[8*k+:8];
        l1_write((longint'(r.addr) + k) >>> 3, {8{b}}, 8'(1 << ((r.addr + k) & 7)));
        ref_put_byte(longint'(r.addr) + k, b);
      end
    atom_log[i] = r;
  endtask

  task automatic reset_state();
    rsp_q[0].delete();
    rsp_q[1].delete();
    atom_pend.delete();
    atom_log.delete();
    resv_valid = 0;
    last_owner = -1;
    for (int t = 0; t < MAX_MSHR; t++) mshr_valid[t] = 0;
    fill_requests.delete();
    fill_now = -1;
  endtask

  // requests see the array as it was before this cycle's fill, stores and invalidations
  task automatic at_rise();
    rng_stream = RNG_L1D;
    if (!rst_n) reset_state();
    else if (reset_applied) begin
      if (l1ld0_req_valid && l1ld0_req_ready) rsp_q[0].push_back(lookup(l1ld0_req_addr));
      if (l1ld1_req_valid && l1ld1_req_ready) rsp_q[1].push_back(lookup(l1ld1_req_addr));
      if (l1fill_valid) begin
        line_present[mshr_line[l1fill_tag]] = 1;
        mshr_valid[l1fill_tag] = 0;
      end
      if (l1st0_valid && l1st0_ready) l1_write(longint'(l1st0_addr), l1st0_data, l1st0_mask);
      if (l1st1_valid && l1st1_ready) l1_write(longint'(l1st1_addr), l1st1_data, l1st1_mask);
      if (l1at_req_valid && l1at_req_ready) take_atomic();
      foreach (atom_pend[k]) begin
        if (atom_log[atom_pend[k]].t_exec >= 0) continue;
        if (atom_log[atom_pend[k]].exec_due > cyc) break;
        atomic_step(atom_pend[k]);
      end
      if (coh_valid && coh_ready && resv_valid && longint'(coh_line) == resv_line) resv_valid = 0;
      if (coh_valid && coh_ready) begin
        longint line;
        line = longint'(coh_line);
        // all_hit would keep hitting a line that the transfer takes out of the L1D
        if (all_hit) fail("coherence transfer while every access hits");
        line_present[line] = 0;
        st_coh++;
        if (coh_kind == COH_INVALIDATE && is_remote(line)) remote_write(line);
        if (coh_kind == COH_INVALIDATE && remote_next && (remote_next_dw >>> 3) == line) begin
          mem_l1[remote_next_dw] = remote_next_data;
          mem_ref[remote_next_dw] = remote_next_data;
          remote_next = 0;
        end
      end
    end
  endtask

  function automatic int pick_fill();
    int best = -1;
    if (fill_manual) begin
      if (fill_requests.size() == 0) return -1;
      best = fill_requests.pop_front();
      if (!mshr_valid[best]) begin
        fail($sformatf("test asked for a fill of tag %0d, which has no miss outstanding", best));
        return -1;
      end
      return best;
    end
    for (int t = 0; t < mshr_count; t++)
      if (mshr_valid[t] && mshr_due[t] <= cyc && (best < 0 || mshr_due[t] < mshr_due[best])) best = t;
    return best;
  endfunction

  task automatic drive_rsp(int p);
    rsp_t r;
    bit v = 0;
    r.status = 2'(rand32());
    r.tag = 4'(rand32());
    r.data = urand64();
    if (rsp_q[p].size() > 0 && rsp_q[p][0].due == cyc) begin
      r = rsp_q[p].pop_front();
      v = 1;
    end
    if (p == 0) begin
      l1ld0_rsp_valid = v;
      l1ld0_rsp_status = r.status;
      l1ld0_rsp_tag = r.tag;
      l1ld0_rsp_data = r.data;
    end else begin
      l1ld1_rsp_valid = v;
      l1ld1_rsp_status = r.status;
      l1ld1_rsp_tag = r.tag;
      l1ld1_rsp_data = r.data;
    end
  endtask

  // responses in request order, the upper bytes of a word answer are left random
  task automatic drive_atomic_rsp();
    l1at_rsp_valid = 0;
    l1at_rsp_data = urand64();
    l1at_rsp_err = 1'(rand32());
    l1at_rsp_sc_fail = 1'(rand32());
    if (atom_pend.size() == 0) return;
    begin
      int i = atom_pend[0];
      if (atom_log[i].t_exec < 0 || atom_log[i].rsp_due > cyc) return;
      l1at_rsp_valid = 1;
      if (atom_log[i].size == SIZE_WORD) l1at_rsp_data = {l1at_rsp_data[63:32], atom_log[i].old[31:0]};
      else l1at_rsp_data = atom_log[i].old;
      l1at_rsp_err = atom_log[i].err;
      l1at_rsp_sc_fail = atom_log[i].sc_fail;
      atom_log[i].t_rsp = cyc;
      void'(atom_pend.pop_front());
    end
  endtask

  task automatic drive_idle();
    refuse0 = 0;
    refuse1 = 0;
    l1ld0_rsp_valid = 0;
    l1ld1_rsp_valid = 0;
    l1fill_valid = 0;
    l1fill_tag = 0;
    l1st0_ready = 0;
    l1st1_ready = 0;
    l1at_req_ready = 0;
    l1at_rsp_valid = 0;
    l1at_rsp_data = 0;
    l1at_rsp_err = 0;
    l1at_rsp_sc_fail = 0;
  endtask

  task automatic at_fall();
    rng_stream = RNG_L1D;
    if (!rst_n || !reset_applied) drive_idle();
    else if (!finished) begin
      drive_rsp(0);
      drive_rsp(1);
      fill_now = pick_fill();
      l1fill_valid = fill_now >= 0;
      l1fill_tag = fill_now >= 0 ? 4'(fill_now) : 4'(rand32());
      refuse0 = pct(pct_conflict) || conflict_force[0] > 0;
      refuse1 = pct(pct_conflict) || conflict_force[1] > 0;
      if (conflict_force[0] > 0) conflict_force[0]--;
      if (conflict_force[1] > 0) conflict_force[1]--;
      l1st0_ready = !lane_hold && !pct(pct_lane_stall);
      l1st1_ready = l1st0_ready && !lane1_hold && !pct(pct_lane1_stall);
      l1at_req_ready = !pct(pct_atomic_stall);
      drive_atomic_rsp();
    end
  endtask

endmodule
