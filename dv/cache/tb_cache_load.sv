module tb_cache_load
  import tb_cache_pkg::*;
#(
    parameter int PORT = 0
) (
    input clk,
    input rst_n,
    output logic req_valid,
    input req_ready,
    output logic [PA_W-1:0] req_addr,
    output logic [SIZE_W-1:0] req_size,
    input rsp_valid,
    input [L1_STATUS_W-1:0] rsp_status,
    input [MSHR_TAG_W-1:0] rsp_tag,
    input [DATA_W-1:0] rsp_data,
    input l1fill_valid,
    input [MSHR_TAG_W-1:0] l1fill_tag
);

  localparam int WAIT_NONE = 0;
  localparam int WAIT_TAG = 1;
  localparam int WAIT_ANY = 2;

  typedef struct {
    bit [PA_W-1:0] addr;
    bit [1:0] size;
    int ready_at;
    int wait_kind;
    int wait_tag;
    int born;
    int tries;
  } load_t;

  typedef struct {
    load_t ld;
    int cyc;
    bit must_hit;
    bit may_err;
    bit [63:0] want;
    bit [7:0] in_line;
    bit [7:0] amb;
    int atom;
  } flight_t;

  typedef struct {
    int cyc;
    bit [PA_W-1:0] addr;
    bit [1:0] size;
  } sched_t;

  load_t pend[$];
  flight_t flight[$];
  sched_t sched[$];
  bit presented;
  load_t cur;
  int last_fill_tag[TAGS];
  int last_fill_any;
  int done;
  int errors;
  bit hold = 0;
  bit have_data;
  bit [63:0] last_data;
  int rng;

  initial rng = PORT == 0 ? RNG_LOAD0 : RNG_LOAD1;

  function automatic load_t new_load(bit [PA_W-1:0] addr, bit [1:0] size);
    load_t l;
    l.addr = addr;
    l.size = size;
    l.ready_at = 0;
    l.wait_kind = WAIT_NONE;
    l.wait_tag = 0;
    l.born = cyc;
    l.tries = 0;
    return l;
  endfunction

  // test interface
  function automatic void push(bit [PA_W-1:0] addr, bit [1:0] size);
    pend.push_back(new_load(addr, size));
  endfunction

  function automatic void push_at(int when, bit [PA_W-1:0] addr, bit [1:0] size);
    sched.push_back('{when, addr, size});
  endfunction

  function automatic bit idle();
    return pend.size() == 0 && flight.size() == 0 && sched.size() == 0 && !presented;
  endfunction

  function automatic int oldest();
    int age = 0;
    foreach (pend[i]) if (cyc - pend[i].born > age) age = cyc - pend[i].born;
    return age;
  endfunction

  function automatic string describe();
    string s = "";
    foreach (pend[i])
      s = {s, $sformatf(" [%h size %0d wait %0d tag %0d since %0d]", pend[i].addr, pend[i].size, pend[i].wait_kind,
                        pend[i].wait_tag, pend[i].born)};
    return s;
  endfunction

  function automatic void reset_state();
    pend.delete();
    flight.delete();
    sched.delete();
    presented = 0;
    have_data = 0;
    for (int t = 0; t < TAGS; t++) last_fill_tag[t] = -10;
    last_fill_any = -10;
  endfunction

  function automatic void wake(int tag);
    foreach (pend[i])
      if ((pend[i].wait_kind == WAIT_TAG && pend[i].wait_tag == tag) || pend[i].wait_kind == WAIT_ANY) begin
        pend[i].wait_kind = WAIT_NONE;
        pend[i].ready_at = cyc + 1 + urand(0, retry_max);
      end
  endfunction

  // expected bytes are taken from the global value of the request cycle
  function automatic void accept(load_t l);
    flight_t f;
    longint line = longint'(l.addr >> LINE_OFF_W);
    f.ld = l;
    f.cyc = cyc;
    f.must_hit = held(line);
    f.may_err = err_line(line);
    f.want = 0;
    f.in_line = 0;
    f.amb = 0;
    f.atom = -1;
    if (fill_set_now == set_of(line))
      fail($sformatf("port %0d load %h accepted in the fill cycle of a grant of its set", PORT, l.addr));
    for (int i = 0; i < nbytes(l.size); i++) begin
      longint a = longint'(l.addr) + i;
      if ((a >>> LINE_OFF_W) != line) continue;
      f.in_line[i] = 1;
      f.want[8*i+:8] = global_byte(a);
      if (atom_active && atom_writes && cyc > atom_t_req && a >= longint'(atom_addr) &&
          a < longint'(atom_addr) + nbytes(atom_size)) begin
        f.amb[i] = 1;
        f.atom = atom_seq;
      end
    end
    flight.push_back(f);
    st_loads++;
  endfunction

  function automatic void respond(flight_t f);
    longint line = longint'(f.ld.addr >> LINE_OFF_W);
    load_t l = f.ld;
    bit [63:0] previous = last_data;
    bit kept = have_data;
    if (ld_logging) ld_log.push_back('{PORT, f.cyc, f.ld.addr, rsp_status, int'(rsp_tag)});
    if (trace && rsp_status != L1_HIT)
      $display("[%0d] port %0d load %h of cycle %0d: status %0d tag %0d", cyc, PORT, f.ld.addr, f.cyc, rsp_status, rsp_tag);
    have_data = 1;
    last_data = rsp_data;
    if (rsp_status != L1_HIT && kept && rsp_data != previous)
      fail($sformatf("port %0d miss response data %h, not kept from the previous response (%h)", PORT, rsp_data,
                     previous));
    if (rsp_status == L1_HIT) begin
      if (rsp_tag != 0) fail($sformatf("port %0d hit with tag %0d", PORT, rsp_tag));
      events[EV_HIT]++;
      st_hits++;
      if (!f.must_hit)
        fail($sformatf("port %0d load %h accepted in cycle %0d hit, but line %h was not filled since its last notice",
                       PORT, l.addr, f.cyc, line));
      for (int i = 0; i < 8; i++) begin
        if (!f.in_line[i]) begin
          if (rsp_data[8*i+:8] != 0)
            fail($sformatf("port %0d load %h size %0d: byte %0d outside the access is %h, not 0", PORT, l.addr, l.size,
                           i, rsp_data[8*i+:8]));
        end else if (!f.amb[i] && rsp_data[8*i+:8] != f.want[8*i+:8])
          fail($sformatf("port %0d load %h size %0d accepted in cycle %0d returned %h, expected %h (byte %0d)", PORT,
                         l.addr, l.size, f.cyc, rsp_data, f.want, i));
      end
      if (f.amb != 0) begin
        defer_t d = '{PORT, f.cyc, l.addr, f.want, f.in_line, f.amb, f.atom, rsp_data};
        if (atom_res.exists(f.atom)) check_ambiguous(d);
        else deferred.push_back(d);
      end
      done++;
      return;
    end
    events[EV_MISS]++;
    if (f.must_hit)
      fail($sformatf("port %0d load %h accepted in cycle %0d got status %0d, but line %h is held since its fill", PORT,
                     l.addr, f.cyc, rsp_status, line));
    case (rsp_status)
      L1_MISS: begin
        st_misses++;
        if (int'(rsp_tag) >= L1D_MSHRS) fail($sformatf("port %0d miss with tag %0d, past the MSHRs", PORT, rsp_tag));
        note_miss(PORT, f.cyc, int'(rsp_tag), line);
        l.tries++;
        if (last_fill_tag[rsp_tag] >= f.cyc) l.ready_at = cyc + 1 + urand(0, retry_max);
        else begin
          l.wait_kind = WAIT_TAG;
          l.wait_tag = int'(rsp_tag);
        end
        pend.push_back(l);
      end
      L1_MISS_NO_MSHR: begin
        l.tries++;
        if (last_fill_any >= f.cyc) l.ready_at = cyc + 1 + urand(0, retry_max);
        else l.wait_kind = WAIT_ANY;
        pend.push_back(l);
      end
      default: begin
        if (!f.may_err)
          fail($sformatf("port %0d load %h accepted in cycle %0d got an error, but line %h had no error grant", PORT,
                         l.addr, f.cyc, line));
        errors++;
        done++;
      end
    endcase
  endfunction

  function automatic load_t random_load();
    longint line = pick_line();
    bit [1:0] size = 2'(urand(0, 3));
    int offset = urand(0, 63);
    if (pct(70)) offset = offset & ~(nbytes(size) - 1);
    return new_load({line[LINE_W-1:0], 6'(offset)}, size);
  endfunction

  task automatic at_rise();
    rng_stream = rng;
    if (l1fill_valid) begin
      last_fill_tag[l1fill_tag] = cyc;
      last_fill_any = cyc;
      wake(int'(l1fill_tag));
    end
    if (presented) begin
      if (req_ready) accept(cur);
      else begin
        events[EV_REFUSED]++;
        st_refused++;
        cur.ready_at = cyc + 1 + urand(0, retry_max);
        pend.push_back(cur);
      end
      presented = 0;
    end
    if (flight.size() > 0 && flight[0].cyc == cyc - 2) begin
      if (!rsp_valid)
        fail($sformatf("port %0d: no response two cycles after the request of cycle %0d", PORT, flight[0].cyc));
      respond(flight.pop_front());
    end else if (rsp_valid) fail($sformatf("port %0d: response without a request two cycles before", PORT));
    rng_stream = RNG_TEST;
  endtask

  task automatic at_fall();
    int pick = -1;
    rng_stream = rng;
    presented = 0;
    if (live && !hold) begin
      if (sched.size() > 0 && sched[0].cyc <= cyc) begin
        sched_t s = sched.pop_front();
        cur = new_load(s.addr, s.size);
        presented = 1;
      end else begin
        foreach (pend[i])
          if (pend[i].wait_kind == WAIT_NONE && pend[i].ready_at <= cyc) begin
            pick = i;
            break;
          end
        if (pick >= 0) begin
          cur = pend[pick];
          pend.delete(pick);
          presented = 1;
        end else if (gen_loads && pool.size() > 0 && !pct(pct_load_idle)) begin
          cur = random_load();
          presented = 1;
        end
      end
    end
    req_valid = presented;
    if (presented) begin
      req_addr = cur.addr;
      req_size = cur.size;
    end else begin
      req_addr = {rand32(), rand32()};
      req_size = 2'(rand32());
    end
    rng_stream = RNG_TEST;
  endtask

endmodule
