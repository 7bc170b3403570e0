module chl_l1d_mshr (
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
    ms_error,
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
    gack_valid,
    gack_ready,
    gack_id,
    ms_ev_getm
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
  output [L1_STATUS_W-1:0] ms_ld0_status_c2;
  output [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  input ld1_miss_valid_c2;
  input [LINE_W-1:0] ld1_miss_line_c2;
  output [L1_STATUS_W-1:0] ms_ld1_status_c2;
  output [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  input st_acq_valid;
  input [LINE_W-1:0] st_acq_line;
  output [OWN_W-1:0] ms_st_own;
  output [MSHR_TAG_W-1:0] ms_st_id;
  input at_acq_valid;
  input [LINE_W-1:0] at_acq_line;
  output [OWN_W-1:0] ms_at_own;
  output [MSHR_TAG_W-1:0] ms_at_id;
  output [L1D_MSHRS-1:0] ms_error;
  output acq_valid;
  input acq_ready;
  output [MSHR_TAG_W-1:0] acq_id;
  output [LINE_W-1:0] acq_line;
  output acq_kind;
  input [MSHR_TAG_W-1:0] gnt_id;
  output [LINE_W-1:0] ms_gnt_line;
  output ms_gnt_kind;
  output ms_gnt_waiting;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  input [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  input gack_valid;
  input gack_ready;
  input [MSHR_TAG_W-1:0] gack_id;
  output ms_ev_getm;

  localparam PICK_W = 2 * L1D_MSHRS;
  localparam PICK_LEVELS = $clog2(PICK_W);

  reg [L1_STATUS_W-1:0] ms_ld0_status_c2;
  reg [MSHR_TAG_W-1:0] ms_ld0_tag_c2;
  reg [L1_STATUS_W-1:0] ms_ld1_status_c2;
  reg [MSHR_TAG_W-1:0] ms_ld1_tag_c2;
  reg [OWN_W-1:0] ms_st_own;
  reg [MSHR_TAG_W-1:0] ms_st_id;
  reg [OWN_W-1:0] ms_at_own;
  reg [MSHR_TAG_W-1:0] ms_at_id;
  reg acq_valid;
  reg [MSHR_TAG_W-1:0] acq_id;
  reg [LINE_W-1:0] acq_line;
  reg acq_kind;
  reg [LINE_W-1:0] ms_gnt_line;

  // entry state, one flag for each state and none for a free entry
  reg [L1D_MSHRS-1:0] ms_waiting;
  reg [L1D_MSHRS-1:0] ms_to_send;
  reg [L1D_MSHRS-1:0] ms_sent;
  reg [L1D_MSHRS-1:0] ms_filled;
  reg [L1D_MSHRS-1:0] ms_error;

  // entry in the acquire register
  reg [L1D_MSHRS-1:0] ms_offered;

  // error records made by the fill of the last cycle
  reg [L1D_MSHRS-1:0] ms_error_new;

  // grants whose GrantAck has not been transferred
  reg [L1D_MSHRS-1:0] ms_unacked;

  // entry payload
  reg [L1D_MSHRS*LINE_W-1:0] ms_line;
  reg [L1D_MSHRS-1:0] ms_getm;

  // bit i*L1D_MSHRS+j is set when entry i was allocated before entry j
  reg [L1D_MSHRS*L1D_MSHRS-1:0] ms_older;

  wire [L1D_MSHRS-1:0] ms_busy = ms_waiting | ms_to_send | ms_sent | ms_filled | ms_error;

  integer entry;
  integer other;
  integer slot;

  function [MSHR_TAG_W-1:0] entry_index;
    input [L1D_MSHRS-1:0] onehot;
    integer position;
    begin
      entry_index = {MSHR_TAG_W{1'b0}};
      for (position = 0; position < L1D_MSHRS; position = position + 1) begin
        if (onehot[position]) entry_index = entry_index | position[MSHR_TAG_W-1:0];
      end
    end
  endfunction

  // line compares
  reg [L1D_MSHRS-1:0] ld0_match_c2;
  reg [L1D_MSHRS-1:0] ld1_match_c2;
  reg [L1D_MSHRS-1:0] st_match;
  reg [L1D_MSHRS-1:0] at_match;
  reg [L1D_MSHRS-1:0] ms_wb_hold;
  reg ld0_in_wb_c2;
  reg ld1_in_wb_c2;
  reg st_in_wb;
  reg at_in_wb;

  always @(*) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      ld0_match_c2[entry] = ms_busy[entry] & (ms_line[entry*LINE_W+:LINE_W] == ld0_miss_line_c2);
      ld1_match_c2[entry] = ms_busy[entry] & (ms_line[entry*LINE_W+:LINE_W] == ld1_miss_line_c2);
      st_match[entry] = ms_busy[entry] & (ms_line[entry*LINE_W+:LINE_W] == st_acq_line);
      at_match[entry] = ms_busy[entry] & (ms_line[entry*LINE_W+:LINE_W] == at_acq_line);
      ms_wb_hold[entry] = 1'b0;
      for (slot = 0; slot < L1D_WB_ENTRIES; slot = slot + 1) begin
        if (mt_wb_valid[slot] && mt_wb_line[slot*LINE_W+:LINE_W] == ms_line[entry*LINE_W+:LINE_W])
          ms_wb_hold[entry] = 1'b1;
      end
    end
    ld0_in_wb_c2 = 1'b0;
    ld1_in_wb_c2 = 1'b0;
    st_in_wb = 1'b0;
    at_in_wb = 1'b0;
    for (slot = 0; slot < L1D_WB_ENTRIES; slot = slot + 1) begin
      if (mt_wb_valid[slot]) begin
        if (mt_wb_line[slot*LINE_W+:LINE_W] == ld0_miss_line_c2) ld0_in_wb_c2 = 1'b1;
        if (mt_wb_line[slot*LINE_W+:LINE_W] == ld1_miss_line_c2) ld1_in_wb_c2 = 1'b1;
        if (mt_wb_line[slot*LINE_W+:LINE_W] == st_acq_line) st_in_wb = 1'b1;
        if (mt_wb_line[slot*LINE_W+:LINE_W] == at_acq_line) at_in_wb = 1'b1;
      end
    end
  end

  // fill event and grant lookup
  reg [L1D_MSHRS-1:0] ms_fill_now;
  reg [L1D_MSHRS-1:0] ms_gnt_select;

  always @(*) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      ms_fill_now[entry]   = mt_fill_valid_m2 & (mt_fill_id_m2 == entry[MSHR_TAG_W-1:0]);
      ms_gnt_select[entry] = gnt_id == entry[MSHR_TAG_W-1:0];
    end
  end

  always @(*) begin
    ms_gnt_line = {LINE_W{1'b0}};
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      ms_gnt_line = ms_gnt_line | (ms_line[entry*LINE_W+:LINE_W] & {LINE_W{ms_gnt_select[entry]}});
    end
  end

  assign ms_gnt_kind = |(ms_gnt_select & ms_getm);
  assign ms_gnt_waiting = |(ms_gnt_select & ms_sent);

  // allocation candidates
  // Free entries are unrolled below the error records, so the n-th candidate counted from bit 0
  // takes free entries first in index order. Up to four entries are taken in a cycle (two loads,
  // the store lanes, the atomic unit), and the counts depend on registers only, so they settle
  // while the lines are compared. An error record is not taken in the cycle after its fill,
  // because that fill fell in the request cycle of the new miss, which would count it as its own.
  // An id is not taken again before the GrantAck of its last grant has been transferred, so the L2
  // never sees an acquire of an id whose grant it still waits to see acknowledged.
  wire [PICK_W-1:0] cand_unrolled = {
    ms_error & ~ms_error_new & ~ms_unacked, ~ms_busy & ~ms_unacked
  };

  // at least one to four candidates below each bit
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cand_seen_one;
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cand_seen_two;
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cand_seen_three;
  wire [(PICK_LEVELS+1)*PICK_W-1:0] cand_seen_four;

  assign cand_seen_one[PICK_W-1:0]   = cand_unrolled << 1;
  assign cand_seen_two[PICK_W-1:0]   = {PICK_W{1'b0}};
  assign cand_seen_three[PICK_W-1:0] = {PICK_W{1'b0}};
  assign cand_seen_four[PICK_W-1:0]  = {PICK_W{1'b0}};

  genvar level;
  generate
    for (level = 0; level < PICK_LEVELS; level = level + 1) begin : g_cand_level
      wire [PICK_W-1:0] one_here = cand_seen_one[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] two_here = cand_seen_two[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] three_here = cand_seen_three[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] four_here = cand_seen_four[level*PICK_W+:PICK_W];
      wire [PICK_W-1:0] one_lower = one_here << (1 << level);
      wire [PICK_W-1:0] two_lower = two_here << (1 << level);
      wire [PICK_W-1:0] three_lower = three_here << (1 << level);
      wire [PICK_W-1:0] four_lower = four_here << (1 << level);

      assign cand_seen_one[(level+1)*PICK_W+:PICK_W] = one_here | one_lower;
      assign cand_seen_two[(level+1)*PICK_W+:PICK_W] = two_here | two_lower |
          (one_here & one_lower);
      assign cand_seen_three[(level+1)*PICK_W+:PICK_W] = three_here | three_lower |
          (two_here & one_lower) | (one_here & two_lower);
      assign cand_seen_four[(level+1)*PICK_W+:PICK_W] = four_here | four_lower |
          (three_here & one_lower) | (two_here & two_lower) | (one_here & three_lower);
    end
  endgenerate

  wire [PICK_W-1:0] cand_one_below = cand_seen_one[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] cand_two_below = cand_seen_two[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] cand_three_below = cand_seen_three[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] cand_four_below = cand_seen_four[PICK_LEVELS*PICK_W+:PICK_W];

  wire [PICK_W-1:0] cand_first_unrolled = cand_unrolled & ~cand_one_below;
  wire [PICK_W-1:0] cand_second_unrolled = cand_unrolled & cand_one_below & ~cand_two_below;
  wire [PICK_W-1:0] cand_third_unrolled = cand_unrolled & cand_two_below & ~cand_three_below;
  wire [PICK_W-1:0] cand_fourth_unrolled = cand_unrolled & cand_three_below & ~cand_four_below;

  // fold back to entries
  wire [L1D_MSHRS-1:0] cand_first = cand_first_unrolled[L1D_MSHRS-1:0] |
      cand_first_unrolled[PICK_W-1:L1D_MSHRS];
  wire [L1D_MSHRS-1:0] cand_second = cand_second_unrolled[L1D_MSHRS-1:0] |
      cand_second_unrolled[PICK_W-1:L1D_MSHRS];
  wire [L1D_MSHRS-1:0] cand_third = cand_third_unrolled[L1D_MSHRS-1:0] |
      cand_third_unrolled[PICK_W-1:L1D_MSHRS];
  wire [L1D_MSHRS-1:0] cand_fourth = cand_fourth_unrolled[L1D_MSHRS-1:0] |
      cand_fourth_unrolled[PICK_W-1:L1D_MSHRS];

  // c2 loads, pipe 0 first
  wire ld0_hit_c2 = |ld0_match_c2;
  wire ld1_hit_c2 = |ld1_match_c2;
  wire ld0_error_c2 = |(ld0_match_c2 & ms_error);
  wire ld1_error_c2 = |(ld1_match_c2 & ms_error);
  wire ld_same_c2 = ld0_miss_valid_c2 & (ld0_miss_line_c2 == ld1_miss_line_c2);

  wire ld0_alloc_c2 = ld0_miss_valid_c2 & ~ld0_hit_c2 & (|cand_first);
  wire [L1D_MSHRS-1:0] ld0_new_c2 = cand_first & {L1D_MSHRS{ld0_alloc_c2}};

  // a miss of pipe 0's line shares its entry
  wire ld1_second_c2 = ld0_alloc_c2 & ~ld_same_c2;
  wire [L1D_MSHRS-1:0] ld1_cand_c2 = ld1_second_c2 ? cand_second : cand_first;
  wire ld1_alloc_c2 = ld1_miss_valid_c2 & ~ld1_hit_c2 & ~ld_same_c2 & (|ld1_cand_c2);
  wire [L1D_MSHRS-1:0] ld1_new_c2 = ld1_cand_c2 & {L1D_MSHRS{ld1_alloc_c2}};

  always @(*) begin
    if (ld0_hit_c2) begin
      ms_ld0_status_c2 = ld0_error_c2 ? L1_ERROR : L1_MISS;
      ms_ld0_tag_c2 = entry_index(ld0_match_c2);
    end else begin
      ms_ld0_status_c2 = (|cand_first) ? L1_MISS : L1_MISS_NO_MSHR;
      ms_ld0_tag_c2 = entry_index(cand_first);
    end
    if (ld1_hit_c2) begin
      ms_ld1_status_c2 = ld1_error_c2 ? L1_ERROR : L1_MISS;
      ms_ld1_tag_c2 = entry_index(ld1_match_c2);
    end else begin
      ms_ld1_status_c2 = (|ld1_cand_c2) ? L1_MISS : L1_MISS_NO_MSHR;
      ms_ld1_tag_c2 = entry_index(ld1_cand_c2);
    end
  end

  // ownership after the loads, store lanes ahead of the atomic unit
  // A getm entry that fills in this cycle or filled in the last one answers retry, because its
  // fill has already gone by for the requester. A line of a load miss of this cycle answers retry
  // as well, because that miss either allocated a gets entry or found no entry left.
  wire [1:0] ld_allocs = {1'b0, ld0_alloc_c2} + {1'b0, ld1_alloc_c2};
  wire [L1D_MSHRS-1:0] ms_getm_open = ms_getm & (ms_waiting | ms_to_send |
      (ms_sent & ~ms_fill_now));

  wire st_hit = |st_match;
  wire st_error = |(st_match & ms_error);
  wire st_open = |(st_match & ms_getm_open);
  wire st_on_load = (ld0_miss_valid_c2 & (st_acq_line == ld0_miss_line_c2)) |
      (ld1_miss_valid_c2 & (st_acq_line == ld1_miss_line_c2));
  reg [L1D_MSHRS-1:0] st_cand;

  always @(*) begin
    case (ld_allocs)
      2'd0: st_cand = cand_first;
      2'd1: st_cand = cand_second;
      default: st_cand = cand_third;
    endcase
  end

  wire st_alloc = st_acq_valid & ~st_hit & ~st_on_load & (|st_cand);
  wire [L1D_MSHRS-1:0] st_new = st_cand & {L1D_MSHRS{st_alloc}};

  // an atomic on the store lanes' line shares their answer
  wire at_hit = |at_match;
  wire at_error = |(at_match & ms_error);
  wire at_open = |(at_match & ms_getm_open);
  wire at_on_load = (ld0_miss_valid_c2 & (at_acq_line == ld0_miss_line_c2)) |
      (ld1_miss_valid_c2 & (at_acq_line == ld1_miss_line_c2));
  wire at_same = st_acq_valid & (at_acq_line == st_acq_line);
  wire [2:0] at_allocs = {1'b0, ld_allocs} + {2'b00, st_alloc};
  reg [L1D_MSHRS-1:0] at_cand;

  always @(*) begin
    if (at_same) begin
      at_cand = st_cand;
    end else begin
      case (at_allocs)
        3'd0: at_cand = cand_first;
        3'd1: at_cand = cand_second;
        3'd2: at_cand = cand_third;
        default: at_cand = cand_fourth;
      endcase
    end
  end

  wire at_alloc = at_acq_valid & ~at_hit & ~at_on_load & ~at_same & (|at_cand);
  wire [L1D_MSHRS-1:0] at_new = at_cand & {L1D_MSHRS{at_alloc}};

  always @(*) begin
    if (st_hit) begin
      ms_st_own = st_error ? OWN_ERROR : (st_open ? OWN_TAKEN : OWN_RETRY);
      ms_st_id  = entry_index(st_match);
    end else begin
      ms_st_own = (st_on_load | ~(|st_cand)) ? OWN_RETRY : OWN_TAKEN;
      ms_st_id  = entry_index(st_cand);
    end
    if (at_hit) begin
      ms_at_own = at_error ? OWN_ERROR : (at_open ? OWN_TAKEN : OWN_RETRY);
      ms_at_id  = entry_index(at_match);
    end else begin
      ms_at_own = (at_on_load | ~(|at_cand)) ? OWN_RETRY : OWN_TAKEN;
      ms_at_id  = entry_index(at_cand);
    end
  end

  // new entries
  wire [L1D_MSHRS-1:0] ms_new = ld0_new_c2 | ld1_new_c2 | st_new | at_new;
  wire [L1D_MSHRS-1:0] ms_new_held = (ld0_new_c2 & {L1D_MSHRS{ld0_in_wb_c2}}) |
      (ld1_new_c2 & {L1D_MSHRS{ld1_in_wb_c2}}) | (st_new & {L1D_MSHRS{st_in_wb}}) |
      (at_new & {L1D_MSHRS{at_in_wb}});

  // oldest entry to send that is not in the acquire register
  wire [L1D_MSHRS-1:0] acq_req = ms_to_send & ~ms_offered;
  reg [L1D_MSHRS-1:0] acq_pick;
  reg [LINE_W-1:0] acq_pick_line;
  reg acq_older;

  always @(*) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      acq_older = 1'b0;
      for (other = 0; other < L1D_MSHRS; other = other + 1) begin
        if (other != entry)
          acq_older = acq_older | (acq_req[other] & ms_older[other*L1D_MSHRS+entry]);
      end
      acq_pick[entry] = acq_req[entry] & ~acq_older;
    end
    acq_pick_line = {LINE_W{1'b0}};
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      acq_pick_line = acq_pick_line | (ms_line[entry*LINE_W+:LINE_W] & {LINE_W{acq_pick[entry]}});
    end
  end

  wire acq_load = ~acq_valid | acq_ready;
  wire [L1D_MSHRS-1:0] ms_acq_fire = ms_offered & {L1D_MSHRS{acq_ready}};

  assign ms_ev_getm = acq_valid & acq_ready & acq_kind;

  // age order
  // New entries are younger than every entry held. The requesters of one cycle take candidates in
  // candidate order (pipe 0, pipe 1, store lanes, atomic unit), so that order, which depends on
  // registers only, also orders the new entries of one cycle, and keeps the requests off the
  // order update.
  reg [L1D_MSHRS*L1D_MSHRS-1:0] ms_older_next;

  always @(*) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      for (other = 0; other < L1D_MSHRS; other = other + 1) begin
        if (other == entry) ms_older_next[other*L1D_MSHRS+entry] = 1'b0;
        else if (ms_new[entry])
          ms_older_next[other*L1D_MSHRS+entry] = ~ms_new[other] | (other < entry ?
              ms_busy[entry] | ~ms_busy[other] : ms_busy[entry] & ~ms_busy[other]);
        else
          ms_older_next[other*L1D_MSHRS+entry] = ms_older[other*L1D_MSHRS+entry] & ~ms_new[other];
      end
    end
  end

  // entry control update
  wire [L1D_MSHRS-1:0] ms_fill_sent = ms_sent & ms_fill_now;
  reg  [L1D_MSHRS-1:0] ms_ack_now;

  always @(*) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      ms_ack_now[entry] = gack_valid & gack_ready & (gack_id == entry[MSHR_TAG_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_waiting <= {L1D_MSHRS{1'b0}};
      ms_to_send <= {L1D_MSHRS{1'b0}};
      ms_sent <= {L1D_MSHRS{1'b0}};
      ms_filled <= {L1D_MSHRS{1'b0}};
      ms_error <= {L1D_MSHRS{1'b0}};
      ms_offered <= {L1D_MSHRS{1'b0}};
      ms_error_new <= {L1D_MSHRS{1'b0}};
      ms_unacked <= {L1D_MSHRS{1'b0}};
      ms_older <= {L1D_MSHRS * L1D_MSHRS{1'b0}};
      acq_valid <= 1'b0;
    end else begin
      ms_waiting <= (ms_waiting & ms_wb_hold) | ms_new_held;
      ms_to_send <= (ms_to_send & ~ms_acq_fire) | (ms_waiting & ~ms_wb_hold) |
          (ms_new & ~ms_new_held);
      ms_sent <= (ms_sent & ~ms_fill_now) | ms_acq_fire;
      ms_filled <= ms_fill_sent & {L1D_MSHRS{~mt_fill_err_m2}};
      ms_error <= (ms_error & ~ms_new) | (ms_fill_sent & {L1D_MSHRS{mt_fill_err_m2}});
      ms_error_new <= ms_fill_sent & {L1D_MSHRS{mt_fill_err_m2}};
      ms_unacked <= (ms_unacked | ms_fill_sent) & ~ms_ack_now;
      ms_older <= ms_older_next;
      if (acq_load) begin
        ms_offered <= acq_pick;
        acq_valid  <= |acq_pick;
      end
    end
  end

  // entry payload update
  always @(posedge clk) begin
    for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
      if (ld0_new_c2[entry]) begin
        ms_line[entry*LINE_W+:LINE_W] <= ld0_miss_line_c2;
        ms_getm[entry] <= ACQ_GETS;
      end
      if (ld1_new_c2[entry]) begin
        ms_line[entry*LINE_W+:LINE_W] <= ld1_miss_line_c2;
        ms_getm[entry] <= ACQ_GETS;
      end
      if (st_new[entry]) begin
        ms_line[entry*LINE_W+:LINE_W] <= st_acq_line;
        ms_getm[entry] <= ACQ_GETM;
      end
      if (at_new[entry]) begin
        ms_line[entry*LINE_W+:LINE_W] <= at_acq_line;
        ms_getm[entry] <= ACQ_GETM;
      end
    end
  end

  // acquire register
  always @(posedge clk) begin
    if (acq_load && acq_pick != {L1D_MSHRS{1'b0}}) begin
      acq_id   <= entry_index(acq_pick);
      acq_line <= acq_pick_line;
      acq_kind <= |(acq_pick & ms_getm);
    end
  end

endmodule
