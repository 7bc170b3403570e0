module tb_known_outputs (
    input logic clk,
    input logic rst_n,
    input logic dp_ready,
    input logic la0_ready,
    input logic la1_ready,
    input logic sa_ready,
    input logic sd_ready,
    input logic wb0_valid,
    input logic wb1_valid,
    input logic cpl0_valid,
    input logic cpl1_valid,
    input logic fr_valid,
    input logic cm_ready,
    input logic l1ld0_req_valid,
    input logic l1ld1_req_valid,
    input logic l1st0_valid,
    input logic l1st1_valid,
    input logic l1at_req_valid,
    input logic coh_ready,
    input logic reg_req_ready,
    input logic reg_rsp_valid
);
  logic reset_seen = 1'b0;
  int checked = 0;

  // sampled on the falling edge, when the outputs of a netlist without delays have settled
  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (rst_n === 1'b1 && reset_seen) begin
      checked <= checked + 1;
      if ($isunknown({dp_ready, la0_ready, la1_ready, sa_ready, sd_ready}))
        $error("unknown ready after reset: dp %b la0 %b la1 %b sa %b sd %b", dp_ready, la0_ready, la1_ready,
               sa_ready, sd_ready);
      if ($isunknown({wb0_valid, wb1_valid, cpl0_valid, cpl1_valid, fr_valid, cm_ready}))
        $error("unknown writeback, completion or flush control after reset: wb %b %b cpl %b %b fr %b cm %b",
               wb0_valid, wb1_valid, cpl0_valid, cpl1_valid, fr_valid, cm_ready);
      if ($isunknown({l1ld0_req_valid, l1ld1_req_valid, l1st0_valid, l1st1_valid, l1at_req_valid}))
        $error("unknown L1D request after reset: ld %b %b st %b %b at %b", l1ld0_req_valid, l1ld1_req_valid,
               l1st0_valid, l1st1_valid, l1at_req_valid);
      if ($isunknown({coh_ready, reg_req_ready, reg_rsp_valid}))
        $error("unknown coherence or register control after reset: coh %b reg %b %b", coh_ready, reg_req_ready,
               reg_rsp_valid);
    end
  end

  final $display("control outputs checked in %0d cycles after reset", checked);
endmodule

bind tb tb_known_outputs u_known_outputs (.*);
