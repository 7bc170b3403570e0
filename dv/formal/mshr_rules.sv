module mshr_rules (
    clk,
    ld0_miss_valid_c2,
    ld0_miss_line_c2,
    ld1_miss_valid_c2,
    ld1_miss_line_c2,
    st_acq_valid,
    st_acq_line,
    at_acq_valid,
    at_acq_line,
    acq_ready,
    gnt_id,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_wb_valid,
    mt_wb_line
);
  parameter L1D_SETS = 4;
  parameter L1D_WAYS = 2;
  parameter L1D_MSHRS = 4;
  parameter L1D_WB_ENTRIES = 1;

  `include "chl_l1d_defs.vh"

  input clk;
  input ld0_miss_valid_c2;
  input [LINE_W-1:0] ld0_miss_line_c2;
  input ld1_miss_valid_c2;
  input [LINE_W-1:0] ld1_miss_line_c2;
  input st_acq_valid;
  input [LINE_W-1:0] st_acq_line;
  input at_acq_valid;
  input [LINE_W-1:0] at_acq_line;
  input acq_ready;
  input [MSHR_TAG_W-1:0] gnt_id;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  input [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;

  localparam ENTRIES = L1D_MSHRS;
  localparam COUNT_W = 3;

  // reference entry states
  localparam STATE_REF_W = 3;
  localparam [STATE_REF_W-1:0] REF_FREE = 3'd0;
  localparam [STATE_REF_W-1:0] REF_WAITING = 3'd1;
  localparam [STATE_REF_W-1:0] REF_TO_SEND = 3'd2;
  localparam [STATE_REF_W-1:0] REF_SENT = 3'd3;
  localparam [STATE_REF_W-1:0] REF_FILLED = 3'd4;
  localparam [STATE_REF_W-1:0] REF_ERROR = 3'd5;

  wire [L1_STATUS_W-1:0] ms_ld0_status_c2;
  wire [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  wire [L1_STATUS_W-1:0] ms_ld1_status_c2;
  wire [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  wire [OWN_W-1:0] ms_st_own;
  wire [MSHR_TAG_W-1:0] ms_st_id;
  wire [OWN_W-1:0] ms_at_own;
  wire [MSHR_TAG_W-1:0] ms_at_id;
  wire acq_valid;
  wire [MSHR_TAG_W-1:0] acq_id;
  wire [LINE_W-1:0] acq_line;
  wire acq_kind;
  wire [LINE_W-1:0] ms_gnt_line;
  wire ms_gnt_kind;
  wire ms_gnt_waiting;
  wire ms_ev_getm;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_l1d_mshr #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) dut (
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
      // every GrantAck is taken in the cycle of its fill here, so no id waits for one. A later
      // GrantAck only keeps the id from being taken again, which the cache testbench covers.
      .gack_valid(mt_fill_valid_m2),
      .gack_ready(1'b1),
      .gack_id(mt_fill_id_m2),
      .ms_ev_getm(ms_ev_getm)
  );

  // reference entries, written from the rules and the port events
  reg [ENTRIES*STATE_REF_W-1:0] ref_state;
  reg [ENTRIES*LINE_W-1:0] ref_line;
  reg [ENTRIES-1:0] ref_getm;
  reg [ENTRIES*ENTRIES-1:0] ref_older;
  reg ref_acq_valid;
  reg [MSHR_TAG_W-1:0] ref_acq_id;
  reg ref_fill_last;
  reg [MSHR_TAG_W-1:0] ref_fill_last_id;

  function automatic [STATE_REF_W-1:0] state_of;
    input [ENTRIES*STATE_REF_W-1:0] states;
    input integer position;
    begin
      state_of = states[position*STATE_REF_W+:STATE_REF_W];
    end
  endfunction

  function automatic in_buffer;
    input [LINE_W-1:0] line;
    integer slot;
    begin
      in_buffer = 1'b0;
      for (slot = 0; slot < L1D_WB_ENTRIES; slot = slot + 1) begin
        if (mt_wb_valid[slot] && mt_wb_line[slot*LINE_W+:LINE_W] == line) in_buffer = 1'b1;
      end
    end
  endfunction

  // entry that holds a line: found flag and index
  function automatic [MSHR_TAG_W:0] holder_of;
    input [LINE_W-1:0] line;
    integer position;
    begin
      holder_of = {1'b0, {MSHR_TAG_W{1'b0}}};
      for (position = 0; position < ENTRIES; position = position + 1) begin
        if (state_of(ref_state, position) != REF_FREE && ref_line[position*LINE_W+:LINE_W] == line)
          holder_of = {1'b1, position[MSHR_TAG_W-1:0]};
      end
    end
  endfunction

  // first entry that a new miss may take: the lowest free one, else the lowest error record that
  // was not made by the fill of the last cycle
  function automatic [MSHR_TAG_W:0] first_candidate;
    input [ENTRIES-1:0] taken;
    integer position;
    reg found;
    begin
      first_candidate = {1'b0, {MSHR_TAG_W{1'b0}}};
      found = 1'b0;
      for (position = 0; position < ENTRIES; position = position + 1) begin
        if (!found && !taken[position] && state_of(ref_state, position) == REF_FREE) begin
          found = 1'b1;
          first_candidate = {1'b1, position[MSHR_TAG_W-1:0]};
        end
      end
      for (position = 0; position < ENTRIES; position = position + 1) begin
        if (!found && !taken[position] && state_of(
                ref_state, position
            ) == REF_ERROR &&
                !(ref_fill_last && ref_fill_last_id == position[MSHR_TAG_W-1:0])) begin
          found = 1'b1;
          first_candidate = {1'b1, position[MSHR_TAG_W-1:0]};
        end
      end
    end
  endfunction

  function automatic [ENTRIES-1:0] entry_bit;
    input [MSHR_TAG_W-1:0] id;
    integer position;
    begin
      for (position = 0; position < ENTRIES; position = position + 1) begin
        entry_bit[position] = id == position[MSHR_TAG_W-1:0];
      end
    end
  endfunction

  // expected answers
  reg ld0_found;
  reg [MSHR_TAG_W-1:0] ld0_holder;
  reg ld1_found;
  reg [MSHR_TAG_W-1:0] ld1_holder;
  reg st_found;
  reg [MSHR_TAG_W-1:0] st_holder;
  reg at_found;
  reg [MSHR_TAG_W-1:0] at_holder;
  reg [MSHR_TAG_W:0] pick;
  reg [L1_STATUS_W-1:0] exp_ld0_status;
  reg [MSHR_TAG_W-1:0] exp_ld0_tag;
  reg [L1_STATUS_W-1:0] exp_ld1_status;
  reg [MSHR_TAG_W-1:0] exp_ld1_tag;
  reg [OWN_W-1:0] exp_st_own;
  reg [MSHR_TAG_W-1:0] exp_st_id;
  reg [OWN_W-1:0] exp_at_own;
  reg [MSHR_TAG_W-1:0] exp_at_id;
  reg ld0_takes;
  reg ld1_takes;
  reg st_takes;
  reg at_takes;
  reg [ENTRIES-1:0] taken;
  reg [ENTRIES-1:0] fill_now;
  reg [ENTRIES-1:0] taken_new;

  always @(*) begin
    fill_now = mt_fill_valid_m2 ? entry_bit(mt_fill_id_m2) : {ENTRIES{1'b0}};
    {ld0_found, ld0_holder} = holder_of(ld0_miss_line_c2);
    {ld1_found, ld1_holder} = holder_of(ld1_miss_line_c2);
    {st_found, st_holder} = holder_of(st_acq_line);
    {at_found, at_holder} = holder_of(at_acq_line);
    taken = {ENTRIES{1'b0}};

    // pipe 0
    ld0_takes = 1'b0;
    exp_ld0_tag = ld0_holder;
    if (ld0_found) begin
      exp_ld0_status = state_of(ref_state, ld0_holder) == REF_ERROR ? L1_ERROR : L1_MISS;
    end else begin
      pick = first_candidate(taken);
      exp_ld0_status = pick[MSHR_TAG_W] ? L1_MISS : L1_MISS_NO_MSHR;
      exp_ld0_tag = pick[MSHR_TAG_W-1:0];
      ld0_takes = ld0_miss_valid_c2 && pick[MSHR_TAG_W];
      if (ld0_takes) taken = taken | entry_bit(exp_ld0_tag);
    end

    // pipe 1, which shares pipe 0's answer on one line
    ld1_takes   = 1'b0;
    exp_ld1_tag = ld1_holder;
    if (ld1_found) begin
      exp_ld1_status = state_of(ref_state, ld1_holder) == REF_ERROR ? L1_ERROR : L1_MISS;
    end else if (ld0_miss_valid_c2 && ld0_miss_line_c2 == ld1_miss_line_c2) begin
      exp_ld1_status = exp_ld0_status;
      exp_ld1_tag = exp_ld0_tag;
    end else begin
      pick = first_candidate(taken);
      exp_ld1_status = pick[MSHR_TAG_W] ? L1_MISS : L1_MISS_NO_MSHR;
      exp_ld1_tag = pick[MSHR_TAG_W-1:0];
      ld1_takes = ld1_miss_valid_c2 && pick[MSHR_TAG_W];
      if (ld1_takes) taken = taken | entry_bit(exp_ld1_tag);
    end

    // store lanes, after the loads
    st_takes  = 1'b0;
    exp_st_id = st_holder;
    if (st_found) begin
      if (state_of(ref_state, st_holder) == REF_ERROR) exp_st_own = OWN_ERROR;
      else if (ref_getm[st_holder] && (state_of(
              ref_state, st_holder
          ) == REF_WAITING || state_of(
              ref_state, st_holder
          ) == REF_TO_SEND || (state_of(
              ref_state, st_holder
          ) == REF_SENT && !fill_now[st_holder])))
        exp_st_own = OWN_TAKEN;
      else exp_st_own = OWN_RETRY;
    end else if ((ld0_miss_valid_c2 && st_acq_line == ld0_miss_line_c2) ||
                 (ld1_miss_valid_c2 && st_acq_line == ld1_miss_line_c2)) begin
      exp_st_own = OWN_RETRY;
    end else begin
      pick = first_candidate(taken);
      exp_st_own = pick[MSHR_TAG_W] ? OWN_TAKEN : OWN_RETRY;
      exp_st_id = pick[MSHR_TAG_W-1:0];
      st_takes = st_acq_valid && pick[MSHR_TAG_W];
      if (st_takes) taken = taken | entry_bit(exp_st_id);
    end

    // atomic unit, which shares the store lanes' answer on one line
    at_takes  = 1'b0;
    exp_at_id = at_holder;
    if (at_found) begin
      if (state_of(ref_state, at_holder) == REF_ERROR) exp_at_own = OWN_ERROR;
      else if (ref_getm[at_holder] && (state_of(
              ref_state, at_holder
          ) == REF_WAITING || state_of(
              ref_state, at_holder
          ) == REF_TO_SEND || (state_of(
              ref_state, at_holder
          ) == REF_SENT && !fill_now[at_holder])))
        exp_at_own = OWN_TAKEN;
      else exp_at_own = OWN_RETRY;
    end else if ((ld0_miss_valid_c2 && at_acq_line == ld0_miss_line_c2) ||
                 (ld1_miss_valid_c2 && at_acq_line == ld1_miss_line_c2)) begin
      exp_at_own = OWN_RETRY;
    end else if (st_acq_valid && at_acq_line == st_acq_line) begin
      exp_at_own = exp_st_own;
      exp_at_id  = exp_st_id;
    end else begin
      pick = first_candidate(taken);
      exp_at_own = pick[MSHR_TAG_W] ? OWN_TAKEN : OWN_RETRY;
      exp_at_id = pick[MSHR_TAG_W-1:0];
      at_takes = at_acq_valid && pick[MSHR_TAG_W];
      if (at_takes) taken = taken | entry_bit(exp_at_id);
    end
    taken_new = taken;
  end

  // reference next state
  reg [ENTRIES*STATE_REF_W-1:0] next_state;
  reg [ENTRIES*LINE_W-1:0] next_line;
  reg [ENTRIES-1:0] next_getm;
  reg [ENTRIES*ENTRIES-1:0] next_older;
  reg next_acq_valid;
  reg [MSHR_TAG_W-1:0] next_acq_id;
  reg [ENTRIES-1:0] offered;
  reg [ENTRIES-1:0] due;
  reg [ENTRIES-1:0] oldest_due;
  reg acq_load;

  task automatic allocate;
    input [MSHR_TAG_W-1:0] id;
    input [LINE_W-1:0] line;
    input getm;
    integer position;
    begin
      next_state[id*STATE_REF_W+:STATE_REF_W] = in_buffer(line) ? REF_WAITING : REF_TO_SEND;
      next_line[id*LINE_W+:LINE_W] = line;
      next_getm[id] = getm;
      for (position = 0; position < ENTRIES; position = position + 1) begin
        if (position != id) begin
          next_older[position*ENTRIES+id] = 1'b1;
          next_older[id*ENTRIES+position] = 1'b0;
        end
      end
    end
  endtask

  always @(*) begin
    offered  = ref_acq_valid ? entry_bit(ref_acq_id) : {ENTRIES{1'b0}};
    acq_load = !ref_acq_valid || acq_ready;
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      due[entry] = state_of(ref_state, entry) == REF_TO_SEND && !offered[entry];
    end
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      oldest_due[entry] = due[entry];
      for (int other = 0; other < ENTRIES; other = other + 1) begin
        if (other != entry && due[other] && ref_older[other*ENTRIES+entry])
          oldest_due[entry] = 1'b0;
      end
    end

    next_state = ref_state;
    next_line  = ref_line;
    next_getm  = ref_getm;
    next_older = ref_older;
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      case (state_of(
          ref_state, entry
      ))
        REF_WAITING: begin
          if (!in_buffer(ref_line[entry*LINE_W+:LINE_W]))
            next_state[entry*STATE_REF_W+:STATE_REF_W] = REF_TO_SEND;
        end
        REF_TO_SEND: begin
          if (offered[entry] && acq_ready) next_state[entry*STATE_REF_W+:STATE_REF_W] = REF_SENT;
        end
        REF_SENT: begin
          if (fill_now[entry])
            next_state[entry*STATE_REF_W+:STATE_REF_W] = mt_fill_err_m2 ? REF_ERROR : REF_FILLED;
        end
        REF_FILLED: next_state[entry*STATE_REF_W+:STATE_REF_W] = REF_FREE;
        default: ;
      endcase
    end
    if (ld0_takes) allocate(exp_ld0_tag, ld0_miss_line_c2, ACQ_GETS);
    if (ld1_takes) allocate(exp_ld1_tag, ld1_miss_line_c2, ACQ_GETS);
    if (st_takes) allocate(exp_st_id, st_acq_line, ACQ_GETM);
    if (at_takes) allocate(exp_at_id, at_acq_line, ACQ_GETM);

    next_acq_valid = ref_acq_valid;
    next_acq_id = ref_acq_id;
    if (acq_load) begin
      next_acq_valid = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (oldest_due[entry]) begin
          next_acq_valid = 1'b1;
          next_acq_id = entry[MSHR_TAG_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (init) begin
      ref_state <= {ENTRIES * STATE_REF_W{1'b0}};
      ref_older <= {ENTRIES * ENTRIES{1'b0}};
      ref_acq_valid <= 1'b0;
      ref_fill_last <= 1'b0;
    end else begin
      ref_state <= next_state;
      ref_line <= next_line;
      ref_getm <= next_getm;
      ref_older <= next_older;
      ref_acq_valid <= next_acq_valid;
      ref_acq_id <= next_acq_id;
      ref_fill_last <= mt_fill_valid_m2;
      ref_fill_last_id <= mt_fill_id_m2;
    end
  end

  // the l2 grants only an mshr that sent an acquire and has no grant yet
  always @(*) begin
    if (!init && mt_fill_valid_m2) begin
      assume (int'(mt_fill_id_m2) < ENTRIES);
      assume (state_of(ref_state, mt_fill_id_m2) == REF_SENT);
    end
  end

  // acquires and fills of each entry since it was taken
  reg [ENTRIES*2-1:0] acquires;
  reg [ENTRIES*2-1:0] fills;

  always @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (init || taken_new[entry]) begin
        acquires[entry*2+:2] <= 2'd0;
        fills[entry*2+:2] <= 2'd0;
      end else begin
        if (acq_valid && acq_ready && acq_id == entry[MSHR_TAG_W-1:0] && acquires[entry*2+:2] != 2'd3)
          acquires[entry*2+:2] <= acquires[entry*2+:2] + 2'd1;
        if (fill_now[entry] && fills[entry*2+:2] != 2'd3)
          fills[entry*2+:2] <= fills[entry*2+:2] + 2'd1;
      end
    end
  end

  // cycles an entry has waited to be offered, and whether acq_ready stayed high meanwhile
  reg [ENTRIES*COUNT_W-1:0] waited;
  reg [ENTRIES-1:0] ready_throughout;

  always @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (init || !due[entry]) begin
        waited[entry*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        ready_throughout[entry] <= 1'b1;
      end else begin
        if (waited[entry*COUNT_W+:COUNT_W] != {COUNT_W{1'b1}})
          waited[entry*COUNT_W+:COUNT_W] <= waited[entry*COUNT_W+:COUNT_W] + 1'b1;
        ready_throughout[entry] <= ready_throughout[entry] && acq_ready;
      end
    end
  end

  // a load miss that takes an entry outside the writeback buffer, with nothing older to send and
  // acq_ready high in the next cycle, is on acq_ two cycles later
  reg fresh_valid;
  reg [MSHR_TAG_W-1:0] fresh_id;
  reg fresh_due;
  reg [MSHR_TAG_W-1:0] fresh_due_id;

  always @(posedge clk) begin
    if (init) begin
      fresh_valid <= 1'b0;
      fresh_due   <= 1'b0;
    end else begin
      fresh_valid <= ld0_takes && !in_buffer(ld0_miss_line_c2);
      fresh_id <= exp_ld0_tag;
      fresh_due <= fresh_valid && acq_load && (oldest_due & entry_bit(fresh_id)) != {ENTRIES{1'b0}};
      fresh_due_id <= fresh_id;
    end
  end

  // the unit against the reference
  always @(*) begin
    if (!init) begin
      for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
        assert (dut.ms_waiting[entry] == (state_of(ref_state, entry) == REF_WAITING));
        assert (dut.ms_to_send[entry] == (state_of(ref_state, entry) == REF_TO_SEND));
        assert (dut.ms_sent[entry] == (state_of(ref_state, entry) == REF_SENT));
        assert (dut.ms_filled[entry] == (state_of(ref_state, entry) == REF_FILLED));
        assert (dut.ms_error[entry] == (state_of(ref_state, entry) == REF_ERROR));
        assert (!dut.ms_unacked[entry]);
        assert (state_of(ref_state, entry) <= REF_ERROR);
        assert (dut.ms_error_new[entry] == (state_of(
            ref_state, entry
        ) == REF_ERROR && ref_fill_last && ref_fill_last_id == entry[MSHR_TAG_W-1:0]));
        if (state_of(ref_state, entry) != REF_FREE) begin
          assert (dut.ms_line[entry*LINE_W+:LINE_W] == ref_line[entry*LINE_W+:LINE_W]);
          assert (dut.ms_getm[entry] == ref_getm[entry]);
        end
        assert (!ref_older[entry*ENTRIES+entry]);
        for (int other = 0; other < ENTRIES; other = other + 1) begin
          if (other != entry && state_of(
                  ref_state, entry
              ) != REF_FREE && state_of(
                  ref_state, other
              ) != REF_FREE) begin
            assert (dut.ms_older[entry*ENTRIES+other] == ref_older[entry*ENTRIES+other]);

            // one order among the held entries
            assert (ref_older[entry*ENTRIES+other] != ref_older[other*ENTRIES+entry]);
            for (int third = 0; third < ENTRIES; third = third + 1) begin
              if (third != entry && third != other && state_of(
                      ref_state, third
                  ) != REF_FREE && ref_older[entry*ENTRIES+other] && ref_older[other*ENTRIES+third])
                assert (ref_older[entry*ENTRIES+third]);
            end

            // lines unique
            assert (ref_line[entry*LINE_W+:LINE_W] != ref_line[other*LINE_W+:LINE_W]);
          end
        end

        // one acquire for each entry taken, and one fill before it is freed
        case (state_of(
            ref_state, entry
        ))
          REF_WAITING, REF_TO_SEND:
          assert (acquires[entry*2+:2] == 2'd0 && fills[entry*2+:2] == 2'd0);
          REF_SENT: assert (acquires[entry*2+:2] == 2'd1 && fills[entry*2+:2] == 2'd0);
          REF_FILLED, REF_ERROR: assert (acquires[entry*2+:2] == 2'd1 && fills[entry*2+:2] == 2'd1);
          default: ;
        endcase

        // an entry to send is offered within ENTRIES - 1 cycles while acq_ready stays high,
        // because every cycle offers an older one
        if (due[entry] && ready_throughout[entry]) begin
          automatic logic [COUNT_W:0] older_due = {(COUNT_W + 1) {1'b0}};
          for (int other = 0; other < ENTRIES; other = other + 1) begin
            if (other != entry && ref_older[other*ENTRIES+entry] && (due[other] || state_of(
                    ref_state, other
                ) == REF_WAITING))
              older_due = older_due + 1'b1;
          end
          assert ({1'b0, waited[entry*COUNT_W+:COUNT_W]} + older_due <= ENTRIES - 1);
          assert (waited[entry*COUNT_W+:COUNT_W] <= ENTRIES - 1);
        end
      end

      // acquire register
      assert (dut.ms_offered == offered);
      if (ref_acq_valid) assert (state_of(ref_state, ref_acq_id) == REF_TO_SEND);
      assert (acq_valid == ref_acq_valid);
      if (acq_valid) begin
        assert (acq_id == ref_acq_id);
        assert (acq_line == ref_line[ref_acq_id*LINE_W+:LINE_W]);
        assert (acq_kind == ref_getm[ref_acq_id]);
      end
      assert (ms_ev_getm == (acq_valid && acq_ready && acq_kind == ACQ_GETM));
      if (fresh_due) assert (acq_valid && acq_id == fresh_due_id);

      // answers
      if (ld0_miss_valid_c2) begin
        assert (ms_ld0_status_c2 == exp_ld0_status);
        if (exp_ld0_status == L1_MISS) assert (ms_ld0_tag_c2 == exp_ld0_tag);
      end
      if (ld1_miss_valid_c2) begin
        assert (ms_ld1_status_c2 == exp_ld1_status);
        if (exp_ld1_status == L1_MISS) assert (ms_ld1_tag_c2 == exp_ld1_tag);
      end
      if (st_acq_valid) begin
        assert (ms_st_own == exp_st_own);
        if (exp_st_own == OWN_TAKEN) assert (ms_st_id == exp_st_id);
      end
      if (at_acq_valid) begin
        assert (ms_at_own == exp_at_own);
        if (exp_at_own == OWN_TAKEN) assert (ms_at_id == exp_at_id);
      end

      // grant lookup
      if (int'(gnt_id) < ENTRIES) begin
        assert (ms_gnt_waiting == (state_of(ref_state, gnt_id) == REF_SENT));
        if (ms_gnt_waiting) begin
          assert (ms_gnt_line == ref_line[gnt_id*LINE_W+:LINE_W]);
          assert (ms_gnt_kind == ref_getm[gnt_id]);
        end
      end else begin
        assert (!ms_gnt_waiting);
      end
    end
  end

  // cases the proof must reach
  reg bound_reached;

  always @(*) begin
    bound_reached = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (due[entry] && ready_throughout[entry] && waited[entry*COUNT_W+:COUNT_W] == ENTRIES - 1)
        bound_reached = 1'b1;
    end
  end

  always @(*) begin
    if (!init) begin
      cover (ld0_miss_valid_c2 && ld0_found && state_of(ref_state, ld0_holder) == REF_FILLED);
      cover (ld0_takes && ld1_takes && st_takes && at_takes);
      cover (ld0_miss_valid_c2 && ld1_miss_valid_c2 && !ld0_found &&
             ld0_miss_line_c2 == ld1_miss_line_c2 && exp_ld1_status == L1_MISS);
      cover (ld1_miss_valid_c2 && exp_ld1_status == L1_MISS_NO_MSHR && ld0_takes);
      cover (ld0_takes && state_of(ref_state, exp_ld0_tag) == REF_ERROR);
      cover (st_acq_valid && st_found && exp_st_own == OWN_TAKEN && state_of(
          ref_state, st_holder
      ) == REF_SENT);
      cover (at_acq_valid && at_found && exp_at_own == OWN_RETRY && !ref_getm[at_holder]);
      cover (st_acq_valid && st_found && exp_st_own == OWN_RETRY && fill_now[st_holder]);
      cover (st_takes && at_acq_valid && at_acq_line == st_acq_line);
      cover (ld0_miss_valid_c2 && exp_ld0_status == L1_ERROR);
      cover (st_acq_valid && exp_st_own == OWN_ERROR);
      cover (fresh_due);
      cover (ref_acq_valid && acq_ready && next_acq_valid);
      cover (bound_reached);
      for (int entry = 0; entry < ENTRIES; entry = entry + 1) begin
        cover (state_of(ref_state, entry) == REF_WAITING &&
               !in_buffer(ref_line[entry*LINE_W+:LINE_W]));
      end
    end
  end

endmodule
