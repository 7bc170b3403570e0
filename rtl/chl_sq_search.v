module chl_sq_search (
    lp_s1_search,
    lp_s1_line,
    lp_s1_start,
    lp_s1_end,
    lp_s1_mask,
    lp_s1_mask_lo,
    sq_s1_hit,
    sq_s1_hit_oh,
    sq_s1_unknown,
    lp_s2_sq_sel,
    sq_s2_rob,
    sq_s2_kind,
    sq_s2_start,
    sq_s2_end,
    sq_s2_split,
    sq_s2_data,
    sq_s2_data_ready,
    sq_line,
    sq_start,
    sq_end,
    sq_range_valid,
    sq_addr_ready,
    sq_rob,
    sq_op,
    sq_split,
    sq_line2,
    sq_end2,
    sq_data,
    sq_data_ready
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  // load in s1
  input lp_s1_search;
  input [LINE_W-1:0] lp_s1_line;
  input [LINE_OFF_W-1:0] lp_s1_start;
  input [LINE_OFF_W-1:0] lp_s1_end;
  input [SQ_ENTRIES-1:0] lp_s1_mask;
  input [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  output sq_s1_hit;
  output [SQ_ENTRIES-1:0] sq_s1_hit_oh;
  output sq_s1_unknown;

  // selected store in s2
  input [SQ_ENTRIES-1:0] lp_s2_sq_sel;
  output [ROB_POS_W-1:0] sq_s2_rob;
  output [KIND_W-1:0] sq_s2_kind;
  output [LINE_OFF_W-1:0] sq_s2_start;
  output [LINE_OFF_W-1:0] sq_s2_end;
  output sq_s2_split;
  output [DATA_W-1:0] sq_s2_data;
  output sq_s2_data_ready;

  // store queue entries
  input [SQ_ENTRIES*LINE_W-1:0] sq_line;
  input [SQ_ENTRIES*LINE_OFF_W-1:0] sq_start;
  input [SQ_ENTRIES*LINE_OFF_W-1:0] sq_end;
  input [SQ_ENTRIES-1:0] sq_range_valid;
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES*ROB_POS_W-1:0] sq_rob;
  input [SQ_ENTRIES*OP_W-1:0] sq_op;
  input [SQ_ENTRIES-1:0] sq_split;
  input [SQ_ENTRIES*LINE_W-1:0] sq_line2;
  input [SQ_ENTRIES*LINE_OFF_W-1:0] sq_end2;
  input [SQ_ENTRIES*DATA_W-1:0] sq_data;
  input [SQ_ENTRIES-1:0] sq_data_ready;

  reg [SQ_ENTRIES-1:0] sq_match_s1;
  reg [SQ_ENTRIES-1:0] sq_first_half_s1;
  reg [SQ_ENTRIES-1:0] sq_second_half_s1;
  reg [ROB_POS_W-1:0] sq_s2_rob;
  reg [KIND_W-1:0] sq_s2_kind;
  reg [LINE_OFF_W-1:0] sq_s2_start;
  reg [LINE_OFF_W-1:0] sq_s2_end;
  reg [DATA_W-1:0] sq_s2_data;

  integer entry;

  // one-hot of the highest set bit. The OR of the bits above each position is built as a
  // log-depth prefix (six OR levels for 64 entries) rather than a ripple chain.
  function [SQ_ENTRIES-1:0] highest_one;
    input [SQ_ENTRIES-1:0] bits;
    reg [SQ_ENTRIES-1:0] above;
    integer step;
    begin
      above = bits >> 1;
      for (step = 1; step < SQ_ENTRIES; step = step * 2) begin
        above = above | (above >> step);
      end
      highest_one = bits & ~above;
    end
  endfunction

  // s1 compare
  // sq_range_valid is addr_ready without the faulting stores, whose range is empty. The second
  // half of a split store starts at byte 0 of line2, so only its end is compared.
  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      sq_first_half_s1[entry] = (sq_line[entry*LINE_W+:LINE_W] == lp_s1_line) &
          (sq_start[entry*LINE_OFF_W+:LINE_OFF_W] <= lp_s1_end) &
          (lp_s1_start <= sq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
      sq_second_half_s1[entry] = sq_split[entry] &
          (sq_line2[entry*LINE_W+:LINE_W] == lp_s1_line) &
          (lp_s1_start <= sq_end2[entry*LINE_OFF_W+:LINE_OFF_W]);
      sq_match_s1[entry] = lp_s1_search & lp_s1_mask[entry] & sq_range_valid[entry] &
          (sq_first_half_s1[entry] | sq_second_half_s1[entry]);
    end
  end

  // s1 youngest older select
  // older entries below the load's own sq position are younger than those at or above it,
  // which were allocated before the index wrapped
  wire [SQ_ENTRIES-1:0] sq_match_lo_s1 = sq_match_s1 & lp_s1_mask_lo;
  wire [SQ_ENTRIES-1:0] sq_youngest_lo_s1 = highest_one(sq_match_lo_s1);
  wire [SQ_ENTRIES-1:0] sq_youngest_s1 = highest_one(sq_match_s1);

  assign sq_s1_hit_oh = (|sq_match_lo_s1) ? sq_youngest_lo_s1 : sq_youngest_s1;
  assign sq_s1_hit = |sq_match_s1;
  assign sq_s1_unknown = lp_s1_search & |(lp_s1_mask & ~sq_addr_ready);

  // s2 read
  always @(*) begin
    sq_s2_rob   = {ROB_POS_W{1'b0}};
    sq_s2_kind  = {KIND_W{1'b0}};
    sq_s2_start = {LINE_OFF_W{1'b0}};
    sq_s2_end   = {LINE_OFF_W{1'b0}};
    sq_s2_data  = {DATA_W{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      sq_s2_rob = sq_s2_rob |
          ({ROB_POS_W{lp_s2_sq_sel[entry]}} & sq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      sq_s2_kind = sq_s2_kind |
          ({KIND_W{lp_s2_sq_sel[entry]}} & sq_op[entry*OP_W+OP_KIND_LSB+:KIND_W]);
      sq_s2_start = sq_s2_start |
          ({LINE_OFF_W{lp_s2_sq_sel[entry]}} & sq_start[entry*LINE_OFF_W+:LINE_OFF_W]);
      sq_s2_end = sq_s2_end |
          ({LINE_OFF_W{lp_s2_sq_sel[entry]}} & sq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
      sq_s2_data = sq_s2_data | ({DATA_W{lp_s2_sq_sel[entry]}} & sq_data[entry*DATA_W+:DATA_W]);
    end
  end

  assign sq_s2_split = |(lp_s2_sq_sel & sq_split);
  assign sq_s2_data_ready = |(lp_s2_sq_sel & sq_data_ready);

endmodule
