module chl_l1d_store_chk (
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
    st_ev_writes,
    st_ready_next,
    st_res_valid,
    st_res_state,
    st_res_way,
    st_res_line,
    st_res_bank,
    st_res_error,
    st_wait_fill
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input l1st0_valid;
  input l1st0_ready;
  input [DW_W-1:0] l1st0_addr;
  input [DATA_W-1:0] l1st0_data;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  input l1st1_ready;
  input [DW_W-1:0] l1st1_addr;
  input [DATA_W-1:0] l1st1_data;
  input [DW_BYTES-1:0] l1st1_mask;
  input st_look_valid;
  input [SET_W-1:0] st_look_set;
  input [TAG_W-1:0] st_look_tag;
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
  input st_acq_valid;
  input [LINE_W-1:0] st_acq_line;
  input [OWN_W-1:0] ms_st_own;
  input [MSHR_TAG_W-1:0] ms_st_id;
  input [L1D_MSHRS-1:0] ms_error;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input [2-1:0] st_busy_valid;
  input [2-1:0] st_write_valid;
  input [2*SET_W-1:0] st_write_set;
  input [2*WAY_W-1:0] st_write_way;
  input [2*BANK_W-1:0] st_write_bank;
  input [2*DATA_W-1:0] st_write_data;
  input [2*DW_BYTES-1:0] st_write_mask;
  input st_err_valid;
  input [LINE_W-1:0] st_err_line;
  input [2-1:0] st_ev_writes;
  input [2-1:0] st_ready_next;
  input [2-1:0] st_res_valid;
  input [2*STATE_W-1:0] st_res_state;
  input [2*WAY_W-1:0] st_res_way;
  input [2*LINE_W-1:0] st_res_line;
  input [2*BANK_W-1:0] st_res_bank;
  input [2-1:0] st_res_error;
  input [2-1:0] st_wait_fill;

  localparam LANES = 2;

  // error records that the answers name, until their MSHR is no longer an error record
  // A new miss that takes a record in cycle N clears the MSHR's error flag at the end of N. A record
  // answers while the flag is high, so a drop is allowed up to N and a ready on the record's
  // verdict is withdrawn in N+1.
  logic [L1D_MSHRS-1:0] record_live;
  logic [LINE_W-1:0] record_line[L1D_MSHRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_live <= '0;
    end else begin
      for (int entry = 0; entry < L1D_MSHRS; entry++) begin
        if (!ms_error[entry]) record_live[entry] <= 1'b0;
        else if (st_acq_valid && ms_st_own == OWN_ERROR && int'(ms_st_id) == entry)
          record_live[entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      if (st_acq_valid && ms_st_own == OWN_ERROR && int'(ms_st_id) == entry)
        record_line[entry] <= st_acq_line;
    end
  end

  // lanes by position
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0] lane_take;
  logic [LINE_W-1:0] lane_line[LANES];
  logic [BANK_W-1:0] lane_bank[LANES];
  logic [LINE_W-1:0] res_line[LANES];
  logic [SET_W-1:0] res_set[LANES];
  logic [BANK_W-1:0] res_bank[LANES];
  logic [LANES-1:0] res_owned;
  logic [LANES-1:0] lane_drop;
  logic [LANES-1:0] acq_owned;
  logic [LANES-1:0] acq_asked;
  logic lane0_free;
  logic [LANES-1:0] verdict_record;
  logic [LANES-1:0] verdict_record_ends;
  logic [LANES-1:0] verdict_stands;
  logic [LANES-1:0] verdict_fallen;
  logic [LANES-1:0] withdrawn;
  logic drop_record;

  always_comb begin
    lane_valid = {l1st1_valid, l1st0_valid};
    lane_ready = {l1st1_ready, l1st0_ready};
    lane_take = lane_valid & lane_ready;
    lane_line[0] = l1st0_addr[DW_W-1:DW_IN_LINE_W];
    lane_line[1] = l1st1_addr[DW_W-1:DW_IN_LINE_W];
    lane_bank[0] = l1st0_addr[BANK_W-1:0];
    lane_bank[1] = l1st1_addr[BANK_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      res_line[lane] = st_res_line[lane*LINE_W+:LINE_W];
      res_set[lane] = st_write_set[lane*SET_W+:SET_W];
      res_bank[lane] = st_write_bank[lane*BANK_W+:BANK_W];
      res_owned[lane] = st_res_state[lane*STATE_W+:STATE_W] inside {STATE_E, STATE_M};
      acq_owned[lane] = st_res_valid[lane] && res_owned[lane] && res_line[lane] == st_acq_line;
      acq_asked[lane] = st_res_valid[lane] && !res_owned[lane] && !st_res_error[lane] &&
          res_line[lane] == st_acq_line;
    end
    lane_drop = lane_take & st_res_error;

    // standing records of the result lines and of the dropped line
    verdict_record = '0;
    verdict_record_ends = '0;
    verdict_stands = '0;
    drop_record = 1'b0;
    for (int entry = 0; entry < L1D_MSHRS; entry++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (record_live[entry] && record_line[entry] == res_line[lane]) begin
          verdict_record[lane] = 1'b1;
          if (ms_error[entry]) verdict_stands[lane] = 1'b1;
          else verdict_record_ends[lane] = 1'b1;
        end
      end
      if (record_live[entry] && ms_error[entry] && record_line[entry] == st_err_line)
        drop_record = 1'b1;
    end

    // readies withdrawn on a verdict whose record has fallen, lane 1 also with lane 0
    verdict_fallen = st_res_error & ~verdict_stands;
    withdrawn = {verdict_fallen != '0, verdict_fallen[0]};

    // a held lane 0 result that nothing blocks in the next cycle
    lane0_free = l1st0_valid && !lane_take[0] && st_res_valid[0] &&
        (res_owned[0] || (st_res_error[0] && !verdict_record_ends[0])) && !mt_grant_m1 &&
        !(mt_ma_valid && mt_ma_set == res_set[0]) &&
        !(mt_look_valid_m0 && mt_look_set_m0 == res_set[0]) &&
        !(mt_state_we_m1 && mt_state_set_m1 == res_set[0]) &&
        !(mt_install_we_m2 && mt_install_set_m2 == res_set[0]) &&
        !(at_write_next && at_write_next_bank == res_bank[0]);
  end

  // operations of the previous cycle
  // An op in MA or M0 then is in M0 or M1 now, a grant in M1 then fills every bank now, an
  // announced atomic write happens now, and a tag write then ended every result of its set.
  logic ma_last;
  logic [SET_W-1:0] ma_set_last;
  logic m0_last;
  logic [SET_W-1:0] m0_set_last;
  logic grant_last;
  logic atomic_last;
  logic [BANK_W-1:0] atomic_bank_last;
  logic state_write_last;
  logic [SET_W-1:0] state_set_last;
  logic install_last;
  logic [SET_W-1:0] install_set_last;
  logic [LANES-1:0] ready_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_last <= 1'b0;
      m0_last <= 1'b0;
      grant_last <= 1'b0;
      atomic_last <= 1'b0;
      state_write_last <= 1'b0;
      install_last <= 1'b0;
      ready_rise <= '0;
    end else begin
      ma_last <= mt_ma_valid;
      m0_last <= mt_look_valid_m0;
      grant_last <= mt_grant_m1;
      atomic_last <= at_write_next;
      state_write_last <= mt_state_we_m1;
      install_last <= mt_install_we_m2;
      ready_rise <= st_ready_next;
    end
  end

  always_ff @(posedge clk) begin
    ma_set_last <= mt_ma_set;
    m0_set_last <= mt_look_set_m0;
    atomic_bank_last <= at_write_next_bank;
    state_set_last <= mt_state_set_m1;
    install_set_last <= mt_install_set_m2;
  end

  // lane rules of the store buffer, which the results follow
  a_lsq_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_valid |-> l1st0_valid)
  else $error("chl_l1d_store: lane 1 valid without lane 0");

  a_lsq_lane0_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1st0_valid && !l1st0_ready |=> l1st0_valid && $stable(
      l1st0_addr
  ))
  else $error("chl_l1d_store: lane 0 payload left or changed before it was taken");

  a_lsq_lane1_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1st1_valid && !lane_take[0] |=> l1st1_valid && $stable(
      l1st1_addr
  ))
  else $error("chl_l1d_store: lane 1 payload left or changed without a lane 0 transfer");

  a_lsq_lane1_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lane_take[0] && l1st1_valid && !lane_take[1] |=>
                   l1st0_valid && l1st0_addr == $past(
      l1st1_addr
  ))
  else $error("chl_l1d_store: lane 1 payload did not move to lane 0 after a lane 0 transfer alone");

  // readies
  a_lane1_ready_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_ready |-> l1st0_ready)
  else $error("chl_l1d_store: l1st1_ready high while l1st0_ready is low");

  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ready == (ready_rise & ~withdrawn))
  else $error("chl_l1d_store: a lane ready is not the registered decision less the withdrawals");

  a_ready_steady :
  assert property (@(negedge clk) disable iff (!rst_n) lane_ready == (ready_rise & ~withdrawn))
  else $error("chl_l1d_store: a lane ready changed between clock edges");

  a_lane0_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) lane0_free |=> l1st0_ready || withdrawn[0])
  else $error("chl_l1d_store: lane 0 not ready although its result is writable and unblocked");

  // The busy banks stay on the registered readies, so a load of the bank is also refused in a
  // cycle whose ready is withdrawn.
  a_busy_ready :
  assert property (@(posedge clk) disable iff (!rst_n) st_busy_valid == ready_rise)
  else $error("chl_l1d_store: st_busy_valid differs from the registered lane readies");

  a_busy_covers_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_ready & ~st_busy_valid) == '0)
  else $error("chl_l1d_store: a lane is ready without its busy bank");

  a_busy_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_busy_valid[1] |-> res_bank[0] != res_bank[1])
  else $error("chl_l1d_store: both lanes ready on bank %0d", res_bank[0]);

  a_busy_fill :
  assert property (@(posedge clk) disable iff (!rst_n) st_busy_valid != '0 |-> !grant_last)
  else $error("chl_l1d_store: a lane is ready in the fill cycle of a grant");

  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_ready_result :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lane_ready[lane] |-> lane_valid[lane] && st_res_valid[lane] &&
                       (res_owned[lane] || st_res_error[lane]))
      else $error("chl_l1d_store: lane %0d ready without a writable result", lane);

      a_result_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
                       st_res_valid[lane] |-> lane_valid[lane] &&
                       res_line[lane] == lane_line[lane] && res_bank[lane] == lane_bank[lane] &&
                       res_set[lane] == lane_line[lane][SET_W-1:0])
      else $error("chl_l1d_store: lane %0d result belongs to another payload", lane);

      a_result_or_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(st_res_valid[lane] && st_wait_fill[lane]))
      else $error("chl_l1d_store: lane %0d holds a result and a wait at once", lane);

      a_write_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
                       st_write_valid[lane] |-> lane_take[lane] && res_owned[lane] &&
                       !st_res_error[lane])
      else $error("chl_l1d_store: lane %0d writes without a transfer on a line in E or M", lane);

      a_write_quiet_set :
      assert property (@(posedge clk) disable iff (!rst_n)
                       st_busy_valid[lane] |-> !(ma_last && ma_set_last == res_set[lane]) &&
                       !(m0_last && m0_set_last == res_set[lane]))
      else
        $error(
            "chl_l1d_store: lane %0d ready on set %0d with an operation in M0 or M1",
            lane,
            res_set[lane]
        );

      a_write_unchanged_set :
      assert property (@(posedge clk) disable iff (!rst_n)
                       st_busy_valid[lane] |->
                       !(state_write_last && state_set_last == res_set[lane]) &&
                       !(install_last && install_set_last == res_set[lane]))
      else
        $error(
            "chl_l1d_store: lane %0d ready on set %0d after a tag write of the set",
            lane,
            res_set[lane]
        );

      a_write_atomic_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
                       st_busy_valid[lane] |-> !(atomic_last && atomic_bank_last == res_bank[lane]))
      else
        $error(
            "chl_l1d_store: lane %0d ready on bank %0d of an atomic write", lane, res_bank[lane]
        );

      a_verdict_on_record :
      assert property (@(posedge clk) disable iff (!rst_n) st_res_error[lane] |-> verdict_record[lane])
      else $error("chl_l1d_store: lane %0d keeps an error verdict without a standing record", lane);

      a_no_take_withdrawn :
      assert property (@(posedge clk) disable iff (!rst_n) lane_take[lane] |-> !withdrawn[lane])
      else $error("chl_l1d_store: lane %0d transferred on a withdrawn ready", lane);

      a_transfer_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lane_take[lane] |-> st_write_valid[lane] != lane_drop[lane])
      else $error("chl_l1d_store: lane %0d transfer neither written nor dropped", lane);
    end
  endgenerate

  // drops, events, lookups and ownership requests
  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) lane_drop != 2'b11)
  else $error("chl_l1d_store: both lanes drop in one cycle");

  a_drop_log :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_err_valid == (lane_drop != '0) &&
                   (!st_err_valid || st_err_line == (lane_drop[0] ? res_line[0] : res_line[1])))
  else $error("chl_l1d_store: st_err_valid or st_err_line differs from the dropped transfer");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) st_ev_writes == $countones(st_write_valid))
  else $error("chl_l1d_store: st_ev_writes differs from the lane writes");

  a_look_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) st_look_valid |-> !mt_look_valid_m0)
  else $error("chl_l1d_store: store lookup beside a lookup of M0");

  a_acquire_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) st_acq_valid |-> acq_owned == '0)
  else $error("chl_l1d_store: ownership asked for a line whose result is in E or M");

  a_acquire_from_result :
  assert property (@(posedge clk) disable iff (!rst_n) st_acq_valid |-> acq_asked != '0)
  else $error("chl_l1d_store: ownership asked without a result of the line since its last lookup");

  // drops only on a standing record
  a_drop_on_standing_record :
  assert property (@(posedge clk) disable iff (!rst_n) st_err_valid |-> drop_record)
  else
    $error(
        "chl_l1d_store: line %h dropped after its error record was taken or without one",
        $sampled(
            st_err_line
        )
    );

  // from the second edge of a reset, so that a reset held from time zero has taken effect
  logic reset_held;

  always_ff @(posedge clk) reset_held <= !rst_n;

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n && reset_held |-> lane_ready == '0 && st_write_valid == '0)
  else $error("chl_l1d_store: a lane is ready in reset");

  c_lane0_alone :
  cover property (@(posedge clk) disable iff (!rst_n) lane_take == 2'b01 && l1st1_valid);

  c_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) lane_take == 2'b11);

  c_one_lookup_both :
  cover property (@(posedge clk) disable iff (!rst_n)
                  st_look_valid && st_res_valid == '0 && l1st1_valid &&
                  lane_line[0] == lane_line[1]);

  c_acquire_taken :
  cover property (@(posedge clk) disable iff (!rst_n) st_acq_valid && ms_st_own == OWN_TAKEN);

  c_acquire_retry :
  cover property (@(posedge clk) disable iff (!rst_n) st_acq_valid && ms_st_own == OWN_RETRY);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) st_err_valid);

  c_held_by_set :
  cover property (@(posedge clk) disable iff (!rst_n)
                  l1st0_valid && st_res_valid[0] && res_owned[0] && !l1st0_ready &&
                  (ma_last && ma_set_last == res_set[0]));

  c_verdict_record_taken :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fallen != '0);

  c_ready_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
                  lane_valid[0] && st_busy_valid[0] && withdrawn[0]);

  c_write_in_ma :
  cover property (@(posedge clk) disable iff (!rst_n)
                  st_write_valid[0] && mt_ma_valid && mt_ma_set == res_set[0]);

endmodule

bind chl_l1d_store chl_l1d_store_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .l1st0_valid(l1st0_valid),
    .l1st0_ready(l1st0_ready),
    .l1st0_addr(l1st0_addr),
    .l1st0_data(l1st0_data),
    .l1st0_mask(l1st0_mask),
    .l1st1_valid(l1st1_valid),
    .l1st1_ready(l1st1_ready),
    .l1st1_addr(l1st1_addr),
    .l1st1_data(l1st1_data),
    .l1st1_mask(l1st1_mask),
    .st_look_valid(st_look_valid),
    .st_look_set(st_look_set),
    .st_look_tag(st_look_tag),
    .mt_look_valid_m0(mt_look_valid_m0),
    .mt_look_set_m0(mt_look_set_m0),
    .tag_sh_hit(tag_sh_hit),
    .tag_sh_way(tag_sh_way),
    .tag_sh_state(tag_sh_state),
    .mt_state_we_m1(mt_state_we_m1),
    .mt_state_set_m1(mt_state_set_m1),
    .mt_install_we_m2(mt_install_we_m2),
    .mt_install_set_m2(mt_install_set_m2),
    .mt_ma_valid(mt_ma_valid),
    .mt_ma_set(mt_ma_set),
    .mt_grant_m1(mt_grant_m1),
    .at_write_next(at_write_next),
    .at_write_next_bank(at_write_next_bank),
    .st_acq_valid(st_acq_valid),
    .st_acq_line(st_acq_line),
    .ms_st_own(ms_st_own),
    .ms_st_id(ms_st_id),
    .ms_error(ms_error),
    .mt_fill_valid_m2(mt_fill_valid_m2),
    .mt_fill_id_m2(mt_fill_id_m2),
    .st_busy_valid(st_busy_valid),
    .st_write_valid(st_write_valid),
    .st_write_set(st_write_set),
    .st_write_way(st_write_way),
    .st_write_bank(st_write_bank),
    .st_write_data(st_write_data),
    .st_write_mask(st_write_mask),
    .st_err_valid(st_err_valid),
    .st_err_line(st_err_line),
    .st_ev_writes(st_ev_writes),
    .st_ready_next(st_ready_next),
    .st_res_valid(st_res_valid),
    .st_res_state(st_res_state),
    .st_res_way(st_res_way),
    .st_res_line(st_res_line),
    .st_res_bank(st_res_bank),
    .st_res_error(st_res_error),
    .st_wait_fill(st_wait_fill)
);
