module tb_cache_atomic
  import tb_cache_pkg::*;
(
    input clk,
    input rst_n,
    output logic l1at_req_valid,
    input l1at_req_ready,
    output logic [ATOM_KIND_W-1:0] l1at_req_kind,
    output logic [AMO_FN_W-1:0] l1at_req_fn,
    output logic [PA_W-1:0] l1at_req_addr,
    output logic [SIZE_W-1:0] l1at_req_size,
    output logic [DATA_W-1:0] l1at_req_data,
    input l1at_rsp_valid,
    input [DATA_W-1:0] l1at_rsp_data,
    input l1at_rsp_err,
    input l1at_rsp_sc_fail
);

  typedef struct {
    bit [1:0] kind;
    bit [3:0] fn;
    bit [PA_W-1:0] addr;
    bit [1:0] size;
    bit [63:0] data;
    int born;
  } req_t;

  typedef struct {
    int t_req;
    int t_rsp;
    bit [1:0] kind;
    bit [PA_W-1:0] addr;
    bit err;
    bit sc_fail;
    bit [63:0] data;
  } result_t;

  localparam int RESV_NONE = 0;
  localparam int RESV_VALID = 1;
  localparam int RESV_MAYBE = 2;

  req_t at_q[$];
  result_t results[$];
  bit busy;
  bit shown;
  req_t cur;
  int t_req;
  int last_rsp = -10;
  int resv_state;
  longint resv_line;
  int resv_from;
  bit sc_must_succeed_seen;

  // requests shown beside lane payloads, which the LSQ never does because an atomic finds the store buffer empty
  bit beside_lanes = 0;

  function automatic void push(bit [1:0] kind, bit [3:0] fn, bit [PA_W-1:0] addr, bit [1:0] size, bit [63:0] data);
    at_q.push_back('{kind, kind == ATOM_AMO ? fn : 4'd0, addr, size, kind == ATOM_LR ? 64'd0 : data, cyc});
    stores_blocked = 1;
  endfunction

  function automatic bit idle();
    return at_q.size() == 0 && !busy && !shown;
  endfunction

  function automatic int oldest();
    if (busy) return cyc - t_req;
    return at_q.size() > 0 ? cyc - at_q[0].born : 0;
  endfunction

  function automatic void reset_state();
    at_q.delete();
    busy = 0;
    shown = 0;
    last_rsp = -10;
    resv_state = RESV_NONE;
    stores_blocked = 0;
  endfunction

  function automatic void random_atomic();
    longint line = pick_line();
    bit [1:0] size = 2'(urand(SIZE_WORD, SIZE_DOUBLE));
    bit [PA_W-1:0] addr = {line[LINE_W-1:0], 6'(urand(0, 63))};
    int pick = urand(0, 99);
    addr = addr & ~PA_W'(nbytes(size) - 1);
    if (pick < 30) push(ATOM_LR, 0, addr, size, 0);
    else if (pick < 60) begin
      if (resv_state != RESV_NONE && pct(70)) addr = {resv_line[LINE_W-1:0], addr[5:0]};
      push(ATOM_SC, 0, addr, size, urand64());
    end else push(ATOM_AMO, 4'(urand(0, 8)), addr, size, urand64());
  endfunction

  function automatic void write_bytes(bit [PA_W-1:0] addr, int n, bit [63:0] value, ref atom_res_t r);
    for (int k = 0; k < n; k++) begin
      global_put_byte(longint'(addr) + k, value[8*k+:8]);
      r.mask[int'(addr[2:0])+k] = 1;
      r.new_bytes[8*(int'(addr[2:0])+k)+:8] = value[8*k+:8];
    end
  endfunction

  function automatic void respond();
    longint line = longint'(cur.addr >> LINE_OFF_W);
    int n = nbytes(cur.size);
    bit [63:0] old = 0;
    bit [63:0] want;
    atom_res_t r;
    r.addr = cur.addr;
    r.mask = 0;
    r.new_bytes = 0;
    for (int k = 0; k < n; k++) old[8*k+:8] = global_byte(longint'(cur.addr) + k);
    want = extend(old, cur.size, 1);
    if (l1at_rsp_err) begin
      if (!err_line(line))
        fail($sformatf("atomic kind %0d at %h answered with an error, but line %h had no error grant", cur.kind,
                       cur.addr, line));
      if (cur.kind == ATOM_SC) resv_state = RESV_NONE;
      else if (cur.kind == ATOM_LR && resv_state == RESV_VALID) resv_state = RESV_MAYBE;
    end else
      case (cur.kind)
        ATOM_LR: begin
          if (l1at_rsp_data != want)
            fail($sformatf("LR at %h size %0d returned %h, expected %h", cur.addr, cur.size, l1at_rsp_data, want));
          resv_state = last_clear(line) >= t_req ? RESV_MAYBE : RESV_VALID;
          resv_line = line;
          resv_from = t_req;
        end
        ATOM_SC: begin
          bit must_fail = 0;
          bit must_succeed = 0;
          int last = last_clear(line);
          if (resv_state == RESV_NONE || resv_line != line) must_fail = 1;
          else if (resv_state == RESV_VALID) begin
            if (last < resv_from) must_succeed = 1;
            else if (last < t_req) must_fail = 1;
          end
          if (must_fail && !l1at_rsp_sc_fail)
            fail($sformatf("SC at %h succeeded without a reservation on its line", cur.addr));
          if (must_succeed && l1at_rsp_sc_fail)
            fail($sformatf("SC at %h failed, but the reservation of the LR in cycle %0d stands", cur.addr, resv_from));
          if (must_succeed) sc_must_succeed_seen = 1;
          if (!l1at_rsp_sc_fail) begin
            if (owner_of(line) != OWN_CACHE)
              fail($sformatf("SC at %h wrote line %h, which the home does not list as owned by the cache", cur.addr,
                             line));
            write_bytes(cur.addr, n, cur.data, r);
          end else st_sc_fail++;
          resv_state = RESV_NONE;
        end
        default: begin
          if (l1at_rsp_data != want)
            fail($sformatf("AMO fn %0d at %h size %0d returned %h, expected %h", cur.fn, cur.addr, cur.size,
                           l1at_rsp_data, want));
          if (owner_of(line) != OWN_CACHE)
            fail($sformatf("AMO at %h wrote line %h, which the home does not list as owned by the cache", cur.addr, line));
          write_bytes(cur.addr, n, amo_result(cur.fn, old, cur.data, cur.size), r);
        end
      endcase
    results.push_back('{t_req, cyc, cur.kind, cur.addr, l1at_rsp_err, l1at_rsp_sc_fail, l1at_rsp_data});
    if (trace)
      $display("[%0d] atomic kind %0d fn %0d %h size %0d operand %h: data %h err %0d sc_fail %0d, writes %h at mask %h", cyc,
               cur.kind, cur.fn, cur.addr, cur.size, cur.data, l1at_rsp_data, l1at_rsp_err, l1at_rsp_sc_fail, r.new_bytes,
               r.mask);
    atom_res[atom_seq] = r;
    for (int i = deferred.size() - 1; i >= 0; i--)
      if (deferred[i].atom == atom_seq) begin
        check_ambiguous(deferred[i]);
        deferred.delete(i);
      end
    st_atomics++;
  endfunction

  task automatic at_rise();
    rng_stream = RNG_ATOMIC;
    if (l1at_rsp_valid) begin
      if (!busy) fail("atomic response with no request outstanding");
      else begin
        int earliest = l1at_rsp_err ? t_req + 1 : (cur.kind == ATOM_SC && l1at_rsp_sc_fail) ? t_req + 4 : t_req + 6;
        if (cyc < earliest)
          fail($sformatf("atomic kind %0d of cycle %0d answered in %0d, before A+%0d", cur.kind, t_req, cyc,
                         earliest - t_req));
        if ((l1at_rsp_err || cur.kind == ATOM_SC) && l1at_rsp_data != 0)
          fail($sformatf("atomic kind %0d answered with data %h, not 0", cur.kind, l1at_rsp_data));
        respond();
        busy = 0;
        atom_active = 0;
        last_rsp = cyc;
      end
    end
    if (shown && l1at_req_ready) begin
      cur = at_q.pop_front();
      shown = 0;
      busy = 1;
      t_req = cyc;
      atom_seq++;
      atom_active = 1;
      atom_writes = cur.kind != ATOM_LR;
      atom_t_req = cyc;
      atom_addr = cur.addr;
      atom_size = cur.size;
    end
    if (gen_atomics && at_q.size() == 0 && !busy && pml(pml_atomic_gen)) random_atomic();
    stores_blocked = at_q.size() > 0 || busy || shown;
    rng_stream = RNG_TEST;
  endtask

  // one request at a time, raised no earlier than two cycles after the last response and only with the lanes empty
  task automatic at_fall();
    rng_stream = RNG_ATOMIC;
    if (!live) shown = 0;
    else if (!shown && !busy && at_q.size() > 0 && cyc >= last_rsp + 2 && (lanes_empty || beside_lanes)) shown = 1;
    l1at_req_valid = shown;
    if (shown) begin
      l1at_req_kind = at_q[0].kind;
      l1at_req_fn = at_q[0].fn;
      l1at_req_addr = at_q[0].addr;
      l1at_req_size = at_q[0].size;
      l1at_req_data = at_q[0].data;
    end else begin
      l1at_req_kind = 2'(rand32());
      l1at_req_fn = 4'(rand32());
      l1at_req_addr = {rand32(), rand32()};
      l1at_req_size = 2'(rand32());
      l1at_req_data = urand64();
    end
    rng_stream = RNG_TEST;
  endtask

endmodule
