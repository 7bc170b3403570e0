module chl_pick_oldest (
    req,
    head,
    first_valid,
    first_oh,
    first_idx,
    second_valid,
    second_oh,
    second_idx
);
  parameter N = 8;
  parameter IDX_W = 3;

  input [N-1:0] req;
  input [IDX_W-1:0] head;
  output first_valid;
  output [N-1:0] first_oh;
  output [IDX_W-1:0] first_idx;
  output second_valid;
  output [N-1:0] second_oh;
  output [IDX_W-1:0] second_idx;

  // Entries below head are moved up by N, so the circular search from head
  // becomes a linear search from bit 0 of a 2N-bit vector.
  localparam W = 2 * N;
  localparam LEVELS = $clog2(W);

  wire [N-1:0] at_or_above_head;
  wire [W-1:0] unrolled;

  // at least one (seen_one) or two (seen_two) requests below bit i
  wire [(LEVELS+1)*W-1:0] seen_one;
  wire [(LEVELS+1)*W-1:0] seen_two;

  wire [W-1:0] one_below;
  wire [W-1:0] two_below;
  wire [W-1:0] first_unrolled;
  wire [W-1:0] second_unrolled;

  genvar i;
  genvar level;
  genvar bit_pos;

  // entries whose index has this bit set
  function [N-1:0] index_bit_mask;
    input integer position;
    integer entry;
    begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        index_bit_mask[entry] = ((entry >> position) % 2) == 1;
      end
    end
  endfunction

  // split at head
  generate
    for (i = 0; i < N; i = i + 1) begin : g_split
      assign at_or_above_head[i] = (head <= i);
    end
  endgenerate

  assign unrolled = {req & ~at_or_above_head, req & at_or_above_head};

  // prefix counts saturating at two
  assign seen_one[W-1:0] = unrolled << 1;
  assign seen_two[W-1:0] = {W{1'b0}};

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [W-1:0] one_here = seen_one[level*W+:W];
      wire [W-1:0] two_here = seen_two[level*W+:W];
      wire [W-1:0] one_lower = one_here << (1 << level);
      wire [W-1:0] two_lower = two_here << (1 << level);

      assign seen_one[(level+1)*W+:W] = one_here | one_lower;
      assign seen_two[(level+1)*W+:W] = two_here | two_lower | (one_here & one_lower);
    end
  endgenerate

  assign one_below = seen_one[LEVELS*W+:W];
  assign two_below = seen_two[LEVELS*W+:W];

  assign first_unrolled = unrolled & ~one_below;
  assign second_unrolled = unrolled & one_below & ~two_below;

  // fold back to entry positions
  assign first_oh = first_unrolled[N-1:0] | first_unrolled[W-1:N];
  assign second_oh = second_unrolled[N-1:0] | second_unrolled[W-1:N];

  assign first_valid = |req;
  assign second_valid = |second_oh;

  // one-hot to index
  generate
    for (bit_pos = 0; bit_pos < IDX_W; bit_pos = bit_pos + 1) begin : g_encode
      assign first_idx[bit_pos]  = |(first_oh & index_bit_mask(bit_pos));
      assign second_idx[bit_pos] = |(second_oh & index_bit_mask(bit_pos));
    end
  endgenerate

endmodule
