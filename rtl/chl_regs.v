module chl_regs (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_conservative_next,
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

  // register port
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;

  // control
  output reg_conservative_next;
  output reg_mdp_disable;
  output reg_coalesce_disable;
  output [REG_DATA_W-1:0] reg_mdp_clear_interval;

  // events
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


  localparam CTRL_W = 3;
  localparam BUILD_FIELD_W = 8;
  localparam COUNTERS = 11;

  localparam [BUILD_FIELD_W-1:0] BUILD_LQ = LQ_ENTRIES[BUILD_FIELD_W-1:0];
  localparam [BUILD_FIELD_W-1:0] BUILD_SQ = SQ_ENTRIES[BUILD_FIELD_W-1:0];
  localparam [BUILD_FIELD_W-1:0] BUILD_SB = SB_ENTRIES[BUILD_FIELD_W-1:0];
  localparam [REG_DATA_W-1:0] BUILD_WORD =
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_LQ} << BUILD_LQ_LSB) |
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_SQ} << BUILD_SQ_LSB) |
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_SB} << BUILD_SB_LSB) |
      ({{(REG_DATA_W - 1) {1'b0}}, MDP_EN != 0} << BUILD_MDP_EN_BIT) |
      ({{(REG_DATA_W - 1) {1'b0}}, SB_COALESCE != 0} << BUILD_COALESCE_BIT) |
      ({{(REG_DATA_W - 4) {1'b0}}, BUILD_VERSION} << BUILD_VERSION_LSB);

  // counter offsets, lowest counter first
  localparam [COUNTERS*REG_ADDR_W-1:0] COUNTER_OFFSETS = {
    REG_CNT_PRED_WAIT,
    REG_CNT_FLUSH_ORDER,
    REG_CNT_FLUSH_STORE_LOAD,
    REG_CNT_REPLAY_ADDR,
    REG_CNT_REPLAY_OVERLAP,
    REG_CNT_REPLAY_BANK,
    REG_CNT_REPLAY_MISS,
    REG_CNT_REPLAY_DATA,
    REG_CNT_FORWARDS,
    REG_CNT_STORES,
    REG_CNT_LOADS
  };

  reg reg_req_ready_q;
  reg reg_rsp_valid_q;
  reg [REG_DATA_W-1:0] reg_rsp_rdata_q;
  reg [CTRL_W-1:0] ctrl;
  reg [REG_DATA_W-1:0] mdp_clear;
  wire [COUNTERS*REG_DATA_W-1:0] counter_value;

  // request decode
  wire reg_transfer = reg_req_valid & reg_req_ready_q;
  wire reg_write = reg_transfer & reg_req_write;
  wire reg_read = reg_transfer & ~reg_req_write;
  wire hit_ctrl = (reg_req_addr == REG_CTRL);
  wire hit_mdp_clear = (reg_req_addr == REG_MDP_CLEAR);
  wire hit_build = (reg_req_addr == REG_BUILD);

  // events of this cycle, two pipes at most
  wire lp0_replay_data = lp0_ev_replay & (lp0_ev_wait == WAIT_DATA);
  wire lp1_replay_data = lp1_ev_replay & (lp1_ev_wait == WAIT_DATA);
  wire lp0_replay_miss = lp0_ev_replay &
      ((lp0_ev_wait == WAIT_FILL) | (lp0_ev_wait == WAIT_ANY_FILL));
  wire lp1_replay_miss = lp1_ev_replay &
      ((lp1_ev_wait == WAIT_FILL) | (lp1_ev_wait == WAIT_ANY_FILL));
  wire lp0_replay_bank = lp0_ev_replay & (lp0_ev_wait == WAIT_NONE);
  wire lp1_replay_bank = lp1_ev_replay & (lp1_ev_wait == WAIT_NONE);
  wire lp0_replay_overlap = lp0_ev_replay &
      ((lp0_ev_wait == WAIT_COMMIT) | (lp0_ev_wait == WAIT_DRAIN));
  wire lp1_replay_overlap = lp1_ev_replay &
      ((lp1_ev_wait == WAIT_COMMIT) | (lp1_ev_wait == WAIT_DRAIN));
  wire lp0_replay_addr = lp0_ev_replay & (lp0_ev_wait == WAIT_ADDR);
  wire lp1_replay_addr = lp1_ev_replay & (lp1_ev_wait == WAIT_ADDR);
  wire lp0_pred_wait = lp0_ev_replay & (lp0_ev_wait == WAIT_PRED);
  wire lp1_pred_wait = lp1_ev_replay & (lp1_ev_wait == WAIT_PRED);

  wire [COUNTERS*CNT2_W-1:0] counter_events = {
    {1'b0, lp0_pred_wait} + {1'b0, lp1_pred_wait},
    {1'b0, rp_ev_flush_order},
    {1'b0, rp_ev_flush_store_load},
    {1'b0, lp0_replay_addr} + {1'b0, lp1_replay_addr},
    {1'b0, lp0_replay_overlap} + {1'b0, lp1_replay_overlap},
    {1'b0, lp0_replay_bank} + {1'b0, lp1_replay_bank},
    {1'b0, lp0_replay_miss} + {1'b0, lp1_replay_miss},
    {1'b0, lp0_replay_data} + {1'b0, lp1_replay_data},
    {1'b0, lp0_ev_forward} + {1'b0, lp1_ev_forward},
    sb_ev_stores,
    sb_cm_fire ? cm_ld_cnt : {CNT2_W{1'b0}}
  };

  // events are registered before the add, because the pipe outcomes arrive late in their cycle
  reg [COUNTERS*CNT2_W-1:0] counter_events_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_events_q <= {(COUNTERS * CNT2_W) {1'b0}};
    end else begin
      counter_events_q <= counter_events;
    end
  end

  // counters
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg [REG_DATA_W-1:0] value;
      wire hit = (reg_req_addr == COUNTER_OFFSETS[counter*REG_ADDR_W+:REG_ADDR_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value <= {REG_DATA_W{1'b0}};
        end else if (reg_write & hit) begin
          value <= reg_req_wdata;
        end else begin
          value <= value + {{(REG_DATA_W - CNT2_W) {1'b0}}, counter_events_q[counter*CNT2_W+:CNT2_W]};
        end
      end

      assign counter_value[counter*REG_DATA_W+:REG_DATA_W] = value & {REG_DATA_W{hit}};
    end
  endgenerate

  // read data
  reg [REG_DATA_W-1:0] read_data;
  integer index;

  always @* begin
    read_data = {REG_DATA_W{1'b0}};
    if (hit_ctrl) read_data = read_data | {{(REG_DATA_W - CTRL_W) {1'b0}}, ctrl};
    if (hit_mdp_clear) read_data = read_data | mdp_clear;
    if (hit_build) read_data = read_data | BUILD_WORD;
    for (index = 0; index < COUNTERS; index = index + 1) begin
      read_data = read_data | counter_value[index*REG_DATA_W+:REG_DATA_W];
    end
  end

  // control registers and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_ready_q <= 1'b0;
      reg_rsp_valid_q <= 1'b0;
      reg_rsp_rdata_q <= {REG_DATA_W{1'b0}};
      ctrl <= {CTRL_W{1'b0}};
      mdp_clear <= MDP_CLEAR_RESET;
    end else begin
      reg_req_ready_q <= 1'b1;
      reg_rsp_valid_q <= reg_read;
      if (reg_read) reg_rsp_rdata_q <= read_data;
      if (reg_write & hit_ctrl) ctrl <= reg_req_wdata[CTRL_W-1:0];
      if (reg_write & hit_mdp_clear) mdp_clear <= reg_req_wdata;
    end
  end

  assign reg_req_ready = reg_req_ready_q;
  assign reg_rsp_valid = reg_rsp_valid_q;
  assign reg_rsp_rdata = reg_rsp_rdata_q;

  wire reg_conservative = ctrl[CTRL_CONSERVATIVE_BIT];

  // a load in S0 takes the mode of the cycle after, so that a write applies to every load that
  // enters S1 after it
  assign reg_conservative_next = (reg_write & hit_ctrl) ? reg_req_wdata[CTRL_CONSERVATIVE_BIT] :
      reg_conservative;
  assign reg_mdp_disable = ctrl[CTRL_MDP_DISABLE_BIT];
  assign reg_coalesce_disable = ctrl[CTRL_COALESCE_DISABLE_BIT];
  assign reg_mdp_clear_interval = mdp_clear;

endmodule
