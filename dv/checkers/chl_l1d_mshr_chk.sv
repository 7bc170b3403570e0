module chl_l1d_mshr_chk (
    clk,
    rst_n,
    ld0_miss_valid_c2,
    ld0_miss_line_c2,
    ms_ld0_status_c2,
    ms_ld0_tag_c2,
    ld1_miss_valid_c2,
    ld1_miss_line_c2,
    ms_ld1_status_c2,
    ms_ld1_tag_c2,
    st_acq_valid,
    st_acq_line,
    ms_st_own,
    ms_st_id,
    at_acq_valid,
    at_acq_line,
    ms_at_own,
    ms_at_id,
    acq_valid,
    acq_ready,
    acq_id,
    acq_line,
    acq_kind,
    gnt_id,
    ms_gnt_line,
    ms_gnt_kind,
    ms_gnt_waiting,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_wb_valid,
    mt_wb_line,
    ms_ev_getm,
    gack_valid,
    gack_ready,
    gack_id,
    ms_unacked,
    ms_waiting,
    ms_to_send,
    ms_sent,
    ms_filled,
    ms_error,
    ms_offered,
    ms_line,
    ms_getm
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input ld0_miss_valid_c2;
  input [LINE_W-1:0] ld0_miss_line_c2;
  input [L1_STATUS_W-1:0] ms_ld0_status_c2;
  input [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  input ld1_miss_valid_c2;
  input [LINE_W-1:0] ld1_miss_line_c2;
  input [L1_STATUS_W-1:0] ms_ld1_status_c2;
  input [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  input st_acq_valid;
  input [LINE_W-1:0] st_acq_line;
  input [OWN_W-1:0] ms_st_own;
  input [MSHR_TAG_W-1:0] ms_st_id;
  input at_acq_valid;
  input [LINE_W-1:0] at_acq_line;
  input [OWN_W-1:0] ms_at_own;
  input [MSHR_TAG_W-1:0] ms_at_id;
  input acq_valid;
  input acq_ready;
  input [MSHR_TAG_W-1:0] acq_id;
  input [LINE_W-1:0] acq_line;
  input acq_kind;
  input [MSHR_TAG_W-1:0] gnt_id;
  input [LINE_W-1:0] ms_gnt_line;
  input ms_gnt_kind;
  input ms_gnt_waiting;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  input [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  input ms_ev_getm;
  input gack_valid;
  input gack_ready;
  input [MSHR_TAG_W-1:0] gack_id;
  input [L1D_MSHRS-1:0] ms_unacked;
  input [L1D_MSHRS-1:0] ms_waiting;
  input [L1D_MSHRS-1:0] ms_to_send;
  input [L1D_MSHRS-1:0] ms_sent;
  input [L1D_MSHRS-1:0] ms_filled;
  input [L1D_MSHRS-1:0] ms_error;
  input [L1D_MSHRS-1:0] ms_offered;
  input [L1D_MSHRS*LINE_W-1:0] ms_line;
  input [L1D_MSHRS-1:0] ms_getm;

  localparam [L1D_MSHRS-1:0] NO_ENTRY = '0;

  function automatic logic [L1D_MSHRS-1:0] entry_bit(logic [MSHR_TAG_W-1:0] id);
    return int'(id) < L1D_MSHRS ? L1D_MSHRS'(1) << id : NO_ENTRY;
  endfunction

  // allocation order: cycle count and place among the requesters of the cycle
  typedef logic [63:0] stamp_t;

  logic [63:0] cycle_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_count <= '0;
    else cycle_count <= cycle_count + 1;
  end

  // fill of the last cycle
  logic last_fill_valid;
  logic [MSHR_TAG_W-1:0] last_fill_id;

  // grants whose GrantAck has not been transferred, from the ports
  logic [L1D_MSHRS-1:0] unacked;
  logic [L1D_MSHRS-1:0] ack_now;

  always_comb begin
    ack_now = (gack_valid && gack_ready) ? entry_bit(gack_id) : NO_ENTRY;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unacked <= '0;
    else unacked <= (unacked | (ms_sent & (mt_fill_valid_m2 ? entry_bit(mt_fill_id_m2) : NO_ENTRY))) & ~ack_now;
  end

  a_unacked_follows_ports :
  assert property (@(posedge clk) disable iff (!rst_n) ms_unacked == unacked);

  // an id is never acknowledged twice or before its fill
  a_gack_for_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      gack_valid && gack_ready |-> (ack_now & (unacked | (ms_sent & (mt_fill_valid_m2 ?
      entry_bit(mt_fill_id_m2) : NO_ENTRY)))) != NO_ENTRY);

  // entries as the state shows them
  logic [L1D_MSHRS-1:0] busy;
  logic [L1D_MSHRS-1:0] pending;
  logic [L1D_MSHRS-1:0] candidate;
  logic [L1D_MSHRS-1:0] wb_hold;
  logic [L1D_MSHRS-1:0] fill_now;
  logic [L1D_MSHRS-1:0] fill_last;
  logic state_legal;
  logic lines_unique;
  int candidates;

  always_comb begin
    busy = ms_waiting | ms_to_send | ms_sent | ms_filled | ms_error;
    pending = ms_waiting | ms_to_send;
    fill_now = mt_fill_valid_m2 ? entry_bit(mt_fill_id_m2) : NO_ENTRY;
    fill_last = last_fill_valid ? entry_bit(last_fill_id) : NO_ENTRY;
    candidate = (~busy | (ms_error & ~fill_last)) & ~unacked;
    candidates = $countones(candidate);
    state_legal = 1'b1;
    lines_unique = 1'b1;
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      if (!$onehot0(
              {
                ms_waiting[entry],
                ms_to_send[entry],
                ms_sent[entry],
                ms_filled[entry],
                ms_error[entry]
              }
          ))
        state_legal = 1'b0;
      wb_hold[entry] = 1'b0;
      for (int slot = 0; slot < L1D_WB_ENTRIES; slot++) begin
        if (mt_wb_valid[slot] && mt_wb_line[slot*LINE_W+:LINE_W] == ms_line[entry*LINE_W+:LINE_W])
          wb_hold[entry] = 1'b1;
      end
      for (int other = entry + 1; other < L1D_MSHRS; other++) begin
        if (busy[entry] && busy[other] &&
            ms_line[entry*LINE_W+:LINE_W] == ms_line[other*LINE_W+:LINE_W])
          lines_unique = 1'b0;
      end
    end
  end

  // entry of a line, one-hot or none
  function automatic logic [L1D_MSHRS-1:0] holder(
      logic [L1D_MSHRS-1:0] held, logic [L1D_MSHRS*LINE_W-1:0] lines, logic [LINE_W-1:0] line);
    logic [L1D_MSHRS-1:0] found = '0;
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      if (held[entry] && lines[entry*LINE_W+:LINE_W] == line) found[entry] = 1'b1;
    end
    return found;
  endfunction

  function automatic logic in_buffer(logic [L1D_WB_ENTRIES-1:0] valid,
                                     logic [L1D_WB_ENTRIES*LINE_W-1:0] lines,
                                     logic [LINE_W-1:0] line);
    for (int slot = 0; slot < L1D_WB_ENTRIES; slot++) begin
      if (valid[slot] && lines[slot*LINE_W+:LINE_W] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a new entry is a candidate not taken before it in the cycle, and is free while any free one
  // is left. An error record whose fill came in the last cycle is no candidate, because that
  // fill fell in the request cycle of the new miss
  function automatic logic fair_pick(logic [MSHR_TAG_W-1:0] id, logic [L1D_MSHRS-1:0] allowed,
                                     logic [L1D_MSHRS-1:0] held, logic [L1D_MSHRS-1:0] taken);
    logic [L1D_MSHRS-1:0] chosen = entry_bit(id);
    if ((chosen & allowed & ~taken) == NO_ENTRY) return 1'b0;
    if ((chosen & held) != NO_ENTRY && (allowed & ~held & ~taken) != NO_ENTRY) return 1'b0;
    return 1'b1;
  endfunction

  // answers of the cycle against the state
  logic [L1D_MSHRS-1:0] ld0_holder;
  logic [L1D_MSHRS-1:0] ld1_holder;
  logic [L1D_MSHRS-1:0] st_holder;
  logic [L1D_MSHRS-1:0] at_holder;
  logic ld_same;
  logic st_at_same;
  logic st_on_load;
  logic at_on_load;
  logic ld0_takes;
  logic ld1_takes;
  logic st_takes;
  logic at_takes;
  logic [L1D_MSHRS-1:0] ld0_new;
  logic [L1D_MSHRS-1:0] ld1_new;
  logic [L1D_MSHRS-1:0] st_new;
  logic [L1D_MSHRS-1:0] at_new;
  logic [L1D_MSHRS-1:0] taken_new;
  logic [L1D_MSHRS-1:0] getm_open;
  logic ld0_answer_ok;
  logic ld1_answer_ok;
  logic st_answer_ok;
  logic at_answer_ok;
  logic takes_distinct;

  always_comb begin
    ld0_holder = holder(busy, ms_line, ld0_miss_line_c2);
    ld1_holder = holder(busy, ms_line, ld1_miss_line_c2);
    st_holder = holder(busy, ms_line, st_acq_line);
    at_holder = holder(busy, ms_line, at_acq_line);
    ld_same = ld0_miss_valid_c2 && ld1_miss_valid_c2 && ld0_miss_line_c2 == ld1_miss_line_c2;
    st_at_same = st_acq_valid && at_acq_valid && st_acq_line == at_acq_line;
    st_on_load = (ld0_miss_valid_c2 && st_acq_line == ld0_miss_line_c2) ||
        (ld1_miss_valid_c2 && st_acq_line == ld1_miss_line_c2);
    at_on_load = (ld0_miss_valid_c2 && at_acq_line == ld0_miss_line_c2) ||
        (ld1_miss_valid_c2 && at_acq_line == ld1_miss_line_c2);
    getm_open = ms_getm & (ms_waiting | ms_to_send | (ms_sent & ~fill_now));

    // entries taken, as the answers name them
    ld0_takes = ld0_miss_valid_c2 && ld0_holder == NO_ENTRY && ms_ld0_status_c2 == L1_MISS;
    ld1_takes = ld1_miss_valid_c2 && ld1_holder == NO_ENTRY && !ld_same &&
        ms_ld1_status_c2 == L1_MISS;
    st_takes = st_acq_valid && st_holder == NO_ENTRY && ms_st_own == OWN_TAKEN;
    at_takes = at_acq_valid && at_holder == NO_ENTRY && !st_at_same && ms_at_own == OWN_TAKEN;
    ld0_new = ld0_takes ? entry_bit(ms_ld0_tag_c2) : NO_ENTRY;
    ld1_new = ld1_takes ? entry_bit(ms_ld1_tag_c2) : NO_ENTRY;
    st_new = st_takes ? entry_bit(ms_st_id) : NO_ENTRY;
    at_new = at_takes ? entry_bit(ms_at_id) : NO_ENTRY;
    taken_new = ld0_new | ld1_new | st_new | at_new;
    takes_distinct = $countones(taken_new) ==
        int'(ld0_takes) + int'(ld1_takes) + int'(st_takes) + int'(at_takes);

    // loads: error record, merge, allocation or nothing left
    if (ld0_holder != NO_ENTRY)
      ld0_answer_ok = (ld0_holder & ms_error) != NO_ENTRY ? ms_ld0_status_c2 == L1_ERROR :
          ms_ld0_status_c2 == L1_MISS && entry_bit(
        ms_ld0_tag_c2
      ) == ld0_holder;
    else if (candidates > 0)
      ld0_answer_ok = ms_ld0_status_c2 == L1_MISS && fair_pick(
        ms_ld0_tag_c2, candidate, busy, NO_ENTRY
      );
    else ld0_answer_ok = ms_ld0_status_c2 == L1_MISS_NO_MSHR;

    if (ld1_holder != NO_ENTRY)
      ld1_answer_ok = (ld1_holder & ms_error) != NO_ENTRY ? ms_ld1_status_c2 == L1_ERROR :
          ms_ld1_status_c2 == L1_MISS && entry_bit(
        ms_ld1_tag_c2
      ) == ld1_holder;
    else if (ld_same)
      ld1_answer_ok = ms_ld1_status_c2 == ms_ld0_status_c2 &&
          (ms_ld1_status_c2 != L1_MISS || ms_ld1_tag_c2 == ms_ld0_tag_c2);
    else if (candidates > int'(ld0_takes))
      ld1_answer_ok = ms_ld1_status_c2 == L1_MISS && fair_pick(
        ms_ld1_tag_c2, candidate, busy, ld0_new
      );
    else ld1_answer_ok = ms_ld1_status_c2 == L1_MISS_NO_MSHR;

    // ownership: error record, open getm, any other entry of the line, allocation after the loads
    if (st_holder != NO_ENTRY)
      st_answer_ok = (st_holder & ms_error) != NO_ENTRY ? ms_st_own == OWN_ERROR :
          (st_holder & getm_open) != NO_ENTRY ?
          ms_st_own == OWN_TAKEN && entry_bit(
        ms_st_id
      ) == st_holder : ms_st_own == OWN_RETRY;
    else if (st_on_load) st_answer_ok = ms_st_own == OWN_RETRY;
    else if (candidates > int'(ld0_takes) + int'(ld1_takes))
      st_answer_ok = ms_st_own == OWN_TAKEN && fair_pick(
        ms_st_id, candidate, busy, ld0_new | ld1_new
      );
    else st_answer_ok = ms_st_own == OWN_RETRY;

    if (at_holder != NO_ENTRY)
      at_answer_ok = (at_holder & ms_error) != NO_ENTRY ? ms_at_own == OWN_ERROR :
          (at_holder & getm_open) != NO_ENTRY ?
          ms_at_own == OWN_TAKEN && entry_bit(
        ms_at_id
      ) == at_holder : ms_at_own == OWN_RETRY;
    else if (at_on_load) at_answer_ok = ms_at_own == OWN_RETRY;
    else if (st_at_same)
      at_answer_ok = ms_at_own == ms_st_own && (ms_at_own != OWN_TAKEN || ms_at_id == ms_st_id);
    else if (candidates > int'(ld0_takes) + int'(ld1_takes) + int'(st_takes))
      at_answer_ok = ms_at_own == OWN_TAKEN && fair_pick(
        ms_at_id, candidate, busy, ld0_new | ld1_new | st_new
      );
    else at_answer_ok = ms_at_own == OWN_RETRY;
  end

  // allocation stamps and the oldest entry to send
  stamp_t stamp[L1D_MSHRS];
  logic [L1D_MSHRS-1:0] offer_due;
  logic [L1D_MSHRS-1:0] oldest;
  logic acq_load;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      if (ld0_new[entry]) stamp[entry] <= {cycle_count[61:0], 2'd0};
      if (ld1_new[entry]) stamp[entry] <= {cycle_count[61:0], 2'd1};
      if (st_new[entry]) stamp[entry] <= {cycle_count[61:0], 2'd2};
      if (at_new[entry]) stamp[entry] <= {cycle_count[61:0], 2'd3};
    end
  end

  always_comb begin
    acq_load = !acq_valid || acq_ready;
    offer_due = ms_to_send & ~ms_offered;
    oldest = '0;
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      oldest[entry] = offer_due[entry];
      for (int other = 0; other < L1D_MSHRS; other++) begin
        if (other != entry && offer_due[other] && stamp[other] < stamp[entry]) oldest[entry] = 1'b0;
      end
    end
  end

  // cycles an entry has waited to be offered, and whether acq_ready stayed high meanwhile
  int waited[L1D_MSHRS];
  logic [L1D_MSHRS-1:0] ready_throughout;
  logic offer_bound_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_throughout <= '1;
      for (int entry = 0; entry < L1D_MSHRS; entry++) waited[entry] <= 0;
    end else begin
      for (int entry = 0; entry < L1D_MSHRS; entry++) begin
        if (offer_due[entry]) begin
          waited[entry] <= waited[entry] + 1;
          ready_throughout[entry] <= ready_throughout[entry] && acq_ready;
        end else begin
          waited[entry] <= 0;
          ready_throughout[entry] <= 1'b1;
        end
      end
    end
  end

  // every cycle offers an older entry, so the wait ends within L1D_MSHRS - 1 cycles
  always_comb begin
    offer_bound_ok = 1'b1;
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      if (offer_due[entry] && ready_throughout[entry] && waited[entry] > L1D_MSHRS - 1)
        offer_bound_ok = 1'b0;
    end
  end

  // the acquire register against its entry
  logic acq_entry_ok;
  logic gnt_lookup_ok;
  logic [L1D_MSHRS-1:0] gnt_entry;

  always_comb begin
    acq_entry_ok = int'(acq_id) < L1D_MSHRS && ms_to_send[acq_id] &&
        acq_line == ms_line[int'(acq_id)*LINE_W+:LINE_W] && acq_kind == ms_getm[acq_id];
    gnt_entry = entry_bit(gnt_id);
    gnt_lookup_ok = ms_gnt_waiting == ((gnt_entry & ms_sent) != NO_ENTRY) &&
        (!ms_gnt_waiting || (ms_gnt_line == ms_line[int'(gnt_id)*LINE_W+:LINE_W] &&
        ms_gnt_kind == ms_getm[gnt_id]));
  end

  // answers and events of the last cycle, checked against the state that follows
  logic last_fill_err;
  logic [L1D_MSHRS-1:0] last_pending;
  logic [L1D_MSHRS-1:0] last_taken;
  logic [L1D_MSHRS-1:0] last_held_new;
  logic [L1D_MSHRS-1:0] last_filled;
  logic [L1D_MSHRS-1:0] last_oldest;
  logic last_offer_check;
  logic last_fire;
  logic [MSHR_TAG_W-1:0] last_fire_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fill_valid <= 1'b0;
      last_pending <= '0;
      last_taken <= '0;
      last_offer_check <= 1'b0;
      last_fire <= 1'b0;
    end else begin
      last_fill_valid <= mt_fill_valid_m2;
      last_pending <= pending;
      last_taken <= taken_new;
      last_offer_check <= acq_load;
      last_fire <= acq_valid && acq_ready;
    end
  end

  always_ff @(posedge clk) begin
    last_fill_id <= mt_fill_id_m2;
    last_fill_err <= mt_fill_err_m2;
    last_filled <= ms_filled;
    last_oldest <= oldest;
    last_fire_id <= acq_id;
    last_held_new <= (ld0_new & {L1D_MSHRS{in_buffer(
        mt_wb_valid, mt_wb_line, ld0_miss_line_c2
    )}}) | (ld1_new & {L1D_MSHRS{in_buffer(
        mt_wb_valid, mt_wb_line, ld1_miss_line_c2
    )}}) | (st_new & {L1D_MSHRS{in_buffer(
        mt_wb_valid, mt_wb_line, st_acq_line
    )}}) | (at_new & {L1D_MSHRS{in_buffer(
        mt_wb_valid, mt_wb_line, at_acq_line
    )}});
  end

  // a load miss names an entry of its line until the end of the cycle after
  logic ld0_miss_named;
  logic ld1_miss_named;
  logic [MSHR_TAG_W-1:0] named0_id;
  logic [MSHR_TAG_W-1:0] named1_id;
  logic [LINE_W-1:0] named0_line;
  logic [LINE_W-1:0] named1_line;
  logic named0_ok;
  logic named1_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld0_miss_named <= 1'b0;
      ld1_miss_named <= 1'b0;
    end else begin
      ld0_miss_named <= ld0_miss_valid_c2 && ms_ld0_status_c2 == L1_MISS;
      ld1_miss_named <= ld1_miss_valid_c2 && ms_ld1_status_c2 == L1_MISS;
    end
  end

  always_ff @(posedge clk) begin
    named0_id   <= ms_ld0_tag_c2;
    named1_id   <= ms_ld1_tag_c2;
    named0_line <= ld0_miss_line_c2;
    named1_line <= ld1_miss_line_c2;
  end

  // an entry that was filled in the answer cycle is free in this one, which the load allows,
  // because its fill came in the load's request cycle
  always_comb begin
    named0_ok = (entry_bit(named0_id) & last_filled) != NO_ENTRY ||
        ((entry_bit(named0_id) & busy) != NO_ENTRY &&
         ms_line[int'(named0_id)*LINE_W+:LINE_W] == named0_line);
    named1_ok = (entry_bit(named1_id) & last_filled) != NO_ENTRY ||
        ((entry_bit(named1_id) & busy) != NO_ENTRY &&
         ms_line[int'(named1_id)*LINE_W+:LINE_W] == named1_line);
  end

  // ownership taken names an entry of the line with getm after the cycle
  logic st_taken_last;
  logic at_taken_last;
  logic [MSHR_TAG_W-1:0] st_taken_id;
  logic [MSHR_TAG_W-1:0] at_taken_id;
  logic [LINE_W-1:0] st_taken_line;
  logic [LINE_W-1:0] at_taken_line;
  logic st_taken_ok;
  logic at_taken_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_taken_last <= 1'b0;
      at_taken_last <= 1'b0;
    end else begin
      st_taken_last <= st_acq_valid && ms_st_own == OWN_TAKEN;
      at_taken_last <= at_acq_valid && ms_at_own == OWN_TAKEN;
    end
  end

  always_ff @(posedge clk) begin
    st_taken_id   <= ms_st_id;
    at_taken_id   <= ms_at_id;
    st_taken_line <= st_acq_line;
    at_taken_line <= at_acq_line;
  end

  always_comb begin
    st_taken_ok = (entry_bit(st_taken_id) & busy & ms_getm & ~ms_filled & ~ms_error) != NO_ENTRY &&
        ms_line[int'(st_taken_id)*LINE_W+:LINE_W] == st_taken_line;
    at_taken_ok = (entry_bit(at_taken_id) & busy & ms_getm & ~ms_filled & ~ms_error) != NO_ENTRY &&
        ms_line[int'(at_taken_id)*LINE_W+:LINE_W] == at_taken_line;
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !acq_valid && !ms_ev_getm)
  else $error("chl_l1d_mshr: acq_valid or a getm event high in reset");

  // entries
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) state_legal)
  else $error("chl_l1d_mshr: an entry is in two states");

  a_lines_unique :
  assert property (@(posedge clk) disable iff (!rst_n) lines_unique)
  else $error("chl_l1d_mshr: two entries hold one line");

  a_new_from_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~last_pending) == last_taken)
  else
    $error(
        "chl_l1d_mshr: entries %b started a request, the answers took %b",
        pending & ~last_pending,
        last_taken
    );

  a_new_waits_for_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_waiting & last_taken) == last_held_new)
  else $error("chl_l1d_mshr: a new entry waits for a writeback that does not hold its line");

  a_takes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) takes_distinct)
  else $error("chl_l1d_mshr: two requests of one cycle took one entry");

  a_offered_is_register :
  assert property (@(posedge clk) disable iff (!rst_n) ms_offered == (acq_valid ? entry_bit(
      acq_id
  ) : NO_ENTRY))
  else
    $error("chl_l1d_mshr: offered entries %b, acquire register holds id %0d", ms_offered, acq_id);

  // fills
  a_fill_for_sent :
  assert property (@(posedge clk) disable iff (!rst_n) mt_fill_valid_m2 |-> (entry_bit(
      mt_fill_id_m2
  ) & ms_sent) != NO_ENTRY)
  else
    $error(
        "chl_l1d_mshr: illegal use, fill for mshr %0d, which is not waiting for a grant",
        mt_fill_id_m2
    );

  a_fill_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) last_fill_valid |-> (entry_bit(
      last_fill_id
  ) & (last_fill_err ? ms_error : ms_filled)) != NO_ENTRY)
  else
    $error("chl_l1d_mshr: mshr %0d is not filled or an error record after its fill", last_fill_id);

  genvar position;
  generate
    for (position = 0; position < L1D_MSHRS; position = position + 1) begin : g_entry
      a_sent_until_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
          ms_sent[position] && !fill_now[position] |=> ms_sent[position])
      else $error("chl_l1d_mshr: mshr %0d left sent without a fill", position);

      a_filled_frees :
      assert property (@(posedge clk) disable iff (!rst_n) ms_filled[position] |=> !busy[position])
      else $error("chl_l1d_mshr: mshr %0d still held in the second cycle after its fill", position);

      a_waiting_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          ms_waiting[position] |=> (ms_waiting[position] == $past(
          wb_hold[position]
      )) && (ms_to_send[position] == !$past(
          wb_hold[position]
      )))
      else $error("chl_l1d_mshr: mshr %0d does not follow the writeback buffer", position);

      a_to_send_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          ms_to_send[position] && !(ms_offered[position] && acq_ready) |=> ms_to_send[position])
      else $error("chl_l1d_mshr: mshr %0d left to send without its acquire", position);

      a_entry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy[position] && !ms_filled[position] && !taken_new[position] |=>
          busy[position] && $stable(
          ms_line[position*LINE_W+:LINE_W]
      ) && $stable(
          ms_getm[position]
      ))
      else $error("chl_l1d_mshr: mshr %0d freed or changed while in use", position);
    end
  endgenerate

  // acquire channel
  a_acq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_id
  ) && $stable(
      acq_line
  ) && $stable(
      acq_kind
  ))
  else $error("chl_l1d_mshr: acquire withdrawn or changed before it was taken");

  a_acq_entry :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid |-> acq_entry_ok)
  else
    $error(
        "chl_l1d_mshr: acquire id %0d line %h does not match an entry to send", acq_id, acq_line
    );

  a_acq_sent :
  assert property (@(posedge clk) disable iff (!rst_n) last_fire |-> (entry_bit(
      last_fire_id
  ) & ms_sent) != NO_ENTRY)
  else $error("chl_l1d_mshr: mshr %0d not sent after its acquire", last_fire_id);

  a_acq_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_offer_check |-> (last_oldest == NO_ENTRY ? !acq_valid :
      acq_valid && (entry_bit(
      acq_id
  ) & last_oldest) != NO_ENTRY))
  else $error("chl_l1d_mshr: acquire register not loaded with the oldest entry to send");

  a_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) offer_bound_ok)
  else $error("chl_l1d_mshr: an entry to send waited %0d cycles with acq_ready high", L1D_MSHRS);

  a_getm_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_ev_getm == (acq_valid && acq_ready && acq_kind == ACQ_GETM))
  else $error("chl_l1d_mshr: getm event differs from the getm handshakes");

  // answers
  a_ld0_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ld0_miss_valid_c2 |-> ld0_answer_ok)
  else
    $error(
        "chl_l1d_mshr: pipe 0 miss of %h answered %0d tag %0d",
        ld0_miss_line_c2,
        ms_ld0_status_c2,
        ms_ld0_tag_c2
    );

  a_ld1_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ld1_miss_valid_c2 |-> ld1_answer_ok)
  else
    $error(
        "chl_l1d_mshr: pipe 1 miss of %h answered %0d tag %0d",
        ld1_miss_line_c2,
        ms_ld1_status_c2,
        ms_ld1_tag_c2
    );

  a_ld0_miss_named :
  assert property (@(posedge clk) disable iff (!rst_n) ld0_miss_named |-> named0_ok)
  else $error("chl_l1d_mshr: pipe 0 miss named mshr %0d, which does not hold its line", named0_id);

  a_ld1_miss_named :
  assert property (@(posedge clk) disable iff (!rst_n) ld1_miss_named |-> named1_ok)
  else $error("chl_l1d_mshr: pipe 1 miss named mshr %0d, which does not hold its line", named1_id);

  a_st_answer :
  assert property (@(posedge clk) disable iff (!rst_n) st_acq_valid |-> st_answer_ok)
  else
    $error(
        "chl_l1d_mshr: store lane line %h answered %0d id %0d", st_acq_line, ms_st_own, ms_st_id
    );

  a_at_answer :
  assert property (@(posedge clk) disable iff (!rst_n) at_acq_valid |-> at_answer_ok)
  else $error("chl_l1d_mshr: atomic line %h answered %0d id %0d", at_acq_line, ms_at_own, ms_at_id);

  a_st_taken_kept :
  assert property (@(posedge clk) disable iff (!rst_n) st_taken_last |-> st_taken_ok)
  else
    $error(
        "chl_l1d_mshr: store lanes took mshr %0d, which holds no getm of their line", st_taken_id
    );

  a_at_taken_kept :
  assert property (@(posedge clk) disable iff (!rst_n) at_taken_last |-> at_taken_ok)
  else $error("chl_l1d_mshr: atomic took mshr %0d, which holds no getm of its line", at_taken_id);

  // a taken answer for an entry whose fill has gone by would wait forever
  a_st_taken_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_acq_valid && ms_st_own == OWN_TAKEN |->
      !(mt_fill_valid_m2 && mt_fill_id_m2 == ms_st_id) &&
      !(last_fill_valid && last_fill_id == ms_st_id))
  else $error("chl_l1d_mshr: store lanes took mshr %0d, which has filled", ms_st_id);

  a_at_taken_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_acq_valid && ms_at_own == OWN_TAKEN |->
      !(mt_fill_valid_m2 && mt_fill_id_m2 == ms_at_id) &&
      !(last_fill_valid && last_fill_id == ms_at_id))
  else $error("chl_l1d_mshr: atomic took mshr %0d, which has filled", ms_at_id);

  // grant lookup
  a_gnt_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_lookup_ok)
  else $error("chl_l1d_mshr: grant lookup of mshr %0d differs from the entry", gnt_id);

  // cases worth seeing
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      ld0_miss_valid_c2 && ld0_holder != NO_ENTRY && ms_ld0_status_c2 == L1_MISS);

  c_merge_filled :
  cover property (@(posedge clk) disable iff (!rst_n)
      ld0_miss_valid_c2 && (ld0_holder & ms_filled) != NO_ENTRY);

  c_two_allocations :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_takes && ld1_takes);

  c_shared_line :
  cover property (@(posedge clk) disable iff (!rst_n) ld_same && ld0_takes);

  c_no_mshr :
  cover property (@(posedge clk) disable iff (!rst_n)
      ld0_miss_valid_c2 && ms_ld0_status_c2 == L1_MISS_NO_MSHR);

  c_error_reused :
  cover property (@(posedge clk) disable iff (!rst_n) (taken_new & ms_error) != NO_ENTRY);

  c_own_allocated :
  cover property (@(posedge clk) disable iff (!rst_n) st_takes || at_takes);

  c_own_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
      at_acq_valid && at_holder != NO_ENTRY && ms_at_own == OWN_TAKEN);

  c_own_retry_gets :
  cover property (@(posedge clk) disable iff (!rst_n)
      st_acq_valid && (st_holder & ~ms_getm) != NO_ENTRY);

  c_held_by_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) ms_waiting != NO_ENTRY);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) last_fire && acq_valid && acq_ready);

  c_fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) mt_fill_valid_m2 && mt_fill_err_m2);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) busy == '1);

endmodule

bind chl_l1d_mshr chl_l1d_mshr_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_mshr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ld0_miss_valid_c2(ld0_miss_valid_c2),
    .ld0_miss_line_c2(ld0_miss_line_c2),
    .ms_ld0_status_c2(ms_ld0_status_c2),
    .ms_ld0_tag_c2(ms_ld0_tag_c2),
    .ld1_miss_valid_c2(ld1_miss_valid_c2),
    .ld1_miss_line_c2(ld1_miss_line_c2),
    .ms_ld1_status_c2(ms_ld1_status_c2),
    .ms_ld1_tag_c2(ms_ld1_tag_c2),
    .st_acq_valid(st_acq_valid),
    .st_acq_line(st_acq_line),
    .ms_st_own(ms_st_own),
    .ms_st_id(ms_st_id),
    .at_acq_valid(at_acq_valid),
    .at_acq_line(at_acq_line),
    .ms_at_own(ms_at_own),
    .ms_at_id(ms_at_id),
    .acq_valid(acq_valid),
    .acq_ready(acq_ready),
    .acq_id(acq_id),
    .acq_line(acq_line),
    .acq_kind(acq_kind),
    .gnt_id(gnt_id),
    .ms_gnt_line(ms_gnt_line),
    .ms_gnt_kind(ms_gnt_kind),
    .ms_gnt_waiting(ms_gnt_waiting),
    .mt_fill_valid_m2(mt_fill_valid_m2),
    .mt_fill_id_m2(mt_fill_id_m2),
    .mt_fill_err_m2(mt_fill_err_m2),
    .mt_wb_valid(mt_wb_valid),
    .mt_wb_line(mt_wb_line),
    .ms_ev_getm(ms_ev_getm),
    .gack_valid(gack_valid),
    .gack_ready(gack_ready),
    .gack_id(gack_id),
    .ms_unacked(ms_unacked),
    .ms_waiting(ms_waiting),
    .ms_to_send(ms_to_send),
    .ms_sent(ms_sent),
    .ms_filled(ms_filled),
    .ms_error(ms_error),
    .ms_offered(ms_offered),
    .ms_line(ms_line),
    .ms_getm(ms_getm)
);
