module chl_l1d_store (
    clk,
    rst_n,
    l1st0_valid,
    l1st0_ready,
    l1st0_addr,
    l1st0_data,
    l1st0_mask,
    l1st1_valid,
    l1st1_ready,
    l1st1_addr,
    l1st1_data,
    l1st1_mask,
    st_look_valid,
    st_look_set,
    st_look_tag,
    mt_look_valid_m0,
    mt_look_set_m0,
    tag_sh_hit,
    tag_sh_way,
    tag_sh_state,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_install_we_m2,
    mt_install_set_m2,
    mt_ma_valid,
    mt_ma_set,
    mt_grant_m1,
    at_write_next,
    at_write_next_bank,
    st_acq_valid,
    st_acq_line,
    ms_st_own,
    ms_st_id,
    ms_error,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    st_busy_valid,
    st_write_valid,
    st_write_set,
    st_write_way,
    st_write_bank,
    st_write_data,
    st_write_mask,
    st_err_valid,
    st_err_line,
    st_ev_writes
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input l1st0_valid;
  output l1st0_ready;
  input [DW_W-1:0] l1st0_addr;
  input [DATA_W-1:0] l1st0_data;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  output l1st1_ready;
  input [DW_W-1:0] l1st1_addr;
  input [DATA_W-1:0] l1st1_data;
  input [DW_BYTES-1:0] l1st1_mask;
  output st_look_valid;
  output [SET_W-1:0] st_look_set;
  output [TAG_W-1:0] st_look_tag;
  input mt_look_valid_m0;
  input [SET_W-1:0] mt_look_set_m0;
  input tag_sh_hit;
  input [WAY_W-1:0] tag_sh_way;
  input [STATE_W-1:0] tag_sh_state;
  input mt_state_we_m1;
  input [SET_W-1:0] mt_state_set_m1;
  input mt_install_we_m2;
  input [SET_W-1:0] mt_install_set_m2;
  input mt_ma_valid;
  input [SET_W-1:0] mt_ma_set;
  input mt_grant_m1;
  input at_write_next;
  input [BANK_W-1:0] at_write_next_bank;
  output st_acq_valid;
  output [LINE_W-1:0] st_acq_line;
  input [OWN_W-1:0] ms_st_own;
  input [MSHR_TAG_W-1:0] ms_st_id;
  input [L1D_MSHRS-1:0] ms_error;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  output [2-1:0] st_busy_valid;
  output [2-1:0] st_write_valid;
  output [2*SET_W-1:0] st_write_set;
  output [2*WAY_W-1:0] st_write_way;
  output [2*BANK_W-1:0] st_write_bank;
  output [2*DATA_W-1:0] st_write_data;
  output [2*DW_BYTES-1:0] st_write_mask;
  output st_err_valid;
  output [LINE_W-1:0] st_err_line;
  output [2-1:0] st_ev_writes;

  localparam LANES = 2;

  function owned;
    input [STATE_W-1:0] state;
    begin
      owned = (state == STATE_E) | (state == STATE_M);
    end
  endfunction

  function record_at;
    input [L1D_MSHRS-1:0] records;
    input [MSHR_TAG_W-1:0] id;
    integer entry;
    begin
      record_at = 1'b0;
      for (entry = 0; entry < L1D_MSHRS; entry = entry + 1) begin
        if (records[entry] && id == entry[MSHR_TAG_W-1:0]) record_at = 1'b1;
      end
    end
  endfunction

  reg st_run;
  reg [LANES-1:0] st_ready;

  // lookup result of each lane position
  reg [LANES-1:0] st_res_valid;
  reg [LANES*STATE_W-1:0] st_res_state;
  reg [LANES*WAY_W-1:0] st_res_way;
  reg [LANES*LINE_W-1:0] st_res_line;
  reg [LANES*BANK_W-1:0] st_res_bank;
  reg [LANES-1:0] st_res_error;

  // ownership waits of each lane position, and the record of an error verdict
  reg [LANES-1:0] st_wait_fill;
  reg [LANES*MSHR_TAG_W-1:0] st_wait_id;

  // lane payloads
  wire [LANES-1:0] lane_valid = {l1st1_valid, l1st0_valid};
  wire [LANES*LINE_W-1:0] lane_line = {
    l1st1_addr[DW_W-1:DW_IN_LINE_W], l1st0_addr[DW_W-1:DW_IN_LINE_W]
  };
  wire [LANES*BANK_W-1:0] lane_bank = {l1st1_addr[BANK_W-1:0], l1st0_addr[BANK_W-1:0]};

  // A ready registered on an error verdict is withdrawn in the cycle after a new miss took the
  // verdict's record, so that no payload is dropped after the take. Only a verdict's own ready is
  // withdrawn, because lane 1 is never ready beside a verdict of lane 0, so the busy banks and the
  // write strobes stay on the registered readies and keep the mshr flags off the array and load
  // ready paths.
  wire [LANES-1:0] record_fallen;
  wire [LANES-1:0] lane_ready;
  wire [LANES-1:0] lane_take = lane_valid & lane_ready;
  wire [LANES-1:0] lane_drop = lane_take & st_res_error;

  assign lane_ready = st_ready & ~record_fallen;
  assign l1st0_ready = lane_ready[0];
  assign l1st1_ready = lane_ready[1];

  // transfers
  assign st_busy_valid = st_ready;
  assign st_write_valid = lane_valid & st_ready & ~st_res_error;
  assign st_write_set = {st_res_line[LINE_W+:SET_W], st_res_line[0+:SET_W]};
  assign st_write_way = st_res_way;
  assign st_write_bank = st_res_bank;
  assign st_write_data = {l1st1_data, l1st0_data};
  assign st_write_mask = {l1st1_mask, l1st0_mask};
  assign st_ev_writes = {&st_write_valid, ^st_write_valid};

  // drops for the error log
  assign st_err_valid = |lane_drop;
  assign st_err_line = lane_drop[0] ? st_res_line[0+:LINE_W] : st_res_line[LINE_W+:LINE_W];

  // shared tag lookup, lane 0 first, one line for both lanes
  wire [LANES-1:0] st_need = lane_valid & ~st_res_valid & ~st_wait_fill;
  wire lane_same_line = lane_line[0+:LINE_W] == lane_line[LINE_W+:LINE_W];
  wire [LINE_W-1:0] look_line = st_need[0] ? lane_line[0+:LINE_W] : lane_line[LINE_W+:LINE_W];
  wire [STATE_W-1:0] look_state = tag_sh_hit ? tag_sh_state : STATE_I;
  wire [LANES-1:0] look_fill;

  assign st_look_valid = (|st_need) & ~mt_look_valid_m0;
  assign st_look_set   = look_line[SET_W-1:0];
  assign st_look_tag   = look_line[LINE_W-1:SET_W];
  assign look_fill[0]  = st_look_valid & st_need[0];
  assign look_fill[1]  = st_look_valid & st_need[1] & (~st_need[0] | lane_same_line);

  // ownership requests from registered results, lane 0 first
  wire [LANES-1:0] res_owned = {
    owned(st_res_state[STATE_W+:STATE_W]), owned(st_res_state[0+:STATE_W])
  };
  wire [LANES-1:0] res_asks = st_res_valid & ~res_owned & ~st_res_error;
  wire res_same_line = st_res_line[0+:LINE_W] == st_res_line[LINE_W+:LINE_W];

  // both positions take the answer when they hold one line, so that no line is asked for twice
  // on one lookup
  wire [LANES-1:0] st_ask = {res_asks[1] & (~res_asks[0] | res_same_line), res_asks[0]};
  wire own_taken = ms_st_own == OWN_TAKEN;
  wire own_error = ms_st_own == OWN_ERROR;
  wire taken_filled = mt_fill_valid_m2 & (mt_fill_id_m2 == ms_st_id);

  assign st_acq_valid = |res_asks;
  assign st_acq_line  = res_asks[0] ? st_res_line[0+:LINE_W] : st_res_line[LINE_W+:LINE_W];

  // each position after this cycle's lookup, answer, fill and tag writes
  // A tag write of the set ends the result and every wait, including a write in the lookup
  // cycle, because the lookup saw the tags before it. An error verdict also ends when its MSHR
  // is no longer an error record, and the payload is looked up again. The record is read from the
  // MSHR state register, because the allocation of the cycle settles too late for the readies.
  wire [LANES-1:0] cur_valid;
  wire [LANES*STATE_W-1:0] cur_state;
  wire [LANES*WAY_W-1:0] cur_way;
  wire [LANES*LINE_W-1:0] cur_line;
  wire [LANES*BANK_W-1:0] cur_bank;
  wire [LANES-1:0] cur_error;
  wire [LANES-1:0] cur_wait_fill;
  wire [LANES*MSHR_TAG_W-1:0] cur_wait_id;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire look = look_fill[lane];
      wire ask = st_ask[lane];
      wire [LINE_W-1:0] line = look ? lane_line[lane*LINE_W+:LINE_W] :
          st_res_line[lane*LINE_W+:LINE_W];
      wire [SET_W-1:0] set = line[SET_W-1:0];
      wire written = (mt_state_we_m1 & (mt_state_set_m1 == set)) |
          (mt_install_we_m2 & (mt_install_set_m2 == set));
      wire keep = lane_valid[lane] & ~written;
      wire [MSHR_TAG_W-1:0] wait_id = st_wait_id[lane*MSHR_TAG_W+:MSHR_TAG_W];
      wire filled = mt_fill_valid_m2 & (mt_fill_id_m2 == wait_id);

      assign record_fallen[lane] = st_res_error[lane] & ~record_at(ms_error, wait_id);

      // A retry looks the line up again at once instead of waiting for a fill, because the MSHRs
      // also answer retry while an entry waits for its GrantAck, which no fill announces.
      assign cur_valid[lane] = keep & (look | (st_res_valid[lane] & ~(ask & ~own_error) &
          ~record_fallen[lane]));
      assign cur_state[lane*STATE_W+:STATE_W] = look ? look_state :
          st_res_state[lane*STATE_W+:STATE_W];
      assign cur_way[lane*WAY_W+:WAY_W] = look ? tag_sh_way : st_res_way[lane*WAY_W+:WAY_W];
      assign cur_line[lane*LINE_W+:LINE_W] = line;
      assign cur_bank[lane*BANK_W+:BANK_W] = look ? lane_bank[lane*BANK_W+:BANK_W] :
          st_res_bank[lane*BANK_W+:BANK_W];
      assign cur_error[lane] = cur_valid[lane] & ~look & (st_res_error[lane] | (ask & own_error));
      assign cur_wait_fill[lane] = keep &
          ((st_wait_fill[lane] & ~filled) | (ask & own_taken & ~taken_filled));
      assign cur_wait_id[lane*MSHR_TAG_W+:MSHR_TAG_W] = ask ? ms_st_id : wait_id;
    end
  endgenerate

  // positions advance with the handshakes
  wire lanes_hold = ~lane_take[0];
  wire lanes_move = lane_take[0] & ~lane_take[1];
  wire [LANES-1:0] nxt_valid = lanes_hold ? cur_valid : {1'b0, lanes_move & cur_valid[1]};
  wire [LANES*STATE_W-1:0] nxt_state = lanes_hold ? cur_state :
      {cur_state[STATE_W+:STATE_W], cur_state[STATE_W+:STATE_W]};
  wire [LANES*WAY_W-1:0] nxt_way = lanes_hold ? cur_way :
      {cur_way[WAY_W+:WAY_W], cur_way[WAY_W+:WAY_W]};
  wire [LANES*LINE_W-1:0] nxt_line = lanes_hold ? cur_line :
      {cur_line[LINE_W+:LINE_W], cur_line[LINE_W+:LINE_W]};
  wire [LANES*BANK_W-1:0] nxt_bank = lanes_hold ? cur_bank :
      {cur_bank[BANK_W+:BANK_W], cur_bank[BANK_W+:BANK_W]};
  wire [LANES-1:0] nxt_error = lanes_hold ? cur_error : {1'b0, lanes_move & cur_error[1]};
  wire [LANES-1:0] nxt_wait_fill = lanes_hold ? cur_wait_fill :
      {1'b0, lanes_move & cur_wait_fill[1]};
  wire [LANES*MSHR_TAG_W-1:0] nxt_wait_id = lanes_hold ? cur_wait_id :
      {cur_wait_id[MSHR_TAG_W+:MSHR_TAG_W], cur_wait_id[MSHR_TAG_W+:MSHR_TAG_W]};

  // readies of the next cycle
  // MA and M0 of this cycle hold the ops of M0 and M1 in the next, a grant in M1 writes every
  // bank in the next cycle, and so does the atomic unit in its announced bank.
  wire [LANES-1:0] nxt_usable;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_usable
      wire [SET_W-1:0] set = nxt_line[lane*LINE_W+:SET_W];
      wire [BANK_W-1:0] bank = nxt_bank[lane*BANK_W+:BANK_W];
      wire set_busy = (mt_ma_valid & (mt_ma_set == set)) |
          (mt_look_valid_m0 & (mt_look_set_m0 == set));
      wire bank_busy = at_write_next & (at_write_next_bank == bank);
      wire writable = owned(nxt_state[lane*STATE_W+:STATE_W]) | nxt_error[lane];

      assign nxt_usable[lane] = nxt_valid[lane] & writable & ~set_busy & ~bank_busy;
    end
  endgenerate

  wire nxt_banks_differ = nxt_bank[0+:BANK_W] != nxt_bank[BANK_W+:BANK_W];
  wire [LANES-1:0] st_ready_next;

  // lane 1 waits beside an error verdict of lane 0, which also keeps the error log at one line a
  // cycle
  assign st_ready_next[0] = st_run & ~mt_grant_m1 & nxt_usable[0];
  assign st_ready_next[1] = st_ready_next[0] & nxt_usable[1] & nxt_banks_differ & ~nxt_error[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_run <= 1'b0;
      st_ready <= {LANES{1'b0}};
      st_res_valid <= {LANES{1'b0}};
      st_res_error <= {LANES{1'b0}};
      st_wait_fill <= {LANES{1'b0}};
    end else begin
      st_run <= 1'b1;
      st_ready <= st_ready_next;
      st_res_valid <= nxt_valid;
      st_res_error <= nxt_error;
      st_wait_fill <= nxt_wait_fill;
    end
  end

  // result fields, reset where they drive the array and the mshrs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_res_state <= {LANES * STATE_W{1'b0}};
      st_res_way   <= {LANES * WAY_W{1'b0}};
      st_res_line  <= {LANES * LINE_W{1'b0}};
      st_res_bank  <= {LANES * BANK_W{1'b0}};
    end else begin
      st_res_state <= nxt_state;
      st_res_way   <= nxt_way;
      st_res_line  <= nxt_line;
      st_res_bank  <= nxt_bank;
    end
  end

  always @(posedge clk) begin
    st_wait_id <= nxt_wait_id;
  end

endmodule
