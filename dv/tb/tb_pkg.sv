package tb_pkg;

`ifdef CHL_REDUCED
  localparam int LQ_ENTRIES = 16;
  localparam int SQ_ENTRIES = 8;
  localparam int SB_ENTRIES = 4;
`else
  localparam int LQ_ENTRIES = 96;
  localparam int SQ_ENTRIES = 64;
  localparam int SB_ENTRIES = 16;
`endif
  // the layout build keeps the full predictor table beside the reduced queues
`ifdef CHL_MDP_ENTRIES
  localparam int MDP_ENTRIES = `CHL_MDP_ENTRIES;
`elsif CHL_REDUCED
  localparam int MDP_ENTRIES = 64;
`else
  localparam int MDP_ENTRIES = 1024;
`endif
`ifdef CHL_MDP_EN
  localparam int MDP_EN = `CHL_MDP_EN;
`else
  localparam int MDP_EN = 1;
`endif
`ifdef CHL_SB_COALESCE
  localparam int SB_COALESCE = `CHL_SB_COALESCE;
`else
  localparam int SB_COALESCE = 1;
`endif

`include "chl_defs.vh"
`include "chl_age.vh"

  localparam int RING = 1024;
  localparam int ROB_SPAN = 256;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int MAX_MSHR = 16;

  // run control
  string test_name = "smoke";
  int unsigned seed = 1;
  bit finished = 0;
  int fail_count = 0;
  int cyc = 0;
  bit conservative = 1;
  bit reset_applied = 0;

  function automatic void pass();
    if (!finished) begin
      finished = 1;
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  endfunction

  function automatic bit [63:0] mix64(bit [63:0] x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // random streams
  // Each model draws from a stream of its own, selected while its edge task runs, and the test's code
  // from RNG_TEST. A shared generator would hand out its numbers in the order in which the simulator
  // happens to run the processes of a time step, which differs between simulators and builds.
  localparam int RNG_TEST = 0;
  localparam int RNG_ROB = 1;
  localparam int RNG_AGU = 2;
  localparam int RNG_L1D = 3;
  localparam int RNG_COH = 4;
  localparam int RNG_STREAMS = 5;

  int rng_stream = RNG_TEST;
  bit [63:0] rng_state[RNG_STREAMS];

  function automatic void rng_seed(int unsigned value);
    for (int i = 0; i < RNG_STREAMS; i++) rng_state[i] = mix64({32'(i), value});
  endfunction

  function automatic bit [31:0] rand32();
    rng_state[rng_stream] = rng_state[rng_stream] + 64'h9e37_79b9_7f4a_7c15;
    return 32'(mix64(rng_state[rng_stream]) >> 32);
  endfunction

  // random helpers
  function automatic int urand(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction

  function automatic bit pct(int percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic bit pml(int per_mille);
    return (rand32() % 1000) < per_mille;
  endfunction

  function automatic bit [63:0] urand64();
    return {rand32(), rand32()};
  endfunction

  // program generation
  bit gen_random = 0;
  int gen_target = 0;
  int pct_load = 55;
  int pct_misaligned;
  int pml_cross;
  int pml_fault;
  int pml_error_load;
  int pct_rob_gap = 30;
  int rob_gap_max = 3;
  int pc_pool = 64;
  bit own_pcs = 0;
  bit random_push = 0;
  int own_pc_next = 0;
  int own_pc_count = 0;
  int own_pc_shared = 0;
  bit index_trained[MDP_ENTRIES];
  bit non_alias = 0;
  longint stream_line;
  int push_gap;
  int pct_late_store = 0;
  int late_store_max = 24;
  int pct_remote_load = 0;
  int pct_page_remap = 60;

  // dispatch, commit and flush
  int group_max = 4;
  bit group_full;
  int pct_dispatch_idle = 10;
  int pct_commit_idle = 10;
  int pct_commit_cut = 20;
  int disp_limit = NEVER;
  int commit_limit = NEVER;
  int pml_flush;
  int pct_flush_regen = 50;
  int pct_flush_head = 25;
  int fr_delay_max = 4;
  bit fr_hold = 0;
  int flush_at = -1;
  bit flush_drop;
  int last_flush_cyc = -1;

  // address generation
  int addr_delay_min = 1;
  int addr_delay_max = 6;
  int data_delay_min = 1;
  int data_delay_max = 8;
  int pct_agu_idle;

  // control register as last written, and every write since reset
  bit [31:0] ctrl_value;
  int ctrl_write_cyc = -1;
  bit coalesce_on = 0;

  typedef struct {
    int cyc;
    bit [31:0] value;
  } ctrl_rec_t;
  ctrl_rec_t ctrl_log[$];

  // CTRL in effect during cycle c, a write in cycle W applying from W+1
  function automatic bit [31:0] ctrl_at(int c);
    for (int i = ctrl_log.size() - 1; i >= 0; i--) if (ctrl_log[i].cyc < c) return ctrl_log[i].value;
    return 0;
  endfunction

  // cycle of the last write before cycle c, -1 for none since reset
  function automatic int ctrl_written_before(int c);
    for (int i = ctrl_log.size() - 1; i >= 0; i--) if (ctrl_log[i].cyc < c) return ctrl_log[i].cyc;
    return -1;
  endfunction

  function automatic bit conservative_at(int c);
    bit [31:0] v = ctrl_at(c);
    return v[CTRL_CONSERVATIVE_BIT];
  endfunction

  // l1d
  bit all_hit = 0;
  int pct_present = 50;
  int mshr_count = 4;
  int fill_min = 4;
  int fill_max = 30;
  bit fill_manual = 0;
  int fill_requests[$];
  int pct_conflict;
  int pct_lane_stall;
  int pct_lane1_stall;
  int pct_atomic_stall = 30;
  bit lane_hold = 0;
  bit lane1_hold = 0;
  int conflict_force[2] = '{0, 0};

  // coherence
  int pml_coh = 0;
  bit coh_force = 0;
  longint coh_next_line = -1;
  bit coh_next_kind;
  bit remote_next = 0;
  longint remote_next_dw;
  bit [63:0] remote_next_data;
  int coh_last_cyc = -1;

  typedef struct {
    bit is_store;
    bit [2:0] kind;
    bit [1:0] size;
    bit sign;
    bit [PA_W-1:0] addr;
    bit [PPN_W-1:0] ppn2;
    bit [63:0] data;
    bit [63:0] pc;
    bit [15:0] junk;
    bit fault;
    bit [4:0] cause;
    bit [8:0] rob;
    int addr_delay;
    int data_delay;
    bit addr_hold;
    bit data_hold;
    int port;
    bit disp;
    int epoch;
    int idx;
    int t_disp;
    bit addr_sent;
    int t_addr;
    int addr_pipe;
    bit data_sent;
    int t_data;
    bit done;
    int t_done;
    int done_pipe;
    bit [63:0] res;
    bit exc;
    bit [4:0] ecause;
    int t_commit;
    int t_drain[2];
    int n_parts;
    int ver_disp;
    bit has_expect;
    bit [63:0] expect_value;
  } op_t;

  op_t prog[RING];
  int gen_seq = 0;
  int disp_seq = 0;
  int disp_high = 0;
  int ret_seq = 0;
  int next_pos = 0;
  int last_progress = 0;

  // statistics
  int st_loads = 0;
  int st_stores = 0;
  int st_exc = 0;
  int st_flush = 0;
  int st_flush_head = 0;
  int st_flush_request = 0;
  int st_fast_hit = 0;
  int st_fast_fwd = 0;
  int st_coh = 0;
  int st_drain_pairs = 0;
  int st_merges = 0;
  int st_merges_refused = 0;
  int st_lane1_held = 0;
  int st_conflicts = 0;
  int st_nomshr = 0;
  int st_errors = 0;
  int st_wb_both = 0;
  int st_fr[4] = '{default: 0};
  int st_remote_writes = 0;
  int st_remote_loads = 0;
  int st_late_checks = 0;
  int lat_hist[16] = '{default: 0};
  int xfer_count = 0;
  int xfer_first = -1;
  int xfer_last = 0;

  // l1d request log
  typedef struct {
    int cyc;
    int pipe;
    bit [PA_W-1:0] addr;
    bit [1:0] size;
    bit accepted;
  } req_rec_t;
  req_rec_t req_log[$];
  bit req_log_on = 0;

  // flush request and writeback logs for directed tests
  typedef struct {
    int cyc;
    bit [8:0] rob;
    bit [1:0] cause;
  } fr_rec_t;
  fr_rec_t fr_log[$];

  // predictor write buffer replayed over the store-load requests of fr_log since reset
  // A request of cycle T is decided in T+1 after that cycle's table write, and a kept one adds two writes.
  function automatic bit training_kept(int entry);
    int writes = 0;
    int next = 0;
    bit kept = 0;
    for (int i = 0; i <= entry && i < fr_log.size(); i++) begin
      int decide;
      int left;
      if (fr_log[i].cause != FLUSH_STORE_LOAD) continue;
      decide = fr_log[i].cyc + 1;
      writes = decide - next >= writes ? 0 : writes - (decide - next);
      left = writes > 0 ? writes - 1 : 0;
      kept = left <= 2;
      writes = left + (kept ? 2 : 0);
      next = decide + 1;
    end
    return kept;
  endfunction

  typedef struct {
    int cyc;
    int seq;
    int pipe;
    bit [8:0] rob;
    bit [63:0] data;
    bit exc;
  } wb_rec_t;
  wb_rec_t wb_log[$];

  // memory images, one doubleword per key
  bit [63:0] mem_l1[longint];
  bit [63:0] mem_ref[longint];
  bit [63:0] mem_salt;

  function automatic bit [63:0] dw_init(longint dw);
    return mix64(dw ^ mem_salt);
  endfunction

  function automatic bit [63:0] l1_dw(longint dw);
    if (mem_l1.exists(dw)) return mem_l1[dw];
    return dw_init(dw);
  endfunction

  function automatic bit [63:0] ref_dw(longint dw);
    if (mem_ref.exists(dw)) return mem_ref[dw];
    return dw_init(dw);
  endfunction

  function automatic bit [7:0] ref_byte(longint a);
    bit [63:0] d = ref_dw(a >>> 3);
    return d[8*(a&7)+:8];
  endfunction

  function automatic void ref_put_byte(longint a, bit [7:0] b);
    bit [63:0] d = ref_dw(a >>> 3);
    d[8*(a&7)+:8] = b;
    mem_ref[a>>>3] = d;
  endfunction

  function automatic bit [7:0] l1_byte(longint a);
    bit [63:0] d = l1_dw(a >>> 3);
    return d[8*(a&7)+:8];
  endfunction

  function automatic void l1_write(longint dw, bit [63:0] data, bit [7:0] mask);
    bit [63:0] d = l1_dw(dw);
    for (int i = 0; i < 8; i++) if (mask[i]) d[8*i+:8] = data[8*i+:8];
    mem_l1[dw] = d;
  endfunction

  // lines
  longint line_pool[$];
  longint err_pool[$];
  bit err_line[longint];
  bit line_present[longint];
  bit mshr_valid[MAX_MSHR];
  longint mshr_line[MAX_MSHR];
  int mshr_due[MAX_MSHR];

  function automatic bit mshr_pending(longint line);
    for (int t = 0; t < MAX_MSHR; t++) if (mshr_valid[t] && mshr_line[t] == line) return 1;
    return 0;
  endfunction

  function automatic int mshr_of(longint line);
    for (int t = 0; t < MAX_MSHR; t++) if (mshr_valid[t] && mshr_line[t] == line) return t;
    return -1;
  endfunction

  // lines written only by other harts, each byte holds its version number xor the initial image
  longint remote_pool[$];
  int remote_version[longint];
  int seen_version[longint];

  typedef struct {
    int cyc;
    longint line;
    int version;
  } remote_rec_t;
  remote_rec_t remote_log[$];

  // version of a remote line after the writes transferred up to cycle c
  function automatic int version_at(longint line, int c);
    for (int i = remote_log.size() - 1; i >= 0; i--)
      if (remote_log[i].line == line && remote_log[i].cyc <= c) return remote_log[i].version;
    return 0;
  endfunction

  // last line of a page, and the page that its crossing accesses may map to instead of the next one
  longint page_remap[longint];

  function automatic bit is_remote(longint line);
    return remote_version.exists(line);
  endfunction

  function automatic void remote_write(longint line);
    int v;
    if (remote_version[line] >= 255) return;
    v = ++remote_version[line];
    remote_log.push_back('{cyc, line, v});
    for (int k = 0; k < 8; k++) begin
      longint dw = (line <<< 3) + k;
      mem_l1[dw] = dw_init(dw) ^ {8{8'(v)}};
      mem_ref[dw] = mem_l1[dw];
    end
    st_remote_writes++;
  endfunction

  // expected drain stream, one element per store buffer entry
  typedef struct {
    longint dw;
    bit [7:0] mask;
    bit [63:0] data;
    int seq;
    int part;
    int id;
    int t_write;
    bit closed;
  } drain_t;
  drain_t drain_q[$];

  // a merge target needs this many older entries in the buffer
  localparam int SB_MERGE_OLDER = 4;

  // op geometry
  function automatic int nbytes(bit [1:0] size);
    return 1 << size;
  endfunction

  function automatic bit crosses_line(bit [PA_W-1:0] addr, bit [1:0] size);
    return (int'(addr[5:0]) + nbytes(size)) > 64;
  endfunction

  function automatic bit [PPN_W-1:0] next_page(bit [PA_W-1:0] addr, bit [1:0] size);
    bit [PA_W-1:0] last = addr + PA_W'(nbytes(size) - 1);
    return last[PA_W-1:PAGE_OFF_W];
  endfunction

  function automatic bit [63:0] extend(bit [63:0] raw, bit [1:0] size, bit sign);
    case (size)
      2'd0: return sign ? {{56{raw[7]}}, raw[7:0]} : {56'b0, raw[7:0]};
      2'd1: return sign ? {{48{raw[15]}}, raw[15:0]} : {48'b0, raw[15:0]};
      2'd2: return sign ? {{32{raw[31]}}, raw[31:0]} : {32'b0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  function automatic int slot(int seq);
    return seq & (RING - 1);
  endfunction

  function automatic int pos_diff(int a, int b);
    return (a - b) & 511;
  endfunction

  function automatic bit older(bit [8:0] a, bit [8:0] b);
    return rob_older(a, b);
  endfunction

  function automatic bit [15:0] op_word(int s);
    bit [15:0] w = prog[slot(s)].junk;
    w[2:0] = prog[slot(s)].kind;
    w[4:3] = prog[slot(s)].size;
    if (!prog[slot(s)].is_store) w[5] = prog[slot(s)].sign;
    return w;
  endfunction

  function automatic bit ranges_overlap(bit [PA_W-1:0] a, int na, bit [PA_W-1:0] b, int nb);
    return (a < b + nb) && (b < a + na);
  endfunction

  function automatic bit covers(bit [PA_W-1:0] outer, int no, bit [PA_W-1:0] inner, int ni);
    return (outer <= inner) && (inner + ni <= outer + no);
  endfunction

  function automatic bit op_crosses(int s);
    return crosses_line(prog[slot(s)].addr, prog[slot(s)].size);
  endfunction

  // physical address of byte i, the bytes past the page go to ppn2
  function automatic longint byte_pa(int s, int i);
    longint a = longint'(prog[slot(s)].addr);
    longint b = (a + i) & ((longint'(1) <<< PA_W) - 1);
    if ((b >>> PAGE_OFF_W) == (a >>> PAGE_OFF_W)) return b;
    return (longint'(prog[slot(s)].ppn2) <<< PAGE_OFF_W) | (b & ((1 << PAGE_OFF_W) - 1));
  endfunction

  function automatic longint first_line(int s);
    return byte_pa(s, 0) >>> LINE_OFF_W;
  endfunction

  function automatic longint last_line(int s);
    return byte_pa(s, nbytes(prog[slot(s)].size) - 1) >>> LINE_OFF_W;
  endfunction

  function automatic bit lines_meet(int a, int b);
    longint a0 = first_line(a);
    longint a1 = last_line(a);
    longint b0 = first_line(b);
    longint b1 = last_line(b);
    return a0 == b0 || a0 == b1 || a1 == b0 || a1 == b1;
  endfunction

  function automatic bit touches_remote(int s);
    return is_remote(first_line(s)) || is_remote(last_line(s));
  endfunction

  // atomics and fences
  function automatic bit is_atomic(int s);
    return prog[slot(s)].kind inside {KIND_LR, KIND_SC, KIND_AMO};
  endfunction

  function automatic bit is_fence(int s);
    return prog[slot(s)].kind inside {KIND_FENCE, KIND_FENCE_TSO};
  endfunction

  function automatic bit takes_addr(int s);
    return prog[slot(s)].is_store && !is_fence(s);
  endfunction

  function automatic bit takes_data(int s);
    return prog[slot(s)].kind inside {KIND_STORE, KIND_SC, KIND_AMO};
  endfunction

  function automatic bit writes_mem(int s);
    return prog[slot(s)].kind inside {KIND_STORE, KIND_SC, KIND_AMO};
  endfunction

  function automatic bit [3:0] amo_fn(int s);
    return prog[slot(s)].junk[OP_AMO_LSB+:AMO_FN_W];
  endfunction

  // ops after which loads must not return values older than the op's own perform point
  function automatic bit acquire_op(int s);
    case (prog[slot(s)].kind)
      KIND_FENCE: return prog[slot(s)].junk[OP_SUCC_R_BIT];
      KIND_FENCE_TSO, KIND_LR: return 1;
      KIND_SC, KIND_AMO: return prog[slot(s)].junk[OP_AQ_BIT];
      default: return 0;
    endcase
  endfunction

  function automatic string kind_name(int s);
    case (prog[slot(s)].kind)
      KIND_LOAD: return "load";
      KIND_STORE: return "store";
      KIND_LR: return "lr";
      KIND_SC: return "sc";
      KIND_AMO: return $sformatf("amo%0d", amo_fn(s));
      KIND_FENCE: return "fence";
      default: return "fence.tso";
    endcase
  endfunction

  // an LR is a load to the exception causes, SC and AMOs are stores
  function automatic bit atomic_exc(int s, output bit [4:0] cause);
    bit lr = prog[slot(s)].kind == KIND_LR;
    cause = 0;
    if (prog[slot(s)].addr % nbytes(prog[slot(s)].size) != 0) begin
      cause = lr ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
      return 1;
    end
    if (err_line.exists(first_line(s))) begin
      cause = lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit [63:0] amo_result(bit [3:0] fn, bit [63:0] old, bit [63:0] operand, bit [1:0] size);
    bit [63:0] a = extend(old, size, 1);
    bit [63:0] b = extend(operand, size, 1);
    bit [63:0] ua = extend(old, size, 0);
    bit [63:0] ub = extend(operand, size, 0);
    case (fn)
      AMO_SWAP: return b;
      AMO_ADD: return a + b;
      AMO_XOR: return a ^ b;
      AMO_AND: return a & b;
      AMO_OR: return a | b;
      AMO_MIN: return $signed(a) < $signed(b) ? a : b;
      AMO_MAX: return $signed(a) > $signed(b) ? a : b;
      AMO_MINU: return ua < ub ? a : b;
      default: return ua > ub ? a : b;
    endcase
  endfunction

  // requests on the L1D atomic port, as the L1D model performed them
  typedef struct {
    int cyc;
    int seq;
    int epoch;
    bit [1:0] kind;
    bit [3:0] fn;
    bit [PA_W-1:0] addr;
    bit [1:0] size;
    bit [63:0] data;
    int exec_due;
    int rsp_due;
    int t_exec;
    int t_rsp;
    bit [63:0] old;
    bit err;
    bit sc_fail;
  } atom_rec_t;
  atom_rec_t atom_log[$];

  int pct_atomic = 0;
  int atom_exec_max = 2;
  int atom_rsp_max = 6;
  int lr_orphans = 0;
  bit acq_dispatched = 0;
  int last_acq_done = -1;
  bit [PA_W-1:0] lr_last_addr;
  bit [1:0] lr_last_size;
  bit lr_last_valid = 0;
  int st_atomics = 0;
  int st_sc_fail = 0;
  int st_head_deferred = 0;
  int st_acq_checks = 0;

  // expected exception
  function automatic bit expected_exc(int s, output bit [4:0] cause);
    cause = 0;
    if (prog[slot(s)].fault) begin
      cause = prog[slot(s)].cause;
      return 1;
    end
    if (is_atomic(s)) return atomic_exc(s, cause);
    if (!prog[slot(s)].is_store && (err_line.exists(first_line(s)) || err_line.exists(last_line(s)))) begin
      cause = CAUSE_LOAD_ACCESS;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit [63:0] ref_load_value(int s);
    bit [63:0] raw = 0;
    for (int i = 0; i < nbytes(prog[slot(s)].size); i++) raw[8*i+:8] = ref_byte(byte_pa(s, i));
    return extend(raw, prog[slot(s)].size, prog[slot(s)].sign);
  endfunction

  // version that a load of a remote line returned, or -1 for bytes of different versions
  function automatic int load_version(int s);
    int v = -1;
    for (int i = 0; i < nbytes(prog[slot(s)].size); i++) begin
      longint a = byte_pa(s, i);
      bit [63:0] d = dw_init(a >>> 3);
      int b = int'(prog[slot(s)].res[8*i+:8] ^ d[8*(a&7)+:8]);
      if (i > 0 && b != v) return -1;
      v = b;
    end
    return v;
  endfunction

  function automatic void ref_store(int s);
    int n = nbytes(prog[slot(s)].size);
    drain_t e;
    int part = 0;
    e.dw = byte_pa(s, 0) >>> 3;
    e.mask = 0;
    e.data = 0;
    e.seq = s;
    for (int i = 0; i < n; i++) begin
      longint b = byte_pa(s, i);
      if ((b >>> 3) != e.dw) begin
        e.part = part++;
        drain_q.push_back(e);
        e.dw = b >>> 3;
        e.mask = 0;
        e.data = 0;
      end
      e.mask[b&7] = 1'b1;
      e.data[8*(b&7)+:8] = prog[slot(s)].data[8*i+:8];
      ref_put_byte(b, prog[slot(s)].data[8*i+:8]);
    end
    e.part = part++;
    drain_q.push_back(e);
    prog[slot(s)].n_parts = part;
  endfunction

  // program construction
  function automatic int push_load(bit [PA_W-1:0] addr, bit [1:0] size, bit sign);
    return push_op(0, addr, size, sign, 0);
  endfunction

  function automatic int push_store(bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] data);
    return push_op(1, addr, size, 1'(rand32()), data);
  endfunction

  function automatic int push_atomic(bit [2:0] kind, bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] data,
                                     bit [3:0] fn, bit aq, bit rl);
    int s = push_op(1, addr, size, 1'(rand32()), data);
    if (s < 0) return s;
    prog[slot(s)].kind = kind;
    prog[slot(s)].junk[OP_AMO_LSB+:AMO_FN_W] = fn;
    prog[slot(s)].junk[OP_AQ_BIT] = aq;
    prog[slot(s)].junk[OP_RL_BIT] = rl;
    return s;
  endfunction

  function automatic int push_fence(bit tso, bit pred_r, bit pred_w, bit succ_r, bit succ_w);
    int s = push_op(1, PA_W'(urand64()), 2'(rand32()), 1'(rand32()), urand64());
    if (s < 0) return s;
    prog[slot(s)].kind = tso ? KIND_FENCE_TSO : KIND_FENCE;
    if (!tso) begin
      prog[slot(s)].junk[OP_PRED_R_BIT] = pred_r;
      prog[slot(s)].junk[OP_PRED_W_BIT] = pred_w;
      prog[slot(s)].junk[OP_SUCC_R_BIT] = succ_r;
      prog[slot(s)].junk[OP_SUCC_W_BIT] = succ_w;
    end
    return s;
  endfunction

  // LR, SC, AMOs and fences among the random ops, on the plain lines of the pool
  function automatic void gen_atomic_op();
    bit [1:0] size = pct(50) ? SIZE_WORD : SIZE_DOUBLE;
    longint line = line_pool[urand(0, line_pool.size() - 1)];
    bit [PA_W-1:0] a;
    int pick = urand(0, 9);
    int s = -1;
    if (err_pool.size() > 0 && pml(pml_error_load)) line = err_pool[urand(0, err_pool.size() - 1)];
    a = {line[PA_W-7:0], 6'(urand(0, 64 / nbytes(size) - 1) * nbytes(size))};
    if (pct(pct_misaligned / 4)) a = a + PA_W'(urand(1, nbytes(size) - 1));
    push_gap = pct(pct_rob_gap) ? urand(1, rob_gap_max) : 0;
    case (pick)
      0, 1: begin
        s = push_atomic(KIND_LR, a, size, urand64(), 4'(rand32()), 1'(rand32()), 1'(rand32()));
        lr_last_addr = a;
        lr_last_size = size;
        lr_last_valid = 1;
      end
      2, 3: begin
        if (lr_last_valid && pct(70)) begin
          a = lr_last_addr;
          size = lr_last_size;
        end
        s = push_atomic(KIND_SC, a, size, urand64(), 4'(rand32()), 1'(rand32()), 1'(rand32()));
      end
      4, 5, 6: s = push_atomic(KIND_AMO, a, size, urand64(), 4'(urand(0, 8)), 1'(rand32()), 1'(rand32()));
      7, 8: s = push_fence(0, 1'(rand32()), 1'(rand32()), 1'(rand32()), 1'(rand32()));
      default: s = push_fence(1, 0, 0, 0, 0);
    endcase
    push_gap = 0;
    if (s >= 0 && !is_fence(s) && pml(pml_fault)) begin
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = prog[slot(s)].kind == KIND_LR ? CAUSE_LOAD_PAGE : CAUSE_STORE_PAGE;
    end
  endfunction

  function automatic void gen_random_op();
    bit st = !pct(pct_load);
    bit [1:0] size = 2'(urand(0, 3));
    int n = nbytes(size);
    longint line;
    int offset;
    bit [4:0] cause;
    bit remote = 0;
    int s;
    if (pct_atomic > 0 && pct(pct_atomic)) begin
      gen_atomic_op();
      return;
    end
    if (non_alias) line = stream_line++;
    else line = line_pool[urand(0, line_pool.size() - 1)];
    if (!st && err_pool.size() > 0 && pml(pml_error_load))
      line = err_pool[urand(0, err_pool.size() - 1)];
    else if (!st && remote_pool.size() > 0 && pct(pct_remote_load)) begin
      line = remote_pool[urand(0, remote_pool.size() - 1)];
      remote = 1;
    end
    offset = urand(0, 64 / n - 1) * n;
    if (n > 1 && pct(pct_misaligned)) offset = urand(0, 64 - n);
    if (n > 1 && pml(pml_cross)) offset = urand(64 - n + 1, 63);

    // few addresses on remote lines, so that loads of one address meet often
    if (remote) offset = 8 * urand(0, 1) + n * urand(0, 8 / n - 1);
    push_gap = pct(pct_rob_gap) ? urand(1, rob_gap_max) : 0;
    s = push_op(st, {line[PA_W-7:0], 6'(offset)}, size, 1'(rand32()), urand64());
    push_gap = 0;
    if (s < 0) return;
    if (st && pct_late_store > 0 && pct(pct_late_store)) prog[slot(s)].addr_delay += urand(4, late_store_max);
    if (page_remap.exists(line) && op_crosses(s) && pct(pct_page_remap)) prog[slot(s)].ppn2 = PPN_W'(page_remap[line]);
    if (!remote && pml(pml_fault)) begin
      case (urand(0, 2))
        0: cause = st ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
        1: cause = st ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        default: cause = st ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
      endcase
      prog[slot(s)].fault = 1;
      prog[slot(s)].cause = cause;
    end
  endfunction

  // line pool with near misses in the upper address bits
  function automatic void make_pools(int lines, int err_lines);
    longint base = longint'(urand64() & 64'h0003_ffff_ffff_ffc0) >>> 6;
    line_pool.delete();
    err_pool.delete();
    err_line.delete();
    remote_pool.delete();
    remote_version.delete();
    remote_log.delete();
    page_remap.delete();
    for (int i = 0; i < lines; i++) begin
      longint l;
      case (i % 4)
        0: l = base + i;
        1: l = (base + i - 1) ^ (longint'(1) << 49);
        2: l = (base + i - 2) ^ (longint'(1) << urand(10, 48));
        default: l = longint'(urand64() & 64'h0003_ffff_ffff_ffff);
      endcase
      line_pool.push_back(l);
    end
    for (int i = 0; i < err_lines; i++) begin
      longint l = base + 1000 + i;
      err_pool.push_back(l);
      err_line[l] = 1;
    end
  endfunction

  function automatic void presence_random();
    line_present.delete();
    foreach (line_pool[i]) line_present[line_pool[i]] = pct(pct_present);
    foreach (err_pool[i]) line_present[err_pool[i]] = pct(pct_present);
    foreach (remote_pool[i]) line_present[remote_pool[i]] = pct(pct_present);
  endfunction

  function automatic void make_remote(int lines);
    longint base = longint'(urand64() & 64'h0003_ffff_ffff_ffc0) >>> 6;
    remote_pool.delete();
    remote_version.delete();
    remote_log.delete();
    for (int i = 0; i < lines; i++) begin
      remote_pool.push_back(base + 2 * i);
      remote_version[base+2*i] = 0;
    end
  endfunction

  // the last line of a page, the first line of the next page and of the page its crossing accesses may map to
  function automatic void add_page_pair();
    longint page = longint'(urand64() & 64'h0000_00ff_ffff_fffe);
    longint other = page + 2 + 2 * longint'(urand(1, 1000));
    line_pool.push_back((page <<< 6) | 63);
    line_pool.push_back((page + 1) <<< 6);
    line_pool.push_back(other <<< 6);
    page_remap[(page<<<6)|63] = other;
  endfunction

  function automatic int in_flight();
    return disp_seq - ret_seq;
  endfunction

  function automatic string op_state(int s);
    return $sformatf("op %0d: %s rob %0d addr %h size %0d, LQ/SQ %0d, dispatched %0d, address %0d, data %0d, result %0d",
                     s, kind_name(s), prog[slot(s)].rob, prog[slot(s)].addr,
                     nbytes(prog[slot(s)].size), prog[slot(s)].idx, prog[slot(s)].t_disp, prog[slot(s)].t_addr,
                     prog[slot(s)].t_data, prog[slot(s)].t_done);
  endfunction

  function automatic bit program_idle();
    return (ret_seq == gen_seq) && (drain_q.size() == 0);
  endfunction

  // predictor index of a pc, pc[k:1] ^ pc[2k:k+1] for a table of 2**k entries
  function automatic int pc_index(bit [63:0] pc);
    int width = $clog2(MDP_ENTRIES);
    return int'(((pc >> 1) ^ (pc >> (width + 1))) & 64'(MDP_ENTRIES - 1));
  endfunction

  function automatic int marked_indices();
    int count = 0;
    foreach (index_trained[i]) count += int'(index_trained[i]);
    return count;
  endfunction

  // a 4-byte aligned pc of the given index
  function automatic bit [63:0] pc_of_index(int index);
    int width = $clog2(MDP_ENTRIES);
    return 64'h8000_0000 | (64'(index >> 1) << 2) | (64'(index & 1) << (width + 1));
  endfunction

  // Directed ops take the predictor indices in turn and pass over every index that a store-load request
  // may have trained, so a load is never predicted from an earlier round. The draw from the pool is
  // still made in push_op, which keeps the rest of the random stream of every test as it was.
  function automatic bit [63:0] next_own_pc();
    int index = own_pc_next;
    for (int i = 0; i < MDP_ENTRIES && index_trained[index]; i++) index = (index + 1) % MDP_ENTRIES;
    if (index_trained[index]) own_pc_shared++;
    own_pc_next = (index + 1) % MDP_ENTRIES;
    own_pc_count++;
    return pc_of_index(index);
  endfunction

  // routines of modules and packages are inlined at every call in the C++ model, class methods are not
  class lib;
    static function void fail(string msg);
      fail_count++;
      if (!finished) begin
        finished = 1;
        $display("TEST FAILED %s: %s", test_name, msg);
      end
      $error("%s", msg);
      $finish;
    endfunction

    static function void op_clear(int s);
      prog[slot(s)].disp = 0;
      prog[slot(s)].idx = -1;
      prog[slot(s)].t_disp = NEVER;
      prog[slot(s)].addr_sent = 0;
      prog[slot(s)].t_addr = NEVER;
      prog[slot(s)].addr_pipe = -1;
      prog[slot(s)].data_sent = 0;
      prog[slot(s)].t_data = NEVER;
      prog[slot(s)].done = 0;
      prog[slot(s)].t_done = NEVER;
      prog[slot(s)].done_pipe = -1;
      prog[slot(s)].res = 0;
      prog[slot(s)].exc = 0;
      prog[slot(s)].ecause = 0;
      prog[slot(s)].t_commit = NEVER;
      prog[slot(s)].t_drain[0] = NEVER;
      prog[slot(s)].t_drain[1] = NEVER;
      prog[slot(s)].n_parts = 0;
    endfunction

    static function int push_op(bit is_store, bit [PA_W-1:0] addr, bit [1:0] size, bit sign,
                                   bit [63:0] data);
      int s = gen_seq;
      op_t o;
      if (gen_seq - ret_seq >= RING - 16) begin
        $display("program window full at op %0d", s);
        return -1;
      end
      o.is_store = is_store;
      o.kind = is_store ? KIND_STORE : KIND_LOAD;
      o.size = size;
      o.sign = sign;
      o.addr = addr;
      o.data = data;
      o.pc = 64'h8000_0000 + 4 * longint'(urand(0, pc_pool - 1));
      if (own_pcs && !random_push) o.pc = next_own_pc();
      o.junk = 16'(rand32()) & 16'hffc0;
      o.fault = 0;
      o.cause = 0;
      o.rob = 9'((next_pos + push_gap) & 511);
      o.ppn2 = next_page(addr, size);
      o.ver_disp = -1;
      o.has_expect = 0;
      o.expect_value = 0;
      o.addr_delay = urand(addr_delay_min, addr_delay_max);
      o.data_delay = urand(data_delay_min, data_delay_max);
      o.addr_hold = 0;
      o.data_hold = 0;
      o.port = -1;
      o.epoch = prog[slot(s)].epoch + 1;
      prog[slot(s)] = o;
      op_clear(s);
      next_pos = (int'(o.rob) + 1) & 511;
      gen_seq++;
      return s;
    endfunction
  endclass

  function automatic void fail(string msg);
    lib::fail(msg);
  endfunction

  function automatic void op_clear(int s);
    lib::op_clear(s);
  endfunction

  function automatic int push_op(bit is_store, bit [PA_W-1:0] addr, bit [1:0] size, bit sign,
                                 bit [63:0] data);
    return lib::push_op(is_store, addr, size, sign, data);
  endfunction

endpackage
