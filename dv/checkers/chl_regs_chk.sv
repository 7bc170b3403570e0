module chl_regs_chk (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_conservative,
    reg_mdp_disable,
    reg_coalesce_disable,
    reg_mdp_clear_interval,
    sb_cm_fire,
    cm_ld_cnt,
    sb_ev_stores,
    lp0_ev_forward,
    lp0_ev_replay,
    lp0_ev_wait,
    lp1_ev_forward,
    lp1_ev_replay,
    lp1_ev_wait,
    rp_ev_flush_store_load,
    rp_ev_flush_order
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter MDP_EN = 1;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input reg_req_valid;
  input reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  input reg_rsp_valid;
  input [REG_DATA_W-1:0] reg_rsp_rdata;
  input reg_conservative;
  input reg_mdp_disable;
  input reg_coalesce_disable;
  input [REG_DATA_W-1:0] reg_mdp_clear_interval;
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] sb_ev_stores;
  input lp0_ev_forward;
  input lp0_ev_replay;
  input [WAIT_W-1:0] lp0_ev_wait;
  input lp1_ev_forward;
  input lp1_ev_replay;
  input [WAIT_W-1:0] lp1_ev_wait;
  input rp_ev_flush_store_load;
  input rp_ev_flush_order;

  localparam COUNTERS = 11;

  // build word from the parameters
  logic [REG_DATA_W-1:0] build_expected;

  always_comb begin
    build_expected = '0;
    build_expected[BUILD_LQ_LSB+:8] = 8'(LQ_ENTRIES);
    build_expected[BUILD_SQ_LSB+:8] = 8'(SQ_ENTRIES);
    build_expected[BUILD_SB_LSB+:8] = 8'(SB_ENTRIES);
    build_expected[BUILD_MDP_EN_BIT] = MDP_EN != 0;
    build_expected[BUILD_COALESCE_BIT] = SB_COALESCE != 0;
    build_expected[BUILD_VERSION_LSB+:4] = BUILD_VERSION;
  end

  // transfers
  logic read_transfer, write_transfer;

  always_comb begin
    read_transfer  = reg_req_valid && reg_req_ready && !reg_req_write;
    write_transfer = reg_req_valid && reg_req_ready && reg_req_write;
  end

  // shadow counters, in map order from LOADS
  function automatic int counter_slot(input logic [REG_ADDR_W-1:0] addr);
    case (addr)
      REG_CNT_LOADS: return 0;
      REG_CNT_STORES: return 1;
      REG_CNT_FORWARDS: return 2;
      REG_CNT_REPLAY_DATA: return 3;
      REG_CNT_REPLAY_MISS: return 4;
      REG_CNT_REPLAY_BANK: return 5;
      REG_CNT_REPLAY_OVERLAP: return 6;
      REG_CNT_REPLAY_ADDR: return 7;
      REG_CNT_FLUSH_STORE_LOAD: return 8;
      REG_CNT_FLUSH_ORDER: return 9;
      REG_CNT_PRED_WAIT: return 10;
      default: return -1;
    endcase
  endfunction

  function automatic int replays(input logic replay, input logic [WAIT_W-1:0] kind,
                                 input logic [WAIT_W-1:0] first, input logic [WAIT_W-1:0] second);
    return int'(replay && (kind == first || kind == second));
  endfunction

  logic [REG_DATA_W-1:0] shadow[COUNTERS];
  int events[COUNTERS];

  always_comb begin
    events[0] = sb_cm_fire ? int'(cm_ld_cnt) : 0;
    events[1] = int'(sb_ev_stores);
    events[2] = int'(lp0_ev_forward) + int'(lp1_ev_forward);
    events[3] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_DATA, WAIT_DATA) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_DATA, WAIT_DATA);
    events[4] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_FILL, WAIT_ANY_FILL) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_FILL, WAIT_ANY_FILL);
    events[5] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_NONE, WAIT_NONE) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_NONE, WAIT_NONE);
    events[6] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_COMMIT, WAIT_DRAIN) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_COMMIT, WAIT_DRAIN);
    events[7] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_ADDR, WAIT_ADDR) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_ADDR, WAIT_ADDR);
    events[8] = int'(rp_ev_flush_store_load);
    events[9] = int'(rp_ev_flush_order);
    events[10] = replays(lp0_ev_replay, lp0_ev_wait, WAIT_PRED, WAIT_PRED) +
        replays(lp1_ev_replay, lp1_ev_wait, WAIT_PRED, WAIT_PRED);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < COUNTERS; slot++) shadow[slot] <= '0;
    end else begin
      for (int slot = 0; slot < COUNTERS; slot++) begin
        if (write_transfer && counter_slot(reg_req_addr) == slot) shadow[slot] <= reg_req_wdata;
        else shadow[slot] <= shadow[slot] + REG_DATA_W'(events[slot]);
      end
    end
  end

  // expected read data, registered like the response
  logic [REG_DATA_W-1:0] read_expected;
  logic [REG_DATA_W-1:0] read_expected_q;

  always_comb begin
    read_expected = '0;
    if (reg_req_addr == REG_CTRL)
      read_expected = {
        {(REG_DATA_W - 3) {1'b0}}, reg_coalesce_disable, reg_mdp_disable, reg_conservative
      };
    else if (reg_req_addr == REG_MDP_CLEAR) read_expected = reg_mdp_clear_interval;
    else if (reg_req_addr == REG_BUILD) read_expected = build_expected;
    else if (counter_slot(reg_req_addr) >= 0) read_expected = shadow[counter_slot(reg_req_addr)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_expected_q <= '0;
    else if (read_transfer) read_expected_q <= read_expected;
  end

  // reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_req_ready && !reg_rsp_valid)
  else $error("regs: ready or response valid high in reset");

  a_reset_values :
  assert property (@(posedge clk) !rst_n |->
      !reg_conservative && !reg_mdp_disable && !reg_coalesce_disable &&
      reg_mdp_clear_interval == MDP_CLEAR_RESET)
  else $error("regs: control outputs not at their reset values in reset");

  // one edge seen since reset
  logic after_first_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_first_edge <= 1'b0;
    else after_first_edge <= 1'b1;
  end

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) after_first_edge |-> reg_req_ready)
  else $error("regs: reg_req_ready low after reset");

  // handshake
  a_response_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_transfer |=> reg_rsp_valid)
  else $error("regs: no response in the cycle after a read transfer");

  a_response_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> $past(read_transfer))
  else $error("regs: response without a read transfer in the previous cycle");

  a_address_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> reg_req_addr[1:0] == 2'b00)
  else $error("regs: request offset %h is not a multiple of 4", $sampled(reg_req_addr));

  // read data and writes
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid |-> reg_rsp_rdata == read_expected_q)
  else
    $error("regs: read data %h, expected %h", $sampled(reg_rsp_rdata), $sampled(read_expected_q));

  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_transfer && reg_req_addr == REG_CTRL |=>
      reg_conservative == $past(
      reg_req_wdata[CTRL_CONSERVATIVE_BIT]
  ) && reg_mdp_disable == $past(
      reg_req_wdata[CTRL_MDP_DISABLE_BIT]
  ) && reg_coalesce_disable == $past(
      reg_req_wdata[CTRL_COALESCE_DISABLE_BIT]
  ))
  else $error("regs: CTRL write not applied");

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_transfer && reg_req_addr == REG_CTRL) |=>
      $stable(
      reg_conservative
  ) && $stable(
      reg_mdp_disable
  ) && $stable(
      reg_coalesce_disable
  ))
  else $error("regs: CTRL changed without a write");

  a_mdp_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_transfer && reg_req_addr == REG_MDP_CLEAR |=>
      reg_mdp_clear_interval == $past(
      reg_req_wdata
  ))
  else $error("regs: MDP_CLEAR write not applied");

  a_mdp_clear_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_transfer && reg_req_addr == REG_MDP_CLEAR) |=> $stable(
      reg_mdp_clear_interval
  ))
  else $error("regs: MDP_CLEAR changed without a write");

endmodule

bind chl_regs chl_regs_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES),
    .MDP_EN     (MDP_EN),
    .SB_COALESCE(SB_COALESCE)
) u_chl_regs_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .reg_req_valid         (reg_req_valid),
    .reg_req_ready         (reg_req_ready),
    .reg_req_addr          (reg_req_addr),
    .reg_req_write         (reg_req_write),
    .reg_req_wdata         (reg_req_wdata),
    .reg_rsp_valid         (reg_rsp_valid),
    .reg_rsp_rdata         (reg_rsp_rdata),
    .reg_conservative      (reg_conservative),
    .reg_mdp_disable       (reg_mdp_disable),
    .reg_coalesce_disable  (reg_coalesce_disable),
    .reg_mdp_clear_interval(reg_mdp_clear_interval),
    .sb_cm_fire            (sb_cm_fire),
    .cm_ld_cnt             (cm_ld_cnt),
    .sb_ev_stores          (sb_ev_stores),
    .lp0_ev_forward        (lp0_ev_forward),
    .lp0_ev_replay         (lp0_ev_replay),
    .lp0_ev_wait           (lp0_ev_wait),
    .lp1_ev_forward        (lp1_ev_forward),
    .lp1_ev_replay         (lp1_ev_replay),
    .lp1_ev_wait           (lp1_ev_wait),
    .rp_ev_flush_store_load(rp_ev_flush_store_load),
    .rp_ev_flush_order     (rp_ev_flush_order)
);
