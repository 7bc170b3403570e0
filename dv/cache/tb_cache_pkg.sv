package tb_cache_pkg;

`ifdef CHL_L1D_SMALL
  localparam int L1D_SETS = 4;
  localparam int L1D_WAYS = 2;
  localparam int L1D_MSHRS = 4;
  localparam int L1D_WB_ENTRIES = 1;
`else
  localparam int L1D_SETS = 64;
  localparam int L1D_WAYS = 8;
  localparam int L1D_MSHRS = 16;
  localparam int L1D_WB_ENTRIES = 2;
`endif

`include "chl_l1d_defs.vh"

  localparam int NEVER = 32'h3fff_ffff;
  localparam int TAGS = 16;

  typedef bit [LINE_DATA_W-1:0] line_t;

  // directory owner
  localparam int OWN_NONE = 0;
  localparam int OWN_CACHE = 1;
  localparam int OWN_OTHER = 2;

  // run control
  string test_name = "smoke";
  int unsigned seed = 1;
  bit finished = 0;
  int cyc = 0;
  bit live = 0;
  int budget = 200000;
  int reset_count = 0;
  bit trace = 0;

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
  // Every model draws from its own stream, selected while its edge task runs, so the numbers do not
  // depend on the order in which a simulator runs the processes of one time step.
  localparam int RNG_TEST = 0;
  localparam int RNG_LOAD0 = 1;
  localparam int RNG_LOAD1 = 2;
  localparam int RNG_STORE = 3;
  localparam int RNG_ATOMIC = 4;
  localparam int RNG_HOME = 5;
  localparam int RNG_STREAMS = 6;

  int rng_stream = RNG_TEST;
  bit [63:0] rng_state[RNG_STREAMS];
  bit [63:0] salt;

  function automatic void rng_seed(int unsigned value);
    for (int i = 0; i < RNG_STREAMS; i++) rng_state[i] = mix64({32'(i + 17), value});
    salt = mix64({32'hc0de, value});
  endfunction

  function automatic bit [31:0] rand32();
    rng_state[rng_stream] = rng_state[rng_stream] + 64'h9e37_79b9_7f4a_7c15;
    return 32'(mix64(rng_state[rng_stream]) >> 32);
  endfunction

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

  // line addresses
  function automatic int set_of(longint line);
    return int'(line % L1D_SETS);
  endfunction

  function automatic longint make_line(int set, longint tag);
    return (tag * L1D_SETS + set) & ((longint'(1) << LINE_W) - 1);
  endfunction

  function automatic int nbytes(bit [1:0] size);
    return 1 << size;
  endfunction

  // generation knobs
  bit gen_loads = 0;
  bit gen_stores = 0;
  bit gen_atomics = 0;
  bit gen_harts = 0;
  int pct_load_idle = 20;
  int pct_store_gen = 30;
  int pml_atomic_gen = 20;
  int pml_hart = 20;
  int pct_hart_write = 60;
  int retry_max = 3;
  int lane_delay_max = 2;
  longint pool[$];
  int pool_hot = 0;

  function automatic longint pick_line();
    if (pool.size() == 0) return 0;
    if (pool_hot > 0 && pct(60)) return pool[urand(0, pool_hot - 1)];
    return pool[urand(0, pool.size() - 1)];
  endfunction

  // reference image: the global value of every line and the home memory
  line_t gmem[longint];
  line_t hmem[longint];
  int version[longint];

  function automatic line_t fresh_line(longint line, int ver);
    line_t v;
    for (int w = 0; w < 8; w++) v[64*w+:64] = mix64(salt ^ (64'(line) * 64'd1000003) ^ (64'(ver) << 52) ^ 64'(w));
    return v;
  endfunction

  function automatic void touch_line(longint line);
    if (!gmem.exists(line)) begin
      gmem[line] = fresh_line(line, 0);
      hmem[line] = gmem[line];
      version[line] = 0;
    end
  endfunction

  function automatic bit [7:0] global_byte(longint addr);
    longint line = addr >>> LINE_OFF_W;
    touch_line(line);
    return gmem[line][8*int'(addr & 63)+:8];
  endfunction

  function automatic void global_put_byte(longint addr, bit [7:0] value);
    longint line = addr >>> LINE_OFF_W;
    touch_line(line);
    gmem[line][8*int'(addr & 63)+:8] = value;
  endfunction

  // directory
  int dir_owner[longint];
  bit dir_cache_sharer[longint];
  bit dir_other_sharer[longint];

  function automatic int owner_of(longint line);
    return dir_owner.exists(line) ? dir_owner[line] : OWN_NONE;
  endfunction

  function automatic bit cache_sharer(longint line);
    return dir_cache_sharer.exists(line) ? dir_cache_sharer[line] : 1'b0;
  endfunction

  function automatic bit other_sharer(longint line);
    return dir_other_sharer.exists(line) ? dir_other_sharer[line] : 1'b0;
  endfunction

  // the cache as the LSQ sees it: held from the cycle after a fill until its coherence notice
  bit present[longint];
  bit err_hist[longint];
  int clear_cyc[longint];

  function automatic bit held(longint line);
    return present.exists(line) ? present[line] : 1'b0;
  endfunction

  function automatic bit err_line(longint line);
    return err_hist.exists(line) ? err_hist[line] : 1'b0;
  endfunction

  function automatic int last_clear(longint line);
    return clear_cyc.exists(line) ? clear_cyc[line] : -1;
  endfunction

  // fills by tag and the misses still waiting for theirs
  typedef struct {
    int cyc;
    longint line;
  } fill_rec_t;
  fill_rec_t fill_hist[TAGS][$];

  typedef struct {
    int cyc;
    int tag;
    longint line;
    int port;
  } miss_rec_t;
  miss_rec_t miss_pend[$];
  int fill_set_now = -1;

  // grants and snoops by the cycle they entered the maintenance pipeline (MA)
  typedef struct {
    int cyc;
    int set;
    bit fill;
  } ma_rec_t;
  ma_rec_t ma_log[$];

  // load results kept for the directed tests
  typedef struct {
    int port;
    int cyc;
    bit [PA_W-1:0] addr;
    bit [1:0] status;
    int tag;
  } ld_log_t;
  ld_log_t ld_log[$];
  bit ld_logging = 0;

  // the atomic in flight, for the loads that overlap it
  bit stores_blocked = 0;
  bit lanes_empty = 1;
  bit atom_active = 0;
  bit atom_writes = 0;
  int atom_seq = 0;
  int atom_t_req;
  bit [PA_W-1:0] atom_addr;
  bit [1:0] atom_size;

  typedef struct {
    bit [PA_W-1:0] addr;
    bit [7:0] mask;
    bit [63:0] new_bytes;
  } atom_res_t;
  atom_res_t atom_res[int];

  // loads whose bytes overlap an atomic that had not answered yet
  typedef struct {
    int port;
    int cyc;
    bit [PA_W-1:0] addr;
    bit [63:0] want;
    bit [7:0] in_line;
    bit [7:0] amb;
    int atom;
    bit [63:0] got;
  } defer_t;
  defer_t deferred[$];

  // store drops on error lines
  int drops = 0;
  int drops_since_clear = 0;
  int drop_due = NEVER;
  longint first_drop_line = -1;

  // event counts of the register block, as the ports show them
  typedef enum int {
    EV_HIT,
    EV_MISS,
    EV_REFUSED,
    EV_STORE,
    EV_GETM,
    EV_FILL,
    EV_WB,
    EV_SNOOP,
    EV_SNOOP_DIRTY,
    EV_COUNT
  } event_t;
  longint events[EV_COUNT];

  // statistics
  int st_loads;
  int st_hits;
  int st_misses;
  int st_refused;
  int st_stores;
  int st_atomics;
  int st_sc_fail;
  int st_grants;
  int st_err_grants;
  int st_snoops;
  int st_wbs;
  int st_stale;
  int st_notices;
  int st_hart_ops;

  // routines of modules and packages are inlined at every call in the C++ model, class methods are not
  class lib;
    static function void fail(string msg);
      if (!finished) begin
        finished = 1;
        $display("TEST FAILED %s: %s", test_name, msg);
      end
      $error("[%0d] %s", cyc, msg);
      $finish;
    endfunction

    static function bit [63:0] extend(bit [63:0] value, bit [1:0] size, bit sign);
      int bits = 8 << size;
      bit [63:0] mask = bits == 64 ? '1 : (64'd1 << bits) - 1;
      bit negative = value[bits-1];
      return (value & mask) | ((sign && negative) ? ~mask : '0);
    endfunction

    static function bit [63:0] amo_result(bit [3:0] fn, bit [63:0] old, bit [63:0] operand, bit [1:0] size);
      bit [63:0] a = extend(old, size, 1);
      bit [63:0] b = extend(operand, size, 1);
      bit [63:0] ua = extend(old, size, 0);
      bit [63:0] ub = extend(operand, size, 0);
      bit [63:0] r;
      case (fn)
        AMO_SWAP: r = operand;
        AMO_ADD: r = old + operand;
        AMO_XOR: r = old ^ operand;
        AMO_AND: r = old & operand;
        AMO_OR: r = old | operand;
        AMO_MIN: r = $signed(a) < $signed(b) ? old : operand;
        AMO_MAX: r = $signed(a) > $signed(b) ? old : operand;
        AMO_MINU: r = ua < ub ? old : operand;
        default: r = ua > ub ? old : operand;
      endcase
      return extend(r, size, 0);
    endfunction

    static function void reset_reference();
      // the cache loses its dirty lines, so the global value falls back to the home memory
      foreach (dir_owner[line])
        if (dir_owner[line] == OWN_CACHE) begin
          gmem[line] = hmem[line];
          dir_owner[line] = OWN_NONE;
        end
      dir_cache_sharer.delete();
      present.delete();
      err_hist.delete();
      for (int t = 0; t < TAGS; t++) fill_hist[t].delete();
      miss_pend.delete();
      deferred.delete();
      ma_log.delete();
      atom_active = 0;
      drops_since_clear = 0;
      drop_due = NEVER;
      first_drop_line = -1;
      for (int e = 0; e < EV_COUNT; e++) events[e] = 0;
    endfunction
  endclass

  function automatic void fail(string msg);
    lib::fail(msg);
  endfunction

  function automatic bit [63:0] extend(bit [63:0] value, bit [1:0] size, bit sign);
    return lib::extend(value, size, sign);
  endfunction

  function automatic bit [63:0] amo_result(bit [3:0] fn, bit [63:0] old, bit [63:0] operand, bit [1:0] size);
    return lib::amo_result(fn, old, operand, size);
  endfunction

  // a miss with tag T is settled by the first fill of T in its request cycle or later
  function automatic void note_miss(int port, int req_cyc, int tag, longint line);
    for (int i = 0; i < fill_hist[tag].size(); i++)
      if (fill_hist[tag][i].cyc >= req_cyc) begin
        if (fill_hist[tag][i].line != line)
          fail($sformatf("port %0d miss of line %h in cycle %0d has tag %0d, whose next fill (cycle %0d) is line %h",
                         port, line, req_cyc, tag, fill_hist[tag][i].cyc, fill_hist[tag][i].line));
        return;
      end
    miss_pend.push_back('{req_cyc, tag, line, port});
  endfunction

  function automatic void settle_misses(int tag, int fill_cyc, longint line);
    for (int i = miss_pend.size() - 1; i >= 0; i--)
      if (miss_pend[i].tag == tag && miss_pend[i].cyc <= fill_cyc) begin
        if (miss_pend[i].line != line)
          fail($sformatf("port %0d miss of line %h in cycle %0d has tag %0d, whose next fill (cycle %0d) is line %h",
                         miss_pend[i].port, miss_pend[i].line, miss_pend[i].cyc, tag, fill_cyc, line));
        miss_pend.delete(i);
      end
  endfunction

  // the bytes of a load that overlap an atomic may show the value before or after it, never a mix
  function automatic void check_ambiguous(defer_t d);
    atom_res_t r = atom_res[d.atom];
    bit old_ok = 1;
    bit new_ok = 1;
    for (int i = 0; i < 8; i++) begin
      longint a = longint'(d.addr) + i;
      int k;
      if (!d.amb[i]) continue;
      k = int'(a - longint'({r.addr[PA_W-1:3], 3'b000}));
      if (d.got[8*i+:8] != d.want[8*i+:8]) old_ok = 0;
      if (k < 0 || k > 7 || !r.mask[k]) begin
        if (d.got[8*i+:8] != d.want[8*i+:8]) new_ok = 0;
      end else if (d.got[8*i+:8] != r.new_bytes[8*k+:8]) new_ok = 0;
    end
    if (!old_ok && !new_ok)
      fail($sformatf("port %0d load %h in cycle %0d returned %h, neither the value %h before the atomic at %h nor after it",
                     d.port, d.addr, d.cyc, d.got, d.want, r.addr));
  endfunction

endpackage
