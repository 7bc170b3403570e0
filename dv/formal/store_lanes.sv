module store_lanes (
    clk,
    l1st0_valid,
    l1st0_addr,
    l1st0_mask,
    l1st1_valid,
    l1st1_addr,
    l1st1_mask,
    op_valid,
    op_kind,
    op_line,
    op_arg,
    op_error,
    op_victim,
    op_id,
    at_write_next,
    at_write_next_bank,
    ms_st_own,
    ms_st_id,
    ms_error
);
  localparam L1D_SETS = 4;
  localparam L1D_WAYS = 2;
  localparam L1D_MSHRS = 4;
  localparam L1D_WB_ENTRIES = 1;

  `include "chl_l1d_defs.vh"

  localparam LANES = 2;
  localparam ENTRIES = L1D_SETS * L1D_WAYS;
  localparam SEQ_W = 8;

  // lines are drawn from four tags in each set, which is twice the ways
  localparam SMALL_TAG_W = 2;

  input clk;
  input l1st0_valid;
  input [DW_W-1:0] l1st0_addr;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  input [DW_W-1:0] l1st1_addr;
  input [DW_BYTES-1:0] l1st1_mask;
  input op_valid;
  input [OPK_W-1:0] op_kind;
  input [LINE_W-1:0] op_line;
  input op_arg;
  input op_error;
  input [WAY_W-1:0] op_victim;
  input [MSHR_TAG_W-1:0] op_id;
  input at_write_next;
  input [BANK_W-1:0] at_write_next_bank;
  input [OWN_W-1:0] ms_st_own;
  input [MSHR_TAG_W-1:0] ms_st_id;
  input [L1D_MSHRS-1:0] ms_error;

  // reset in the first cycle only
  reg  init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  wire l1st0_ready;
  wire l1st1_ready;
  wire st_look_valid;
  wire [SET_W-1:0] st_look_set;
  wire [TAG_W-1:0] st_look_tag;
  wire st_acq_valid;
  wire [LINE_W-1:0] st_acq_line;
  wire [LANES-1:0] st_busy_valid;
  wire [LANES-1:0] st_write_valid;
  wire [LANES*SET_W-1:0] st_write_set;
  wire [LANES*WAY_W-1:0] st_write_way;
  wire [LANES*BANK_W-1:0] st_write_bank;
  wire [LANES*DATA_W-1:0] st_write_data;
  wire [LANES*DW_BYTES-1:0] st_write_mask;
  wire st_err_valid;
  wire [LINE_W-1:0] st_err_line;
  wire [1:0] st_ev_writes;

  // each payload carries its place in the drain order as its data
  reg [SEQ_W-1:0] taken;
  wire [DATA_W-1:0] l1st0_data = {{(DATA_W - SEQ_W) {1'b0}}, taken};
  wire [DATA_W-1:0] l1st1_data = {{(DATA_W - SEQ_W) {1'b0}}, taken + 1'b1};

  // maintenance pipeline
  reg m0_valid;
  reg [OPK_W-1:0] m0_kind;
  reg [LINE_W-1:0] m0_line;
  reg m0_arg;
  reg m0_error;
  reg [WAY_W-1:0] m0_victim;
  reg [MSHR_TAG_W-1:0] m0_id;
  reg m1_valid;
  reg [OPK_W-1:0] m1_kind;
  reg [LINE_W-1:0] m1_line;
  reg m1_arg;
  reg m1_error;
  reg m1_hit;
  reg [WAY_W-1:0] m1_way;
  reg [STATE_W-1:0] m1_state;
  reg [STATE_W-1:0] m1_victim_state;
  reg [MSHR_TAG_W-1:0] m1_id;
  reg m2_valid;
  reg [LINE_W-1:0] m2_line;
  reg m2_arg;
  reg m2_error;
  reg [WAY_W-1:0] m2_way;
  reg [MSHR_TAG_W-1:0] m2_id;
  reg at_write_valid;
  reg [BANK_W-1:0] at_write_bank;

  wire [SET_W-1:0] op_set = op_line[SET_W-1:0];
  wire [SET_W-1:0] m0_set = m0_line[SET_W-1:0];
  wire [SET_W-1:0] m1_set = m1_line[SET_W-1:0];
  wire [SET_W-1:0] m2_set = m2_line[SET_W-1:0];

  // an op enters MA unless M0 or M1 holds one of its set
  wire mt_ma_valid = op_valid & (op_kind <= OPK_ATOMIC) & ~(m0_valid & (m0_set == op_set)) &
      ~(m1_valid & (m1_set == op_set));
  wire [SET_W-1:0] mt_ma_set = op_set;
  wire mt_look_valid_m0 = m0_valid;
  wire [SET_W-1:0] mt_look_set_m0 = m0_set;
  wire [TAG_W-1:0] mt_look_tag_m0 = m0_line[LINE_W-1:SET_W];

  // tags, from the write ports of the cache
  reg [ENTRIES*TAG_W-1:0] tag_value;
  reg [ENTRIES*STATE_W-1:0] tag_state;

  function [TAG_W-1:0] tag_at;
    input [ENTRIES*TAG_W-1:0] values;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      tag_at = values[{set, way}*TAG_W+:TAG_W];
    end
  endfunction

  function [STATE_W-1:0] state_at;
    input [ENTRIES*STATE_W-1:0] states;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      state_at = states[{set, way}*STATE_W+:STATE_W];
    end
  endfunction

  function owned;
    input [STATE_W-1:0] state;
    begin
      owned = (state == STATE_E) | (state == STATE_M);
    end
  endfunction

  // the way of a line and its state, I when no way holds it
  function [WAY_W+STATE_W-1:0] find;
    input [ENTRIES*TAG_W-1:0] values;
    input [ENTRIES*STATE_W-1:0] states;
    input [LINE_W-1:0] line;
    integer way;
    begin
      find = {{WAY_W{1'b0}}, STATE_I};
      for (way = 0; way < L1D_WAYS; way = way + 1) begin
        if (state_at(
                states, line[SET_W-1:0], way
            ) != STATE_I && tag_at(
                values, line[SET_W-1:0], way
            ) == line[LINE_W-1:SET_W]) begin
          find = {way[WAY_W-1:0], state_at(states, line[SET_W-1:0], way)};
        end
      end
    end
  endfunction

  // shared port
  wire [SET_W-1:0] sh_set = mt_look_valid_m0 ? mt_look_set_m0 : st_look_set;
  wire [TAG_W-1:0] sh_tag = mt_look_valid_m0 ? mt_look_tag_m0 : st_look_tag;
  wire [WAY_W+STATE_W-1:0] sh_found = find(tag_value, tag_state, {sh_tag, sh_set});
  wire tag_sh_hit = sh_found[STATE_W-1:0] != STATE_I;
  wire [WAY_W-1:0] tag_sh_way = sh_found[STATE_W+:WAY_W];
  wire [STATE_W-1:0] tag_sh_state = sh_found[STATE_W-1:0];

  // in M1 a grant frees its victim unless it finds its copy, a snoop makes its line S or I, and an
  // atomic that writes makes its line M
  wire m1_grant = m1_valid & (m1_kind == OPK_GRANT);
  wire mt_grant_m1 = m1_grant & ~m1_error;
  wire grant_frees = mt_grant_m1 & ~m1_hit & (m1_victim_state != STATE_I);
  wire snoop_writes = m1_valid & (m1_kind == OPK_SNOOP) & m1_hit;
  wire atomic_writes = m1_valid & (m1_kind == OPK_ATOMIC) & m1_hit & owned(m1_state) & m1_arg;
  wire mt_state_we_m1 = grant_frees | snoop_writes | atomic_writes;
  wire [SET_W-1:0] mt_state_set_m1 = m1_set;
  wire [WAY_W-1:0] mt_state_way_m1 = m1_way;
  wire [STATE_W-1:0] mt_state_m1 = atomic_writes ? STATE_M :
      (snoop_writes & ~m1_arg) ? STATE_S : STATE_I;

  // in M2 a grant fills and installs its line in E or S, or fails
  wire mt_fill_valid_m2 = m2_valid;
  wire [MSHR_TAG_W-1:0] mt_fill_id_m2 = m2_id;
  wire mt_install_we_m2 = m2_valid & ~m2_error;
  wire [SET_W-1:0] mt_install_set_m2 = m2_set;
  wire [WAY_W-1:0] mt_install_way_m2 = m2_way;
  wire [TAG_W-1:0] mt_install_tag_m2 = m2_line[LINE_W-1:SET_W];
  wire [STATE_W-1:0] mt_install_state_m2 = m2_arg ? STATE_E : STATE_S;

  always @(posedge clk) begin
    if (init) begin
      m0_valid <= 1'b0;
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
      at_write_valid <= 1'b0;
    end else begin
      m0_valid <= mt_ma_valid;
      m1_valid <= m0_valid;
      m2_valid <= m1_grant;
      at_write_valid <= at_write_next;
    end
    m0_kind <= op_kind;
    m0_line <= op_line;
    m0_arg <= op_arg;
    m0_error <= op_error;
    m0_victim <= op_victim;
    m0_id <= op_id;
    m1_kind <= m0_kind;
    m1_line <= m0_line;
    m1_arg <= m0_arg;
    m1_error <= m0_error;
    m1_hit <= tag_sh_hit;
    m1_way <= tag_sh_hit ? tag_sh_way : m0_victim;
    m1_state <= tag_sh_state;
    m1_victim_state <= state_at(tag_state, m0_set, m0_victim);
    m1_id <= m0_id;
    m2_line <= m1_line;
    m2_arg <= m1_arg;
    m2_error <= m1_error;
    m2_way <= m1_way;
    m2_id <= m1_id;
    at_write_bank <= at_write_next_bank;
  end

  // tag writes, an install first, then a state write, then the store lanes
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (init) begin
        tag_state[entry*STATE_W+:STATE_W] <= STATE_I;
      end else if (mt_install_we_m2 && {mt_install_set_m2, mt_install_way_m2} == entry) begin
        tag_state[entry*STATE_W+:STATE_W] <= mt_install_state_m2;
        tag_value[entry*TAG_W+:TAG_W] <= mt_install_tag_m2;
      end else if (mt_state_we_m1 && {mt_state_set_m1, mt_state_way_m1} == entry) begin
        tag_state[entry*STATE_W+:STATE_W] <= mt_state_m1;
      end else if ((st_write_valid[0] &&
                    {st_write_set[0+:SET_W], st_write_way[0+:WAY_W]} == entry) ||
                   (st_write_valid[1] &&
                    {st_write_set[SET_W+:SET_W], st_write_way[WAY_W+:WAY_W]} == entry)) begin
        tag_state[entry*STATE_W+:STATE_W] <= STATE_M;
      end
    end
  end

  chl_l1d_store #(
      .L1D_SETS(L1D_SETS),
      .L1D_WAYS(L1D_WAYS),
      .L1D_MSHRS(L1D_MSHRS),
      .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
  ) dut (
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
      .st_ev_writes(st_ev_writes)
  );

  // lane rules of the store buffer
  wire [LANES-1:0] lane_take = {l1st1_valid & l1st1_ready, l1st0_valid & l1st0_ready};
  wire [LINE_W-1:0] lane0_line = l1st0_addr[DW_W-1:DW_IN_LINE_W];
  wire [LINE_W-1:0] lane1_line = l1st1_addr[DW_W-1:DW_IN_LINE_W];
  reg lane0_before;
  reg lane1_before;
  reg [LANES-1:0] take_before;
  reg [DW_W-1:0] addr0_before;
  reg [DW_W-1:0] addr1_before;

  always @(posedge clk) begin
    lane0_before <= ~init & l1st0_valid;
    lane1_before <= ~init & l1st1_valid;
    take_before  <= {LANES{~init}} & lane_take;
    addr0_before <= l1st0_addr;
    addr1_before <= l1st1_addr;
    if (init) taken <= {SEQ_W{1'b0}};
    else taken <= taken + lane_take[0] + lane_take[1];
  end

  always @(*) begin
    if (init) begin
      assume (!l1st0_valid && !l1st1_valid);
    end else begin
      if (l1st1_valid) assume (l1st0_valid);
      if (lane0_before && !take_before[0]) assume (l1st0_valid && l1st0_addr == addr0_before);
      if (lane1_before && !take_before[0]) assume (l1st1_valid && l1st1_addr == addr1_before);
      if (lane1_before && take_before == 2'b01) assume (l1st0_valid && l1st0_addr == addr1_before);
    end
    assume (lane0_line[LINE_W-1:SET_W+SMALL_TAG_W] == 0);
    assume (lane1_line[LINE_W-1:SET_W+SMALL_TAG_W] == 0);
    assume (op_line[LINE_W-1:SET_W+SMALL_TAG_W] == 0);
  end

  // transfers in drain order, each written or dropped exactly once
  reg [SEQ_W-1:0] done;

  always @(posedge clk) begin
    if (init) done <= {SEQ_W{1'b0}};
    else done <= done + st_write_valid[0] + st_write_valid[1] + st_err_valid;
  end

  wire [SEQ_W-1:0] seq0 = st_write_data[0+:SEQ_W];
  wire [SEQ_W-1:0] seq1 = st_write_data[DATA_W+:SEQ_W];

  // the written way against the tags, for each lane
  wire [SET_W-1:0] write_set0 = st_write_set[0+:SET_W];
  wire [SET_W-1:0] write_set1 = st_write_set[SET_W+:SET_W];
  wire [WAY_W-1:0] write_way0 = st_write_way[0+:WAY_W];
  wire [WAY_W-1:0] write_way1 = st_write_way[WAY_W+:WAY_W];
  wire [BANK_W-1:0] write_bank0 = st_write_bank[0+:BANK_W];
  wire [BANK_W-1:0] write_bank1 = st_write_bank[BANK_W+:BANK_W];
  wire held0 = owned(
      state_at(tag_state, write_set0, write_way0)
  ) && tag_at(
      tag_value, write_set0, write_way0
  ) == lane0_line[LINE_W-1:SET_W];
  wire held1 = owned(
      state_at(tag_state, write_set1, write_way1)
  ) && tag_at(
      tag_value, write_set1, write_way1
  ) == lane1_line[LINE_W-1:SET_W];

  // sets of the ops in M0 and M1, and the banks written by a fill or an atomic in this cycle
  wire busy0 = (m0_valid && m0_set == write_set0) || (m1_valid && m1_set == write_set0);
  wire busy1 = (m0_valid && m0_set == write_set1) || (m1_valid && m1_set == write_set1);
  wire bank_taken0 = mt_install_we_m2 || (at_write_valid && at_write_bank == write_bank0);
  wire bank_taken1 = mt_install_we_m2 || (at_write_valid && at_write_bank == write_bank1);

  // lines of the lanes and of the ownership request in the tags
  wire [WAY_W+STATE_W-1:0] lane0_found = find(tag_value, tag_state, lane0_line);
  wire [WAY_W+STATE_W-1:0] acq_found = find(tag_value, tag_state, st_acq_line);
  wire [STATE_W-1:0] lane0_state = lane0_found[STATE_W-1:0];
  wire [STATE_W-1:0] acq_state = acq_found[STATE_W-1:0];

  always @(*) begin
    if (!init) begin
      assert (!l1st1_ready || l1st0_ready);
      assert (!st_write_valid[1] || lane_take[0]);

      if (st_write_valid[0]) begin
        assert (lane_take[0]);
        assert (write_set0 == lane0_line[SET_W-1:0] && write_bank0 == l1st0_addr[BANK_W-1:0]);
        assert (held0);
        assert (!busy0 && !bank_taken0);
        assert (seq0 == done);
      end
      if (st_write_valid[1]) begin
        assert (lane_take[1]);
        assert (write_set1 == lane1_line[SET_W-1:0] && write_bank1 == l1st1_addr[BANK_W-1:0]);
        assert (held1);
        assert (!busy1 && !bank_taken1);
        assert (write_bank1 != write_bank0);
        assert (seq1 == done + 1'b1);
      end
      if (st_err_valid) begin
        assert (st_err_line == (st_write_valid[0] ? lane1_line : lane0_line));
        assert ((st_write_valid[0] ? seq1 : seq0) == done + st_write_valid[0]);
      end
      assert ({1'b0, lane_take[0]} + lane_take[1] ==
              {1'b0, st_write_valid[0]} + st_write_valid[1] + st_err_valid);
      assert (done == taken);

      // a line is never acquired while it is held in E or M
      if (st_acq_valid) assert (!owned(acq_state));
    end
  end

  // error records named by the answers, until their mshr is no longer an error record
  wire answer_error = st_acq_valid & (ms_st_own == OWN_ERROR);
  reg [L1D_MSHRS-1:0] record_live;
  reg [L1D_MSHRS*LINE_W-1:0] record_line;
  reg drop_on_record;

  always @(posedge clk) begin
    for (int record = 0; record < L1D_MSHRS; record = record + 1) begin
      if (init || !ms_error[record]) record_live[record] <= 1'b0;
      else if (answer_error && ms_st_id == record) record_live[record] <= 1'b1;
      if (answer_error && ms_st_id == record) record_line[record*LINE_W+:LINE_W] <= st_acq_line;
    end
  end

  // an error answer names an error record, which keeps its line until it is taken
  always @(*) begin
    if (!init && answer_error) begin
      assume (int'(ms_st_id) < L1D_MSHRS);
      assume (ms_error[ms_st_id]);
      if (record_live[ms_st_id]) assume (record_line[ms_st_id*LINE_W+:LINE_W] == st_acq_line);
    end
  end

  always @(*) begin
    drop_on_record = 1'b0;
    for (int record = 0; record < L1D_MSHRS; record = record + 1) begin
      if (record_live[record] && ms_error[record] &&
          record_line[record*LINE_W+:LINE_W] == st_err_line)
        drop_on_record = 1'b1;
    end
  end

  // a drop needs a record of its line that is still an error record, so none follows the take
  always @(*) begin
    if (!init && st_err_valid) assert (drop_on_record);
  end

  // A payload on lane 0 whose line is held in E or M is transferred no later than the cycle after
  // its first cycle on lane 0, while MA to M2 are empty and no atomic write is announced.
  localparam BOUND = 1;

  wire quiet = ~mt_ma_valid & ~m0_valid & ~m1_valid & ~m2_valid & ~at_write_next;
  reg running;
  reg [1:0] waited;

  always @(posedge clk) begin
    running <= ~init;
    if (init || !running || !quiet || !l1st0_valid || lane_take[0] || !owned(lane0_state)) begin
      waited <= 2'd0;
    end else if (waited != 2'd3) begin
      waited <= waited + 2'd1;
    end
  end

  always @(*) begin
    if (!init) assert (waited <= BOUND);
  end

  // Helpers for the induction. Each lane result matches the tags, and a position that waits for a
  // fill or holds an error record has its line outside E and M.
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_result
      wire valid = dut.st_res_valid[lane];
      wire [LINE_W-1:0] line = dut.st_res_line[lane*LINE_W+:LINE_W];
      wire [STATE_W-1:0] state = dut.st_res_state[lane*STATE_W+:STATE_W];
      wire [WAY_W-1:0] way = dut.st_res_way[lane*WAY_W+:WAY_W];
      wire [BANK_W-1:0] bank = dut.st_res_bank[lane*BANK_W+:BANK_W];
      wire waits = dut.st_wait_fill[lane];
      wire error = dut.st_res_error[lane];
      wire [MSHR_TAG_W-1:0] wait_id = dut.st_wait_id[lane*MSHR_TAG_W+:MSHR_TAG_W];
      wire lane_valid = lane ? l1st1_valid : l1st0_valid;
      wire [DW_W-1:0] lane_addr = lane ? l1st1_addr : l1st0_addr;
      wire [WAY_W+STATE_W-1:0] line_found = find(tag_value, tag_state, line);
      wire [STATE_W-1:0] found = line_found[STATE_W-1:0];
      wire [WAY_W-1:0] found_way = line_found[STATE_W+:WAY_W];

      always @(*) begin
        if (!init) begin
          if (valid || waits) begin
            assert (lane_valid && line == lane_addr[DW_W-1:DW_IN_LINE_W]);
            assert (bank == lane_addr[BANK_W-1:0]);
          end
          if (valid && !error) begin
            if (owned(state))
              assert (owned(found) && found_way == way);
              else assert (found == state && (found == STATE_I || found_way == way));
          end
          if (waits || error) assert (!owned(found));
          if (valid) assert (!waits);
          if (error) begin
            assert (int'(wait_id) < L1D_MSHRS);
            assert (record_live[wait_id]);
            assert (record_line[wait_id*LINE_W+:LINE_W] == line);
          end
        end
      end
    end
  endgenerate

  // cases the properties must meet
  wire [MSHR_TAG_W-1:0] wait_id0 = dut.st_wait_id[0+:MSHR_TAG_W];
  wire [MSHR_TAG_W-1:0] wait_id1 = dut.st_wait_id[MSHR_TAG_W+:MSHR_TAG_W];

  always @(*) begin
    if (!init) begin
      cover (lane_take == 2'b11);
      cover (lane_take == 2'b01 && l1st1_valid);
      cover (st_write_valid[0] && mt_ma_valid && mt_ma_set == write_set0);
      cover (st_acq_valid && acq_state == STATE_S && ms_st_own == OWN_TAKEN);
      cover (dut.st_wait_fill[0] && mt_fill_valid_m2 && mt_fill_id_m2 == wait_id0);
      cover (st_acq_valid && ms_st_own == OWN_RETRY && dut.st_ask == 2'b11);
      cover (st_err_valid && st_write_valid[0]);
      cover (dut.st_res_error[0] && !ms_error[wait_id0]);
      cover (lane_take == 2'b01 && dut.st_res_error[1] && !ms_error[wait_id1]);
      cover (l1st0_valid && dut.st_ready[0] && dut.st_res_error[0] && !ms_error[wait_id0]);
      cover (st_write_valid[0] && dut.st_ready[1] && !l1st1_ready);
      cover (st_write_valid[0] && at_write_valid);
      cover (waited == BOUND);
    end
  end

endmodule
