module tb_cache_chk
  import tb_cache_pkg::*;
(
    input clk,
    input rst_n,
    input l1ld0_req_valid,
    input l1ld0_req_ready,
    input [PA_W-1:0] l1ld0_req_addr,
    input [SIZE_W-1:0] l1ld0_req_size,
    input [PA_W-1:0] l1ld1_req_addr,
    input [SIZE_W-1:0] l1ld1_req_size,
    input l1st0_valid,
    input [DW_W-1:0] l1st0_addr,
    input l1st1_valid,
    input [DW_W-1:0] l1st1_addr,
    input l1ld0_rsp_valid,
    input l1ld1_req_valid,
    input l1ld1_req_ready,
    input l1ld1_rsp_valid,
    input l1fill_valid,
    input l1st0_ready,
    input l1st1_ready,
    input l1at_req_ready,
    input l1at_rsp_valid,
    input coh_valid,
    input coh_ready,
    input acq_valid,
    input acq_ready,
    input [MSHR_TAG_W-1:0] acq_id,
    input [LINE_W-1:0] acq_line,
    input acq_kind,
    input gnt_ready,
    input gack_valid,
    input gack_ready,
    input [MSHR_TAG_W-1:0] gack_id,
    input snp_ready,
    input srsp_valid,
    input srsp_ready,
    input srsp_held,
    input srsp_dirty,
    input [LINE_DATA_W-1:0] srsp_data,
    input wb_valid,
    input wb_ready,
    input [LINE_W-1:0] wb_line,
    input wb_kind,
    input [LINE_DATA_W-1:0] wb_data,
    input wback_valid,
    input reg_req_ready,
    input reg_rsp_valid,
    input l1d_err
);

  int reset_cycles = 0;
  int checked = 0;
  int writebacks = 0;
  int wbacks = 0;

  // ready and valid levels in and after reset
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_cycles++;
      if ({l1ld0_req_ready, l1ld1_req_ready, l1st0_ready, l1st1_ready, l1at_req_ready, gnt_ready, snp_ready,
           reg_req_ready} !== '0)
        fail($sformatf("ready high in reset: ld %b %b st %b %b at %b gnt %b snp %b reg %b", l1ld0_req_ready,
                       l1ld1_req_ready, l1st0_ready, l1st1_ready, l1at_req_ready, gnt_ready, snp_ready, reg_req_ready));
      if ({l1ld0_rsp_valid, l1ld1_rsp_valid, l1fill_valid, l1at_rsp_valid, coh_valid, acq_valid, gack_valid,
           srsp_valid, wb_valid, reg_rsp_valid, l1d_err} !== '0)
        fail($sformatf("valid high in reset: rsp %b %b fill %b at %b coh %b acq %b gack %b srsp %b wb %b reg %b err %b",
                       l1ld0_rsp_valid, l1ld1_rsp_valid, l1fill_valid, l1at_rsp_valid, coh_valid, acq_valid,
                       gack_valid, srsp_valid, wb_valid, reg_rsp_valid, l1d_err));
    end else if (live) begin
      checked++;
      if ($isunknown({l1ld0_req_ready, l1ld1_req_ready, l1st0_ready, l1st1_ready, l1at_req_ready, gnt_ready, snp_ready,
                      reg_req_ready}))
        fail("unknown ready after reset");
      if ($isunknown({l1ld0_rsp_valid, l1ld1_rsp_valid, l1fill_valid, l1at_rsp_valid, coh_valid, acq_valid,
                      gack_valid, srsp_valid, wb_valid, reg_rsp_valid, l1d_err}))
        fail("unknown valid after reset");
    end
  end

  // banks of every doubleword an access touches inside its line
  function automatic bit [7:0] banks(bit [PA_W-1:0] addr, bit [1:0] size);
    bit [7:0] m = 0;
    for (int i = 0; i < nbytes(size); i++) begin
      bit [PA_W-1:0] b = addr + PA_W'(i);
      if (b[PA_W-1:6] == addr[PA_W-1:6]) m[b[5:3]] = 1'b1;
    end
    return m;
  endfunction

  function automatic bit lane_writes(bit [PA_W-1:0] addr, bit [1:0] size);
    bit [7:0] need = banks(addr, size);
    bit hit = 0;
    if (l1st0_valid && l1st0_ready && set_of(longint'(l1st0_addr >> 3)) == set_of(longint'(addr >> 6)) &&
        need[l1st0_addr[2:0]])
      hit = 1;
    if (l1st1_valid && l1st1_ready && set_of(longint'(l1st1_addr >> 3)) == set_of(longint'(addr >> 6)) &&
        need[l1st1_addr[2:0]])
      hit = 1;
    return hit;
  endfunction

  // loads that the cache must refuse
  always @(posedge clk) begin
    if (rst_n && live) begin
      if (l1ld1_req_valid && l1ld1_req_ready && l1ld0_req_valid &&
          (banks(l1ld0_req_addr, l1ld0_req_size) & banks(l1ld1_req_addr, l1ld1_req_size)) != 0)
        fail("load pipe 1 accepted on a bank that the valid request of pipe 0 needs");
      if (l1ld0_req_valid && l1ld0_req_ready && lane_writes(l1ld0_req_addr, l1ld0_req_size))
        fail("load pipe 0 accepted while a store lane writes one of its banks at its set");
      if (l1ld1_req_valid && l1ld1_req_ready && lane_writes(l1ld1_req_addr, l1ld1_req_size))
        fail("load pipe 1 accepted while a store lane writes one of its banks at its set");
    end
  end

  always @(posedge clk) begin
    if (rst_n && live) begin
      if (wb_valid && wb_ready) writebacks++;
      if (wback_valid) wbacks++;
      if (wbacks > writebacks) fail("WbAck with no writeback outstanding");
    end else begin
      writebacks = 0;
      wbacks = 0;
    end
  end

  // load responses
  a_ld0_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) l1ld0_req_valid && l1ld0_req_ready |-> ##2 l1ld0_rsp_valid)
  else fail("load port 0: no response two cycles after an accepted request");
  a_ld0_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) l1ld0_rsp_valid |-> $past(l1ld0_req_valid && l1ld0_req_ready, 2))
  else fail("load port 0: response without an accepted request two cycles before");
  a_ld1_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) l1ld1_req_valid && l1ld1_req_ready |-> ##2 l1ld1_rsp_valid)
  else fail("load port 1: no response two cycles after an accepted request");
  a_ld1_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) l1ld1_rsp_valid |-> $past(l1ld1_req_valid && l1ld1_req_ready, 2))
  else fail("load port 1: response without an accepted request two cycles before");

  // store lanes
  a_lane1_ready :
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_ready |-> l1st0_ready)
  else fail("l1st1_ready high while l1st0_ready is low");

  // coherence port
  a_coh_ready :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> coh_ready)
  else fail("coh_ready low after reset");

  // messages to the home are held until taken
  a_acq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acq_valid && !acq_ready |=> acq_valid && $stable(acq_id) && $stable(acq_line) && $stable(acq_kind))
  else fail("acquire withdrawn or changed before it was taken");
  a_gack_hold :
  assert property (@(posedge clk) disable iff (!rst_n) gack_valid && !gack_ready |=> gack_valid && $stable(gack_id))
  else fail("GrantAck withdrawn or changed before it was taken");
  a_srsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srsp_valid && !srsp_ready |=> srsp_valid && $stable(srsp_held) && $stable(srsp_dirty) &&
                   (!srsp_dirty || $stable(srsp_data)))
  else fail("snoop response withdrawn or changed before it was taken");
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid && !wb_ready |=> wb_valid && $stable(wb_line) && $stable(wb_kind) &&
                   (wb_kind == WB_PUTE || $stable(wb_data)))
  else fail("writeback withdrawn or changed before it was taken");

  final $display("port checker: %0d cycles after reset, %0d in reset", checked, reset_cycles);

endmodule
