module chl_l1d_regs_chk (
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
  input reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  input reg_rsp_valid;
  input [REG_DATA_W-1:0] reg_rsp_rdata;
  input [REG_DATA_W-1:0] reg_lr_hold;
  input l1d_err;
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

  localparam COUNTERS = 9;

  // build word from the parameters
  logic [REG_DATA_W-1:0] build_expected;

  always_comb begin
    build_expected = '0;
    build_expected[L1D_BUILD_SETS_LSB+:8] = 8'(L1D_SETS);
    build_expected[L1D_BUILD_WAYS_LSB+:8] = 8'(L1D_WAYS);
    build_expected[L1D_BUILD_MSHRS_LSB+:8] = 8'(L1D_MSHRS);
    build_expected[L1D_BUILD_WB_LSB+:4] = 4'(L1D_WB_ENTRIES);
    build_expected[L1D_BUILD_VERSION_LSB+:4] = L1D_BUILD_VERSION;
  end

  // transfers
  logic read_transfer;
  logic write_transfer;

  always_comb begin
    read_transfer  = reg_req_valid && reg_req_ready && !reg_req_write;
    write_transfer = reg_req_valid && reg_req_ready && reg_req_write;
  end

  // shadow counters, in map order from LOAD_HITS
  function automatic int counter_slot(input logic [REG_ADDR_W-1:0] addr);
    case (addr)
      L1R_CNT_LOAD_HITS: return 0;
      L1R_CNT_LOAD_MISSES: return 1;
      L1R_CNT_LOADS_REFUSED: return 2;
      L1R_CNT_STORE_WRITES: return 3;
      L1R_CNT_GETM: return 4;
      L1R_CNT_FILLS: return 5;
      L1R_CNT_WRITEBACKS: return 6;
      L1R_CNT_SNOOPS: return 7;
      L1R_CNT_SNOOP_DIRTY: return 8;
      default: return -1;
    endcase
  endfunction

  logic [REG_DATA_W-1:0] shadow[COUNTERS];
  int events[COUNTERS];
  int events_q[COUNTERS];

  always_comb begin
    events[0] = int'(ld0_ev_hit) + int'(ld1_ev_hit);
    events[1] = int'(ld0_ev_miss) + int'(ld1_ev_miss);
    events[2] = int'(ld0_ev_refused) + int'(ld1_ev_refused);
    events[3] = int'(st_ev_writes);
    events[4] = int'(ms_ev_getm);
    events[5] = int'(mt_ev_fill);
    events[6] = int'(mt_ev_writeback);
    events[7] = int'(mt_ev_snoop);
    events[8] = int'(mt_ev_snoop_dirty);
  end

  // an event of cycle N is added at the end of N+1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < COUNTERS; slot++) begin
        events_q[slot] <= 0;
        shadow[slot]   <= '0;
      end
    end else begin
      for (int slot = 0; slot < COUNTERS; slot++) begin
        events_q[slot] <= events[slot];
        if (write_transfer && counter_slot(reg_req_addr) == slot) shadow[slot] <= reg_req_wdata;
        else shadow[slot] <= shadow[slot] + events_q[slot];
      end
    end
  end

  // error log and lr hold
  logic dropped;
  logic overflow;
  logic [LINE_W-1:0] first_line;
  logic [REG_DATA_W-1:0] lr_hold;
  logic clear_dropped;
  logic clear_overflow;

  always_comb begin
    clear_dropped = write_transfer && reg_req_addr == L1R_ERR_STATUS &&
        reg_req_wdata[ERR_STORE_DROPPED_BIT];
    clear_overflow = write_transfer && reg_req_addr == L1R_ERR_STATUS &&
        reg_req_wdata[ERR_OVERFLOW_BIT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped <= 1'b0;
      overflow <= 1'b0;
      first_line <= '0;
      lr_hold <= LR_HOLD_RESET;
    end else begin
      if (clear_dropped) dropped <= 1'b0;
      if (clear_overflow) overflow <= 1'b0;
      if (st_err_valid) begin
        dropped <= 1'b1;
        if (dropped && !clear_dropped) overflow <= 1'b1;
        else first_line <= st_err_line;
      end
      if (write_transfer && reg_req_addr == L1R_LR_HOLD) lr_hold <= reg_req_wdata;
    end
  end

  // expected read data, registered like the response
  logic [REG_DATA_W-1:0] read_expected;
  logic [REG_DATA_W-1:0] read_expected_q;

  always_comb begin
    read_expected = '0;
    case (reg_req_addr)
      L1R_LR_HOLD: read_expected = lr_hold;
      L1R_ERR_STATUS: begin
        read_expected[ERR_STORE_DROPPED_BIT] = dropped;
        read_expected[ERR_OVERFLOW_BIT] = overflow;
      end
      L1R_ERR_LINE_LO: read_expected = first_line[REG_DATA_W-1:0];
      L1R_ERR_LINE_HI: read_expected = REG_DATA_W'(first_line >> REG_DATA_W);
      L1R_BUILD: read_expected = build_expected;
      default:
      if (counter_slot(reg_req_addr) >= 0) read_expected = shadow[counter_slot(reg_req_addr)];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_expected_q <= '0;
    else if (read_transfer) read_expected_q <= read_expected;
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_req_ready && !reg_rsp_valid && !l1d_err)
  else $error("chl_l1d_regs: ready, response valid or l1d_err high in reset");

  a_lr_hold_reset :
  assert property (@(posedge clk) !rst_n |-> reg_lr_hold == LR_HOLD_RESET)
  else $error("chl_l1d_regs: LR_HOLD not at its reset value in reset");

  // one edge seen since reset
  logic after_first_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_first_edge <= 1'b0;
    else after_first_edge <= 1'b1;
  end

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) after_first_edge |-> reg_req_ready)
  else $error("chl_l1d_regs: reg_req_ready low after reset");

  // handshake
  a_response_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_transfer |=> reg_rsp_valid)
  else $error("chl_l1d_regs: no response in the cycle after a read transfer");

  a_response_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> $past(read_transfer))
  else $error("chl_l1d_regs: response without a read transfer in the previous cycle");

  a_address_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> reg_req_addr[1:0] == 2'b00)
  else $error("chl_l1d_regs: request offset %h is not a multiple of 4", $sampled(reg_req_addr));

  // read data and state
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid |-> reg_rsp_rdata == read_expected_q)
  else
    $error(
        "chl_l1d_regs: read data %h, expected %h",
        $sampled(
            reg_rsp_rdata
        ),
        $sampled(
            read_expected_q
        )
    );

  a_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n) l1d_err == dropped)
  else $error("chl_l1d_regs: l1d_err %b, STORE_DROPPED %b", $sampled(l1d_err), dropped);

  a_lr_hold_value :
  assert property (@(posedge clk) disable iff (!rst_n) reg_lr_hold == lr_hold)
  else $error("chl_l1d_regs: reg_lr_hold %h, expected %h", $sampled(reg_lr_hold), lr_hold);

  // cases worth seeing
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) st_err_valid && dropped);

  c_clear_with_drop :
  cover property (@(posedge clk) disable iff (!rst_n) st_err_valid && clear_dropped);

endmodule

bind chl_l1d_regs chl_l1d_regs_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_req_valid(reg_req_valid),
    .reg_req_ready(reg_req_ready),
    .reg_req_addr(reg_req_addr),
    .reg_req_write(reg_req_write),
    .reg_req_wdata(reg_req_wdata),
    .reg_rsp_valid(reg_rsp_valid),
    .reg_rsp_rdata(reg_rsp_rdata),
    .reg_lr_hold(reg_lr_hold),
    .l1d_err(l1d_err),
    .st_err_valid(st_err_valid),
    .st_err_line(st_err_line),
    .ld0_ev_hit(ld0_ev_hit),
    .ld0_ev_miss(ld0_ev_miss),
    .ld0_ev_refused(ld0_ev_refused),
    .ld1_ev_hit(ld1_ev_hit),
    .ld1_ev_miss(ld1_ev_miss),
    .ld1_ev_refused(ld1_ev_refused),
    .st_ev_writes(st_ev_writes),
    .ms_ev_getm(ms_ev_getm),
    .mt_ev_fill(mt_ev_fill),
    .mt_ev_writeback(mt_ev_writeback),
    .mt_ev_snoop(mt_ev_snoop),
    .mt_ev_snoop_dirty(mt_ev_snoop_dirty)
);
