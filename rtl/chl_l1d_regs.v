module chl_l1d_regs (
    clk,
    rst_n,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata,
    reg_lr_hold,
    l1d_err,
    st_err_valid,
    st_err_line,
    ld0_ev_hit,
    ld0_ev_miss,
    ld0_ev_refused,
    ld1_ev_hit,
    ld1_ev_miss,
    ld1_ev_refused,
    st_ev_writes,
    ms_ev_getm,
    mt_ev_fill,
    mt_ev_writeback,
    mt_ev_snoop,
    mt_ev_snoop_dirty
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input reg_req_valid;
  output reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  output reg_rsp_valid;
  output [REG_DATA_W-1:0] reg_rsp_rdata;
  output [REG_DATA_W-1:0] reg_lr_hold;
  output l1d_err;
  input st_err_valid;
  input [LINE_W-1:0] st_err_line;
  input ld0_ev_hit;
  input ld0_ev_miss;
  input ld0_ev_refused;
  input ld1_ev_hit;
  input ld1_ev_miss;
  input ld1_ev_refused;
  input [2-1:0] st_ev_writes;
  input ms_ev_getm;
  input mt_ev_fill;
  input mt_ev_writeback;
  input mt_ev_snoop;
  input mt_ev_snoop_dirty;

  localparam EVENT_W = 2;
  localparam COUNTERS = 9;
  localparam BUILD_FIELD_W = 8;
  localparam BUILD_WB_W = 4;
  localparam BUILD_VERSION_W = 4;
  localparam ERR_W = 2;
  localparam LINE_LO_W = REG_DATA_W;
  localparam LINE_HI_W = LINE_W - LINE_LO_W;

  localparam [BUILD_FIELD_W-1:0] BUILD_SETS = L1D_SETS[BUILD_FIELD_W-1:0];
  localparam [BUILD_FIELD_W-1:0] BUILD_WAYS = L1D_WAYS[BUILD_FIELD_W-1:0];
  localparam [BUILD_FIELD_W-1:0] BUILD_MSHRS = L1D_MSHRS[BUILD_FIELD_W-1:0];
  localparam [BUILD_WB_W-1:0] BUILD_WB = L1D_WB_ENTRIES[BUILD_WB_W-1:0];
  localparam [REG_DATA_W-1:0] BUILD_WORD =
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_SETS} << L1D_BUILD_SETS_LSB) |
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_WAYS} << L1D_BUILD_WAYS_LSB) |
      ({{(REG_DATA_W - BUILD_FIELD_W) {1'b0}}, BUILD_MSHRS} << L1D_BUILD_MSHRS_LSB) |
      ({{(REG_DATA_W - BUILD_WB_W) {1'b0}}, BUILD_WB} << L1D_BUILD_WB_LSB) |
      ({{(REG_DATA_W - BUILD_VERSION_W) {1'b0}}, L1D_BUILD_VERSION} << L1D_BUILD_VERSION_LSB);

  // counter offsets, lowest counter first
  localparam [COUNTERS*REG_ADDR_W-1:0] COUNTER_OFFSETS = {
    L1R_CNT_SNOOP_DIRTY,
    L1R_CNT_SNOOPS,
    L1R_CNT_WRITEBACKS,
    L1R_CNT_FILLS,
    L1R_CNT_GETM,
    L1R_CNT_STORE_WRITES,
    L1R_CNT_LOADS_REFUSED,
    L1R_CNT_LOAD_MISSES,
    L1R_CNT_LOAD_HITS
  };

  reg reg_req_ready_q;
  reg reg_rsp_valid_q;
  reg [REG_DATA_W-1:0] reg_rsp_rdata_q;
  reg [REG_DATA_W-1:0] lr_hold;
  reg [ERR_W-1:0] err_status;
  reg [LINE_W-1:0] err_line;
  wire [COUNTERS*REG_DATA_W-1:0] counter_value;

  // request decode
  wire reg_transfer = reg_req_valid & reg_req_ready_q;
  wire reg_write = reg_transfer & reg_req_write;
  wire reg_read = reg_transfer & ~reg_req_write;
  wire hit_lr_hold = (reg_req_addr == L1R_LR_HOLD);
  wire hit_err_status = (reg_req_addr == L1R_ERR_STATUS);
  wire hit_err_line_lo = (reg_req_addr == L1R_ERR_LINE_LO);
  wire hit_err_line_hi = (reg_req_addr == L1R_ERR_LINE_HI);
  wire hit_build = (reg_req_addr == L1R_BUILD);

  // events of this cycle, two of a kind at most
  wire [COUNTERS*EVENT_W-1:0] counter_events = {
    {1'b0, mt_ev_snoop_dirty},
    {1'b0, mt_ev_snoop},
    {1'b0, mt_ev_writeback},
    {1'b0, mt_ev_fill},
    {1'b0, ms_ev_getm},
    st_ev_writes,
    {1'b0, ld0_ev_refused} + {1'b0, ld1_ev_refused},
    {1'b0, ld0_ev_miss} + {1'b0, ld1_ev_miss},
    {1'b0, ld0_ev_hit} + {1'b0, ld1_ev_hit}
  };

  // events are registered before the add, because the load pipe outcomes arrive late in their
  // cycle
  reg [COUNTERS*EVENT_W-1:0] counter_events_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_events_q <= {(COUNTERS * EVENT_W) {1'b0}};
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
          value <= value + {{(REG_DATA_W - EVENT_W) {1'b0}}, counter_events_q[counter*EVENT_W+:EVENT_W]};
        end
      end

      assign counter_value[counter*REG_DATA_W+:REG_DATA_W] = value & {REG_DATA_W{hit}};
    end
  endgenerate

  // error log. A clear applies before a drop of the same cycle, which is then logged as the
  // first drop with its line.
  wire [ERR_W-1:0] err_clear = (reg_write & hit_err_status) ? reg_req_wdata[ERR_W-1:0] :
      {ERR_W{1'b0}};
  wire err_kept = err_status[ERR_STORE_DROPPED_BIT] & ~err_clear[ERR_STORE_DROPPED_BIT];
  wire err_first = st_err_valid & ~err_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status <= {ERR_W{1'b0}};
      err_line   <= {LINE_W{1'b0}};
    end else begin
      err_status[ERR_STORE_DROPPED_BIT] <= err_kept | st_err_valid;
      err_status[ERR_OVERFLOW_BIT] <= (err_status[ERR_OVERFLOW_BIT] &
          ~err_clear[ERR_OVERFLOW_BIT]) | (st_err_valid & err_kept);
      if (err_first) err_line <= st_err_line;
    end
  end

  assign l1d_err = err_status[ERR_STORE_DROPPED_BIT];

  // read data
  reg [REG_DATA_W-1:0] read_data;
  integer index;

  always @* begin
    read_data = {REG_DATA_W{1'b0}};
    if (hit_lr_hold) read_data = read_data | lr_hold;
    if (hit_err_status) read_data = read_data | {{(REG_DATA_W - ERR_W) {1'b0}}, err_status};
    if (hit_err_line_lo) read_data = read_data | err_line[LINE_LO_W-1:0];
    if (hit_err_line_hi)
      read_data = read_data | {{(REG_DATA_W - LINE_HI_W) {1'b0}}, err_line[LINE_W-1:LINE_LO_W]};
    if (hit_build) read_data = read_data | BUILD_WORD;
    for (index = 0; index < COUNTERS; index = index + 1) begin
      read_data = read_data | counter_value[index*REG_DATA_W+:REG_DATA_W];
    end
  end

  // lr hold and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_ready_q <= 1'b0;
      reg_rsp_valid_q <= 1'b0;
      reg_rsp_rdata_q <= {REG_DATA_W{1'b0}};
      lr_hold <= LR_HOLD_RESET;
    end else begin
      reg_req_ready_q <= 1'b1;
      reg_rsp_valid_q <= reg_read;
      if (reg_read) reg_rsp_rdata_q <= read_data;
      if (reg_write & hit_lr_hold) lr_hold <= reg_req_wdata;
    end
  end

  assign reg_req_ready = reg_req_ready_q;
  assign reg_rsp_valid = reg_rsp_valid_q;
  assign reg_rsp_rdata = reg_rsp_rdata_q;
  assign reg_lr_hold   = lr_hold;

endmodule
