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

endmodule
