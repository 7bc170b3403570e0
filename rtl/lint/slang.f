// Verilog-2005 functions build their result bit by bit in a loop, which this check cannot follow
-Wno-incomplete-return
