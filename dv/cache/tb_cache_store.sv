module tb_cache_store
  import tb_cache_pkg::*;
(
    input clk,
    input rst_n,
    output logic l1st0_valid,
    input l1st0_ready,
    output logic [DW_W-1:0] l1st0_addr,
    output logic [DATA_W-1:0] l1st0_data,
    output logic [DW_BYTES-1:0] l1st0_mask,
    output logic l1st1_valid,
    input l1st1_ready,
    output logic [DW_W-1:0] l1st1_addr,
    output logic [DATA_W-1:0] l1st1_data,
    output logic [DW_BYTES-1:0] l1st1_mask
);

  typedef struct {
    bit [DW_W-1:0] dw;
    bit [63:0] data;
    bit [7:0] mask;
    int visible;
    int born;
    bit on;
  } entry_t;

  entry_t lane_q[$];
  bit shown[2];
  bit hold = 0;
  int transfers;
  int two_lane;
  int first_transfer = -1;
  int last_transfer = -1;

  // transfer cycles kept for the directed tests
  typedef struct {
    int cyc;
    bit [DW_W-1:0] dw;
    bit written;
  } xfer_t;
  xfer_t xfer_log[$];
  bit logging = 0;

  function automatic void push(bit [DW_W-1:0] dw, bit [63:0] data, bit [7:0] mask, int delay = 0);
    lane_q.push_back('{dw, data, mask, cyc + delay, cyc, 1'b0});
    lanes_empty = 0;
  endfunction

  function automatic bit idle();
    return lane_q.size() == 0;
  endfunction

  function automatic int oldest();
    return lane_q.size() > 0 ? cyc - lane_q[0].born : 0;
  endfunction

  function automatic void reset_state();
    lane_q.delete();
    lanes_empty = 1;
    shown[0] = 0;
    shown[1] = 0;
  endfunction

  // a transfer writes the global value only while the home lists the cache as the owner
  function automatic void transfer(entry_t e, int lane);
    longint line = longint'(e.dw >> DW_IN_LINE_W);
    bit written = 0;
    foreach (ma_log[i]) begin
      if ((ma_log[i].cyc == cyc - 1 || ma_log[i].cyc == cyc - 2) && ma_log[i].set == set_of(line))
        fail($sformatf("lane %0d transferred to set %0d in M%0d of a grant or snoop of that set", lane, set_of(line),
                       cyc - ma_log[i].cyc - 1));
      if (ma_log[i].cyc == cyc - 3 && ma_log[i].fill)
        fail($sformatf("lane %0d transferred in the fill cycle of a grant", lane));
    end
    if (owner_of(line) == OWN_CACHE) begin
      for (int i = 0; i < 8; i++) if (e.mask[i]) global_put_byte(longint'({e.dw, 3'b000}) + i, e.data[8*i+:8]);
      events[EV_STORE]++;
      written = 1;
    end else if (err_line(line)) begin
      drops++;
      drops_since_clear++;
      if (first_drop_line < 0) first_drop_line = line;
      if (drop_due == NEVER) drop_due = cyc + 3;
    end else
      fail($sformatf("lane %0d transferred doubleword %h while the home does not list the cache as owner of line %h",
                     lane, e.dw, line));
    if (logging) xfer_log.push_back('{cyc, e.dw, written});
    if (trace) $display("[%0d] lane %0d %h data %h mask %h%s", cyc, lane, e.dw, e.data, e.mask, written ? "" : " dropped");
    transfers++;
    st_stores++;
    if (first_transfer < 0) first_transfer = cyc;
    last_transfer = cyc;
  endfunction

  function automatic void random_store();
    longint line = pick_line();
    bit [DW_W-1:0] dw = {line[LINE_W-1:0], 3'(urand(0, 7))};
    bit [7:0] mask = 8'(rand32());
    if (pct(40)) mask = 8'hff;
    if (mask == 0) mask = 8'h01;
    push(dw, urand64(), mask, urand(0, lane_delay_max));
    if (pct(40)) push(dw + 1, urand64(), 8'hff, urand(0, lane_delay_max));
  endfunction

  task automatic at_rise();
    bit take0 = l1st0_valid && l1st0_ready;
    bit take1 = l1st1_valid && l1st1_ready;
    rng_stream = RNG_STORE;
    if (take1 && !take0) fail("lane 1 transferred without lane 0");
    if (take0) transfer(lane_q[0], 0);
    if (take1) transfer(lane_q[1], 1);
    if (take1) two_lane++;
    if (take0) void'(lane_q.pop_front());
    if (take1) void'(lane_q.pop_front());
    if (gen_stores && !stores_blocked && pct(pct_store_gen) && lane_q.size() < 8) random_store();
    lanes_empty = lane_q.size() == 0;
    rng_stream = RNG_TEST;
  endtask

  // payloads stay on their lanes until taken, lane 1 only beside lane 0
  task automatic at_fall();
    rng_stream = RNG_STORE;
    shown[0] = live && lane_q.size() > 0 && (lane_q[0].on || (!hold && lane_q[0].visible <= cyc));
    shown[1] = shown[0] && lane_q.size() > 1 && (lane_q[1].on || (!hold && lane_q[1].visible <= cyc));
    if (shown[0]) lane_q[0].on = 1;
    if (shown[1]) lane_q[1].on = 1;
    l1st0_valid = shown[0];
    l1st1_valid = shown[1];
    {l1st0_addr, l1st0_data, l1st0_mask} = {DW_W'(urand64()), urand64(), 8'(rand32())};
    {l1st1_addr, l1st1_data, l1st1_mask} = {DW_W'(urand64()), urand64(), 8'(rand32())};
    if (shown[0]) {l1st0_addr, l1st0_data, l1st0_mask} = {lane_q[0].dw, lane_q[0].data, lane_q[0].mask};
    if (shown[1]) {l1st1_addr, l1st1_data, l1st1_mask} = {lane_q[1].dw, lane_q[1].data, lane_q[1].mask};
    rng_stream = RNG_TEST;
  endtask

endmodule
