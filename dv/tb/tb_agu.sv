module tb_agu
  import tb_pkg::*;
(
    input clk,
    input rst_n,

    output logic la0_valid,
    input la0_ready,
    output logic [LQ_IDX_W-1:0] la0_idx,
    output logic [PA_W-1:0] la0_addr,
    output logic [PPN_W-1:0] la0_ppn2,
    output logic la0_fault,
    output logic [4:0] la0_cause,
    output logic la1_valid,
    input la1_ready,
    output logic [LQ_IDX_W-1:0] la1_idx,
    output logic [PA_W-1:0] la1_addr,
    output logic [PPN_W-1:0] la1_ppn2,
    output logic la1_fault,
    output logic [4:0] la1_cause,

    output logic sa_valid,
    input sa_ready,
    output logic [SQ_IDX_W-1:0] sa_idx,
    output logic [PA_W-1:0] sa_addr,
    output logic [PPN_W-1:0] sa_ppn2,
    output logic sa_fault,
    output logic [4:0] sa_cause,
    output logic sd_valid,
    input sd_ready,
    output logic [SQ_IDX_W-1:0] sd_idx,
    output logic [63:0] sd_data
);

  localparam int LA0 = 0;
  localparam int LA1 = 1;
  localparam int SA = 2;
  localparam int SD = 3;

  int cur[4];
  int cur_epoch[4];

  function automatic bit offered_elsewhere(int port, int s);
    if (port >= SA) return 0;
    return cur[1-port] == s;
  endfunction

  function automatic bit candidate(int port, int s);
    if (prog[slot(s)].is_store != (port >= SA)) return 0;
    if (!prog[slot(s)].disp) return 0;
    if (port == SA && !takes_addr(s)) return 0;
    if (port == SD && !takes_data(s)) return 0;
    if (port == SD) begin
      if (prog[slot(s)].data_sent || prog[slot(s)].data_hold) return 0;
      return cyc >= prog[slot(s)].t_disp + prog[slot(s)].data_delay;
    end
    if (prog[slot(s)].addr_sent || prog[slot(s)].addr_hold) return 0;
    if (port < SA && prog[slot(s)].port >= 0 && prog[slot(s)].port != port) return 0;
    if (offered_elsewhere(port, s)) return 0;
    return cyc >= prog[slot(s)].t_disp + prog[slot(s)].addr_delay;
  endfunction

  function automatic bit still_pending(int port);
    int s = cur[port];
    if (s < 0) return 0;
    if (prog[slot(s)].epoch != cur_epoch[port] || !prog[slot(s)].disp) return 0;
    if (port == SD) return !prog[slot(s)].data_sent;
    return !prog[slot(s)].addr_sent;
  endfunction

  // random pick among the ops that are due, with a lean towards the oldest
  function automatic void choose(int port);
    int found = 0;
    cur[port] = -1;
    if (pct(pct_agu_idle)) return;
    for (int s = ret_seq; s < disp_seq; s++) begin
      if (!candidate(port, s)) continue;
      found++;
      if (found == 1 || urand(1, found) == 1) cur[port] = s;
      if (found == 1 && pct(40)) break;
    end
    if (cur[port] >= 0) cur_epoch[port] = prog[slot(cur[port])].epoch;
  endfunction

  task automatic drive_idle();
    la0_valid = 0;
    la1_valid = 0;
    sa_valid = 0;
    sd_valid = 0;
    for (int p = 0; p < 4; p++) cur[p] = -1;
  endtask

  task automatic drive();
    for (int p = 0; p < 4; p++) if (!still_pending(p)) choose(p);
    la0_valid = cur[LA0] >= 0;
    la1_valid = cur[LA1] >= 0;
    sa_valid = cur[SA] >= 0;
    sd_valid = cur[SD] >= 0;
    la0_idx = cur[LA0] >= 0 ? LQ_IDX_W'(prog[slot(cur[LA0])].idx) : LQ_IDX_W'(rand32());
    la1_idx = cur[LA1] >= 0 ? LQ_IDX_W'(prog[slot(cur[LA1])].idx) : LQ_IDX_W'(rand32());
    sa_idx = cur[SA] >= 0 ? SQ_IDX_W'(prog[slot(cur[SA])].idx) : SQ_IDX_W'(rand32());
    sd_idx = cur[SD] >= 0 ? SQ_IDX_W'(prog[slot(cur[SD])].idx) : SQ_IDX_W'(rand32());
    la0_addr = cur[LA0] >= 0 ? prog[slot(cur[LA0])].addr : PA_W'(urand64());
    la1_addr = cur[LA1] >= 0 ? prog[slot(cur[LA1])].addr : PA_W'(urand64());
    sa_addr = cur[SA] >= 0 ? prog[slot(cur[SA])].addr : PA_W'(urand64());
    la0_ppn2 = cur[LA0] >= 0 ? prog[slot(cur[LA0])].ppn2 : PPN_W'(urand64());
    la1_ppn2 = cur[LA1] >= 0 ? prog[slot(cur[LA1])].ppn2 : PPN_W'(urand64());
    sa_ppn2 = cur[SA] >= 0 ? prog[slot(cur[SA])].ppn2 : PPN_W'(urand64());
    la0_fault = cur[LA0] >= 0 ? prog[slot(cur[LA0])].fault : 1'(rand32());
    la1_fault = cur[LA1] >= 0 ? prog[slot(cur[LA1])].fault : 1'(rand32());
    sa_fault = cur[SA] >= 0 ? prog[slot(cur[SA])].fault : 1'(rand32());
    la0_cause = (cur[LA0] >= 0 && prog[slot(cur[LA0])].fault) ? prog[slot(cur[LA0])].cause : 5'(rand32());
    la1_cause = (cur[LA1] >= 0 && prog[slot(cur[LA1])].fault) ? prog[slot(cur[LA1])].cause : 5'(rand32());
    sa_cause = (cur[SA] >= 0 && prog[slot(cur[SA])].fault) ? prog[slot(cur[SA])].cause : 5'(rand32());
    sd_data = cur[SD] >= 0 ? prog[slot(cur[SD])].data : urand64();
  endtask

  // a reset may fall between two falling edges, so offers are also dropped at the rising edge
  task automatic at_rise();
    rng_stream = RNG_AGU;
    if (!rst_n) for (int p = 0; p < 4; p++) cur[p] = -1;
  endtask

  task automatic at_fall();
    rng_stream = RNG_AGU;
    if (!rst_n || !reset_applied) drive_idle();
    else if (!finished) drive();
  endtask

endmodule
