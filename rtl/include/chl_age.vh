// a is older than b by ROB position
function rob_older;
  input [8:0] a;
  input [8:0] b;
  begin
    rob_older = (a[8] == b[8]) ? (a[7:0] < b[7:0]) : (a[7:0] > b[7:0]);
  end
endfunction
