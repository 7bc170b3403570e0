module chl_l1d_maint_chk (
    clk,
    rst_n,
    gnt_valid,
    gnt_ready,
    gnt_id,
    gnt_perm,
    gnt_err,
    gnt_data,
    ms_gnt_line,
    ms_gnt_kind,
    ms_gnt_waiting,
    gack_valid,
    gack_ready,
    gack_id,
    snp_valid,
    snp_ready,
    snp_line,
    srsp_valid,
    srsp_ready,
    srsp_held,
    srsp_dirty,
    srsp_data,
    wb_valid,
    wb_ready,
    wb_line,
    wb_kind,
    wb_data,
    wback_valid,
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    l1fill_valid,
    l1fill_tag,
    at_step_valid,
    mt_at_accept,
    at_step_line,
    mt_at_m1,
    at_lr_hold,
    at_resv_line,
    mt_leave_valid_m1,
    mt_leave_line_m1,
    mt_ma_valid,
    mt_ma_set,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_state_way_m1,
    mt_state_m1,
    mt_grant_m1,
    mt_read_m1,
    mt_read_banks_m1,
    mt_read_set_m1,
    mt_read_way_m1,
    mt_install_we_m2,
    mt_install_set_m2,
    mt_install_way_m2,
    mt_install_tag_m2,
    mt_install_state_m2,
    mt_fill_we_m2,
    mt_fill_set_m2,
    mt_fill_way_m2,
    mt_fill_data_m2,
    mt_fill_valid_m2,
    mt_fill_id_m2,
    mt_fill_err_m2,
    mt_wb_valid,
    mt_wb_line,
    mt_ev_fill,
    mt_ev_writeback,
    mt_ev_snoop,
    mt_ev_snoop_dirty,
    st_write_valid,
    st_write_set,
    st_write_way,
    mt_wb_credit,
    mt_srsp_credit,
    mt_srsp_count,
    mt_wb_unsent,
    mt_wb_sent
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  // depth of the unit's snoop response queue
  localparam SRSP_SLOTS = 4;
  localparam WB_CNT_W = $clog2(L1D_WB_ENTRIES + 1);
  localparam SRSP_CNT_W = 3;
  localparam GRANT_HOLD = 4;
  localparam STAGES = 3;
  localparam RING = 8;
  localparam RING_W = 3;
  localparam COUNT_W = 8;

  input clk;
  input rst_n;
  input gnt_valid;
  input gnt_ready;
  input [MSHR_TAG_W-1:0] gnt_id;
  input gnt_perm;
  input gnt_err;
  input [LINE_DATA_W-1:0] gnt_data;
  input [LINE_W-1:0] ms_gnt_line;
  input ms_gnt_kind;
  input ms_gnt_waiting;
  input gack_valid;
  input gack_ready;
  input [MSHR_TAG_W-1:0] gack_id;
  input snp_valid;
  input snp_ready;
  input [LINE_W-1:0] snp_line;
  input srsp_valid;
  input srsp_ready;
  input srsp_held;
  input srsp_dirty;
  input [LINE_DATA_W-1:0] srsp_data;
  input wb_valid;
  input wb_ready;
  input [LINE_W-1:0] wb_line;
  input wb_kind;
  input [LINE_DATA_W-1:0] wb_data;
  input wback_valid;
  input coh_valid;
  input coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;
  input l1fill_valid;
  input [MSHR_TAG_W-1:0] l1fill_tag;
  input at_step_valid;
  input mt_at_accept;
  input [LINE_W-1:0] at_step_line;
  input mt_at_m1;
  input at_lr_hold;
  input [LINE_W-1:0] at_resv_line;
  input mt_leave_valid_m1;
  input [LINE_W-1:0] mt_leave_line_m1;
  input mt_ma_valid;
  input [SET_W-1:0] mt_ma_set;
  input mt_state_we_m1;
  input [SET_W-1:0] mt_state_set_m1;
  input [WAY_W-1:0] mt_state_way_m1;
  input [STATE_W-1:0] mt_state_m1;
  input mt_grant_m1;
  input mt_read_m1;
  input [BANKS-1:0] mt_read_banks_m1;
  input [SET_W-1:0] mt_read_set_m1;
  input [WAY_W-1:0] mt_read_way_m1;
  input mt_install_we_m2;
  input [SET_W-1:0] mt_install_set_m2;
  input [WAY_W-1:0] mt_install_way_m2;
  input [TAG_W-1:0] mt_install_tag_m2;
  input [STATE_W-1:0] mt_install_state_m2;
  input mt_fill_we_m2;
  input [SET_W-1:0] mt_fill_set_m2;
  input [WAY_W-1:0] mt_fill_way_m2;
  input [LINE_DATA_W-1:0] mt_fill_data_m2;
  input mt_fill_valid_m2;
  input [MSHR_TAG_W-1:0] mt_fill_id_m2;
  input mt_fill_err_m2;
  input [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  input [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  input mt_ev_fill;
  input mt_ev_writeback;
  input mt_ev_snoop;
  input mt_ev_snoop_dirty;
  input [2-1:0] st_write_valid;
  input [2*SET_W-1:0] st_write_set;
  input [2*WAY_W-1:0] st_write_way;
  input [WB_CNT_W-1:0] mt_wb_credit;
  input [SRSP_CNT_W-1:0] mt_srsp_credit;
  input [SRSP_CNT_W-1:0] mt_srsp_count;
  input [WB_CNT_W-1:0] mt_wb_unsent;
  input [WB_CNT_W-1:0] mt_wb_sent;

  typedef logic [L1D_WAYS-1:0][TAG_W-1:0] row_tags_t;
  typedef logic [L1D_WAYS-1:0][STATE_W-1:0] row_states_t;

  logic gnt_fire;
  logic snp_fire;
  logic gack_fire;
  logic srsp_fire;
  logic wb_fire;
  logic fill_grant;
  logic one_accept;
  logic any_accept;
  logic [SET_W-1:0] accepted_set;
  logic [STATE_W-1:0] granted_state;

  always_comb begin
    gnt_fire = gnt_valid && gnt_ready;
    snp_fire = snp_valid && snp_ready;
    gack_fire = gack_valid && gack_ready;
    srsp_fire = srsp_valid && srsp_ready;
    wb_fire = wb_valid && wb_ready;
    fill_grant = gnt_fire && !gnt_err;
    one_accept = $onehot0({gnt_fire, snp_fire, mt_at_accept});
    any_accept = gnt_fire || snp_fire || mt_at_accept;
    if (gnt_fire) accepted_set = ms_gnt_line[SET_W-1:0];
    else if (snp_fire) accepted_set = snp_line[SET_W-1:0];
    else accepted_set = at_step_line[SET_W-1:0];
    granted_state = (ms_gnt_kind == ACQ_GETM || gnt_perm == PERM_E) ? STATE_E : STATE_S;
  end

  // accepted operations by stage, index 0 in M0, 1 in M1, 2 in M2
  logic [STAGES-1:0] op_valid;
  logic [STAGES-1:0] op_grant;
  logic [STAGES-1:0] op_fill;
  logic [STAGES-1:0] op_snoop;
  logic [STAGES-1:0] op_atomic;
  logic [SET_W-1:0] op_set[STAGES];
  logic [LINE_W-1:0] op_line[STAGES];
  logic [MSHR_TAG_W-1:0] op_id[STAGES];
  logic op_err[STAGES];
  logic [STATE_W-1:0] op_state[STAGES];
  logic op_getm[STAGES];
  logic [LINE_DATA_W-1:0] op_data[STAGES];
  logic [2:0] since_reset;
  logic settled;

  always_comb settled = since_reset == 3'd4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= '0;
      op_grant <= '0;
      op_fill <= '0;
      op_snoop <= '0;
      op_atomic <= '0;
      since_reset <= '0;
    end else begin
      op_valid  <= {op_valid[STAGES-2:0], gnt_fire || snp_fire || mt_at_accept};
      op_grant  <= {op_grant[STAGES-2:0], gnt_fire};
      op_fill   <= {op_fill[STAGES-2:0], fill_grant};
      op_snoop  <= {op_snoop[STAGES-2:0], snp_fire};
      op_atomic <= {op_atomic[STAGES-2:0], mt_at_accept};
      if (!settled) since_reset <= since_reset + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    op_set[0] <= accepted_set;
    op_line[0] <= ms_gnt_line;
    op_id[0] <= gnt_id;
    op_err[0] <= gnt_err;
    op_state[0] <= granted_state;
    op_getm[0] <= ms_gnt_kind == ACQ_GETM;
    op_data[0] <= gnt_data;
    for (int stage = 1; stage < STAGES; stage++) begin
      op_set[stage] <= op_set[stage-1];
      op_line[stage] <= op_line[stage-1];
      op_id[stage] <= op_id[stage-1];
      op_err[stage] <= op_err[stage-1];
      op_state[stage] <= op_state[stage-1];
      op_getm[stage] <= op_getm[stage-1];
      op_data[stage] <= op_data[stage-1];
    end
  end

  int grants_in_flight;
  int snoops_in_flight;
  logic grant_id_in_flight;
  logic set_in_m0_m1;
  logic lane_in_m0_m1[2];

  always_comb begin
    grants_in_flight   = $countones(op_grant);
    snoops_in_flight   = $countones(op_snoop);
    grant_id_in_flight = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (op_grant[stage] && op_id[stage] == gnt_id) grant_id_in_flight = 1'b1;
    end
    set_in_m0_m1 = 1'b0;
    for (int lane = 0; lane < 2; lane++) lane_in_m0_m1[lane] = 1'b0;
    for (int stage = 0; stage < 2; stage++) begin
      if (op_valid[stage] && op_set[stage] == mt_ma_set) set_in_m0_m1 = 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (op_valid[stage] && op_set[stage] == st_write_set[lane*SET_W+:SET_W])
          lane_in_m0_m1[lane] = 1'b1;
      end
    end
  end

  // lines of the GetM grants installed in the last four cycles
  logic [GRANT_HOLD-1:0] hold_valid;
  logic [LINE_W-1:0] hold_line[GRANT_HOLD];
  logic snoop_grant_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid <= '0;
    else hold_valid <= {hold_valid[GRANT_HOLD-2:0], op_fill[2] && op_getm[2]};
  end

  always_ff @(posedge clk) begin
    hold_line[0] <= op_line[2];
    for (int age = 1; age < GRANT_HOLD; age++) hold_line[age] <= hold_line[age-1];
  end

  always_comb begin
    snoop_grant_held = 1'b0;
    for (int age = 0; age < GRANT_HOLD; age++) begin
      if (hold_valid[age] && hold_line[age] == snp_line) snoop_grant_held = 1'b1;
    end
  end

  // GetM grants in M0 and M2, and their lines in the cycle after M2
  logic getm_in_m0;
  logic getm_in_m2;
  logic getm_after;
  logic [SET_W-1:0] getm_set_after;
  logic [LINE_W-1:0] getm_line_after;
  logic getm_line_step;
  logic [SET_W-1:0] getm_set;
  logic getm_set_offered;

  always_comb getm_in_m0 = op_grant[0] && op_getm[0];
  always_comb getm_in_m2 = op_grant[2] && op_getm[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) getm_after <= 1'b0;
    else getm_after <= getm_in_m2;
  end

  always_ff @(posedge clk) begin
    getm_set_after  <= op_set[2];
    getm_line_after <= op_line[2];
  end

  always_comb getm_line_step = getm_after && at_step_valid && at_step_line == getm_line_after;

  always_comb begin
    getm_set = getm_in_m2 ? op_set[2] : getm_set_after;
    getm_set_offered = (getm_in_m2 || getm_after) &&
        ((gnt_valid && ms_gnt_line[SET_W-1:0] == getm_set) ||
         (snp_valid && snp_line[SET_W-1:0] == getm_set) ||
         (at_step_valid && at_step_line[SET_W-1:0] == getm_set));
  end

  // messages owed on the ports
  logic [COUNT_W-1:0] gack_owed;
  logic [COUNT_W-1:0] srsp_owed;
  logic [COUNT_W-1:0] wb_outstanding;
  logic wback_legal;

  always_comb wback_legal = wback_valid && wb_outstanding != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gack_owed <= '0;
      srsp_owed <= '0;
      wb_outstanding <= '0;
    end else begin
      gack_owed <= gack_owed + COUNT_W'(gnt_fire) - COUNT_W'(gack_fire);
      srsp_owed <= srsp_owed + COUNT_W'(snp_fire) - COUNT_W'(srsp_fire);
      wb_outstanding <= wb_outstanding + COUNT_W'(wb_fire) - COUNT_W'(wback_legal);
    end
  end

  // reference tags from the install, state and store writes
  row_tags_t ref_tag[L1D_SETS];
  row_states_t ref_state[L1D_SETS];
  logic [STATE_W-1:0] written_state;
  logic [TAG_W-1:0] written_tag;
  logic [STATE_W-1:0] read_state;
  logic line_leaves;
  logic dirty_leaves;

  always_comb begin
    written_state = ref_state[mt_state_set_m1][mt_state_way_m1];
    written_tag = ref_tag[mt_state_set_m1][mt_state_way_m1];
    read_state = ref_state[mt_read_set_m1][mt_read_way_m1];
    line_leaves = mt_state_we_m1 && mt_state_m1 == STATE_I && written_state != STATE_I;
    dirty_leaves = mt_state_we_m1 && mt_state_m1 != STATE_M && written_state == STATE_M;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < L1D_SETS; set++) ref_state[set] <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (st_write_valid[lane]) begin
          ref_state[st_write_set[lane*SET_W+:SET_W]][st_write_way[lane*WAY_W+:WAY_W]] <= STATE_M;
        end
      end
      if (mt_state_we_m1) ref_state[mt_state_set_m1][mt_state_way_m1] <= mt_state_m1;
      if (mt_install_we_m2) begin
        ref_state[mt_install_set_m2][mt_install_way_m2] <= mt_install_state_m2;
        ref_tag[mt_install_set_m2][mt_install_way_m2]   <= mt_install_tag_m2;
      end
    end
  end

  // writeback entries
  int wb_entries;
  logic [LINE_W-1:0] wb_entry_line;
  logic wb_listed;
  logic wb_lines_unique;

  always_comb begin
    wb_entries = $countones(mt_wb_valid);
    wb_listed = 1'b0;
    wb_lines_unique = 1'b1;
    for (int slot = 0; slot < L1D_WB_ENTRIES; slot++) begin
      wb_entry_line = mt_wb_line[slot*LINE_W+:LINE_W];
      if (mt_wb_valid[slot] && wb_entry_line == wb_line) wb_listed = 1'b1;
      for (int other = slot + 1; other < L1D_WB_ENTRIES; other++) begin
        if (mt_wb_valid[slot] && mt_wb_valid[other] &&
            wb_entry_line == mt_wb_line[other*LINE_W+:LINE_W])
          wb_lines_unique = 1'b0;
      end
    end
  end

  // each snoop with the answer that its lookup in M0 calls for, oldest first
  logic [31:0] cycle;
  logic [LINE_W-1:0] snoop_line_m0;
  logic found_m0;
  logic found_dirty_m0;
  logic buffered_m0;
  logic [31:0] snoop_cycle[RING];
  logic snoop_found[RING];
  logic snoop_found_dirty[RING];
  logic snoop_buffered[RING];
  logic [RING_W-1:0] snoop_head;
  logic [RING_W-1:0] snoop_tail;
  logic snoop_known;
  logic answer_held;
  logic answer_dirty_ok;

  always_comb begin
    found_m0 = 1'b0;
    found_dirty_m0 = 1'b0;
    buffered_m0 = 1'b0;
    for (int way = 0; way < L1D_WAYS; way++) begin
      if (ref_state[snoop_line_m0[SET_W-1:0]][way] != STATE_I &&
          ref_tag[snoop_line_m0[SET_W-1:0]][way] == snoop_line_m0[LINE_W-1:SET_W]) begin
        found_m0 = 1'b1;
        found_dirty_m0 = ref_state[snoop_line_m0[SET_W-1:0]][way] == STATE_M;
      end
    end
    for (int slot = 0; slot < L1D_WB_ENTRIES; slot++) begin
      if (mt_wb_valid[slot] && mt_wb_line[slot*LINE_W+:LINE_W] == snoop_line_m0) buffered_m0 = 1'b1;
    end
    snoop_known = snoop_head != snoop_tail;
    answer_held = snoop_found[snoop_head] || snoop_buffered[snoop_head];
    answer_dirty_ok = !snoop_found[snoop_head] || srsp_dirty == snoop_found_dirty[snoop_head];
  end

  always_ff @(posedge clk) snoop_line_m0 <= snp_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      snoop_head <= '0;
      snoop_tail <= '0;
    end else begin
      cycle <= cycle + 1;
      if (op_snoop[0]) begin
        snoop_cycle[snoop_tail] <= cycle - 1;
        snoop_found[snoop_tail] <= found_m0;
        snoop_found_dirty[snoop_tail] <= found_dirty_m0;
        snoop_buffered[snoop_tail] <= buffered_m0;
        snoop_tail <= snoop_tail + 1'b1;
      end
      if (srsp_fire) snoop_head <= snoop_head + 1'b1;
    end
  end

  // held outputs
  logic gack_stalled;
  logic [MSHR_TAG_W-1:0] gack_id_stalled;
  logic srsp_stalled;
  logic [LINE_DATA_W+1:0] srsp_stalled_payload;
  logic wb_stalled;
  logic [LINE_W+LINE_DATA_W:0] wb_stalled_payload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gack_stalled <= 1'b0;
      srsp_stalled <= 1'b0;
      wb_stalled   <= 1'b0;
    end else begin
      gack_stalled <= gack_valid && !gack_ready;
      srsp_stalled <= srsp_valid && !srsp_ready;
      wb_stalled   <= wb_valid && !wb_ready;
    end
  end

  always_ff @(posedge clk) begin
    gack_id_stalled <= gack_id;
    srsp_stalled_payload <= {srsp_held, srsp_dirty, srsp_data};
    wb_stalled_payload <= {wb_line, wb_kind, wb_data};
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !gnt_ready && !snp_ready && !mt_at_accept && !mt_ma_valid && !gack_valid && !srsp_valid &&
      !wb_valid && !coh_valid && !l1fill_valid && !mt_state_we_m1 && !mt_install_we_m2 &&
      !mt_read_m1 && mt_wb_valid == '0)
  else $error("chl_l1d_maint: ready, valid or write high in reset");

  // arbitration
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) one_accept && mt_ma_valid == any_accept)
  else $error("chl_l1d_maint: more than one operation accepted, or mt_ma_valid differs");

  a_accept_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!gnt_ready || gnt_valid) && (!snp_ready || snp_valid) && (!mt_at_accept || at_step_valid))
  else $error("chl_l1d_maint: an operation accepted that was not offered");

  a_ma_set :
  assert property (@(posedge clk) disable iff (!rst_n) mt_ma_valid |-> mt_ma_set == accepted_set)
  else $error("chl_l1d_maint: mt_ma_set is not the set of the accepted operation");

  a_same_set :
  assert property (@(posedge clk) disable iff (!rst_n) mt_ma_valid |-> !set_in_m0_m1)
  else $error("chl_l1d_maint: set %0d accepted while M0 or M1 holds it", $sampled(mt_ma_set));

  a_grant_after_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_fire |-> !op_atomic[0])
  else $error("chl_l1d_maint: grant accepted in the cycle after an atomic step");

  a_grant_wb_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_fire |-> wb_entries + grants_in_flight < L1D_WB_ENTRIES)
  else $error("chl_l1d_maint: grant accepted without a free writeback entry");

  a_grant_ack_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_fire |-> !gack_valid && op_grant[1:0] == 2'b00)
  else $error("chl_l1d_maint: grant accepted while the GrantAck output is occupied");

  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_fire |-> ms_gnt_waiting && !grant_id_in_flight)
  else
    $error(
        "chl_l1d_maint: illegal grant for mshr %0d, which has no acquire waiting", $sampled(gnt_id)
    );

  a_snoop_lr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_fire |-> !(at_lr_hold && snp_line == at_resv_line))
  else $error("chl_l1d_maint: snoop of line %h accepted during the LR hold", $sampled(snp_line));

  a_snoop_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) snp_fire |-> !snoop_grant_held)
  else $error("chl_l1d_maint: snoop of line %h accepted in the grant hold", $sampled(snp_line));

  a_getm_m2_closed :
  assert property (@(posedge clk) disable iff (!rst_n) getm_in_m2 |-> !mt_ma_valid)
  else $error("chl_l1d_maint: operation accepted in the M2 of a GetM grant");

  a_getm_set_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      getm_after && mt_ma_valid && mt_ma_set == getm_set_after |->
      mt_at_accept && at_step_line == getm_line_after)
  else $error("chl_l1d_maint: set %0d accepted just after its GetM M2", $sampled(mt_ma_set));

  a_getm_atomic_m0 :
  assert property (@(posedge clk) disable iff (!rst_n) getm_in_m0 |-> !mt_at_accept)
  else $error("chl_l1d_maint: atomic step accepted beside a GetM grant in M0");

  // The bound needs the atomic unit's single request, so it holds in the cache and not for free
  // inputs. No other atomic step can then take the turn between the grant and this step.
  a_getm_atomic_step :
  assert property (@(posedge clk) disable iff (!rst_n) getm_line_step |-> ##[0:1] mt_at_accept)
  else $error("chl_l1d_maint: atomic step of the granted line not accepted by M2+2");

  // stages
  a_atomic_m1 :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> mt_at_m1 == op_atomic[1])
  else $error("chl_l1d_maint: mt_at_m1 not exactly two cycles after mt_at_accept");

  a_grant_m1 :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> mt_grant_m1 == op_fill[1])
  else $error("chl_l1d_maint: mt_grant_m1 not two cycles after a grant without error");

  a_fill_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> l1fill_valid == op_grant[2] && mt_fill_valid_m2 == l1fill_valid &&
      mt_ev_fill == l1fill_valid)
  else $error("chl_l1d_maint: fill port not exactly three cycles after each grant");

  a_fill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1fill_valid |-> l1fill_tag == op_id[2] && mt_fill_id_m2 == op_id[2] &&
      mt_fill_err_m2 == op_err[2])
  else $error("chl_l1d_maint: fill tag or error differs from the grant");

  a_install_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> mt_install_we_m2 == op_fill[2] && mt_fill_we_m2 == op_fill[2])
  else $error("chl_l1d_maint: install or fill write not three cycles after a grant without error");

  a_install_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_install_we_m2 |-> {mt_install_tag_m2, mt_install_set_m2} == op_line[2] &&
      mt_install_state_m2 == op_state[2] && mt_fill_set_m2 == mt_install_set_m2 &&
      mt_fill_way_m2 == mt_install_way_m2 && mt_fill_data_m2 == op_data[2])
  else $error("chl_l1d_maint: install of line %h differs from its grant", $sampled(op_line[2]));

  a_gack_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && op_grant[2] |-> gack_valid && gack_id == op_id[2])
  else
    $error(
        "chl_l1d_maint: no GrantAck of mshr %0d three cycles after its grant", $sampled(op_id[2])
    );

  a_gack_owed :
  assert property (@(posedge clk) disable iff (!rst_n) gack_valid |-> gack_owed != '0)
  else $error("chl_l1d_maint: GrantAck with no grant to acknowledge");

  a_notice_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && coh_valid |-> op_grant[1] || op_snoop[1])
  else $error("chl_l1d_maint: notice not in M1 of a grant or snoop");

  a_response_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_fire && srsp_owed == '0 |=> !srsp_valid ##1 !srsp_valid ##1 !srsp_valid ##1 srsp_valid)
  else $error("chl_l1d_maint: response to a lone snoop not output four cycles after it");

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_valid |-> srsp_owed != '0 && snoop_known && cycle - snoop_cycle[snoop_head] >= 4)
  else $error("chl_l1d_maint: snoop response with no snoop owed, or before M2 of its snoop");

  // a line in the tags answers as it is, an entry of the writeback buffer as if still held
  a_response_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_valid && snoop_known |-> srsp_held == answer_held && answer_dirty_ok)
  else
    $error(
        "chl_l1d_maint: snoop response held %0d dirty %0d differs from the line's state",
        $sampled(
            srsp_held
        ),
        $sampled(
            srsp_dirty
        )
    );

  // handshakes
  a_gack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gack_stalled |-> gack_valid && gack_id == gack_id_stalled)
  else $error("chl_l1d_maint: GrantAck dropped or changed before it was taken");

  a_srsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_stalled |-> srsp_valid && {srsp_held, srsp_dirty, srsp_data} == srsp_stalled_payload)
  else $error("chl_l1d_maint: snoop response dropped or changed before it was taken");

  a_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_stalled |-> wb_valid && {wb_line, wb_kind, wb_data} == wb_stalled_payload)
  else $error("chl_l1d_maint: writeback dropped or changed before it was taken");

  a_srsp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_valid |-> (srsp_held || !srsp_dirty) && (srsp_dirty || srsp_data == '0))
  else $error("chl_l1d_maint: snoop response dirty without held, or clean with data");

  a_wb_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> wb_listed && (wb_kind == WB_PUTM || wb_data == '0))
  else
    $error(
        "chl_l1d_maint: writeback of line %h not in the buffer, or PutE with data",
        $sampled(
            wb_line
        )
    );

  a_wb_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_lines_unique && wb_entries >= wb_outstanding)
  else $error("chl_l1d_maint: two writeback entries of one line, or a sent entry not shown");

  a_wback_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wback_valid |-> wb_outstanding != '0)
  else $error("chl_l1d_maint: illegal WbAck with no writeback outstanding");

  a_coh_ready :
  assert property (@(posedge clk) disable iff (!rst_n) coh_valid |-> coh_ready)
  else $error("chl_l1d_maint: illegal coh_ready low with a notice");

  // leaving lines
  a_notice_leave :
  assert property (@(posedge clk) disable iff (!rst_n) coh_valid == line_leaves)
  else $error("chl_l1d_maint: a notice and a valid line leaving do not come together");

  a_notice_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_valid |-> coh_line == {written_tag, mt_state_set_m1} &&
      coh_kind == (mt_grant_m1 ? COH_EVICT : COH_INVALIDATE) &&
      mt_leave_valid_m1 && mt_leave_line_m1 == coh_line)
  else $error("chl_l1d_maint: notice line or kind differs from the way that leaves");

  a_dirty_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dirty_leaves |-> mt_read_m1 && mt_read_banks_m1 == '1 &&
      mt_read_set_m1 == mt_state_set_m1 && mt_read_way_m1 == mt_state_way_m1)
  else $error("chl_l1d_maint: a line leaves M without its readout");

  a_full_read_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_read_m1 && mt_read_banks_m1 == '1 |-> read_state == STATE_M)
  else $error("chl_l1d_maint: readout of a line that is not in M");

  a_store_outside_m0_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(st_write_valid[0] && lane_in_m0_m1[0]) && !(st_write_valid[1] && lane_in_m0_m1[1]))
  else $error("chl_l1d_maint: store lane write on a set in M0 or M1");

  // events
  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_ev_writeback == wb_fire && mt_ev_snoop == snp_fire &&
      mt_ev_snoop_dirty == (srsp_fire && srsp_dirty))
  else $error("chl_l1d_maint: event outputs differ from the handshakes");

  // credits and queues of the unit
  a_wb_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(mt_wb_credit) + wb_entries + grants_in_flight == L1D_WB_ENTRIES &&
      int'(mt_wb_unsent) + int'(mt_wb_sent) == wb_entries && wb_valid == (mt_wb_unsent != '0) &&
      COUNT_W'(mt_wb_sent) == wb_outstanding)
  else $error("chl_l1d_maint: writeback credit or counts out of step with the entries");

  a_srsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(mt_srsp_credit) + int'(mt_srsp_count) + snoops_in_flight == SRSP_SLOTS &&
      int'(mt_srsp_count) + snoops_in_flight == int'(srsp_owed) &&
      srsp_valid == (mt_srsp_count != '0))
  else $error("chl_l1d_maint: response credit or count out of step with the snoops");

  c_grant_and_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) gnt_valid && snp_valid && mt_ma_valid);

  c_three_sources :
  cover property (@(posedge clk) disable iff (!rst_n) gnt_valid && snp_valid && at_step_valid);

  c_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      gnt_valid && !gnt_ready && wb_entries == L1D_WB_ENTRIES);

  c_lr_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      snp_valid && at_lr_hold && snp_line == at_resv_line);

  c_grant_hold :
  cover property (@(posedge clk) disable iff (!rst_n) snp_valid && snoop_grant_held);

  c_dirty_victim :
  cover property (@(posedge clk) disable iff (!rst_n) dirty_leaves && mt_grant_m1);

  c_buffer_answers :
  cover property (@(posedge clk) disable iff (!rst_n)
      srsp_valid && snoop_known && snoop_buffered[snoop_head]);

  c_getm_set_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) getm_set_offered);

  c_getm_atomic_m0 :
  cover property (@(posedge clk) disable iff (!rst_n) getm_in_m0 && at_step_valid);

  c_getm_line_step :
  cover property (@(posedge clk) disable iff (!rst_n) getm_line_step && mt_at_accept);

  c_response_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) mt_srsp_credit == '0);

endmodule

bind chl_l1d chl_l1d_maint_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_maint_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gnt_valid(gnt_valid),
    .gnt_ready(gnt_ready),
    .gnt_id(gnt_id),
    .gnt_perm(gnt_perm),
    .gnt_err(gnt_err),
    .gnt_data(gnt_data),
    .ms_gnt_line(ms_gnt_line),
    .ms_gnt_kind(ms_gnt_kind),
    .ms_gnt_waiting(ms_gnt_waiting),
    .gack_valid(gack_valid),
    .gack_ready(gack_ready),
    .gack_id(gack_id),
    .snp_valid(snp_valid),
    .snp_ready(snp_ready),
    .snp_line(snp_line),
    .srsp_valid(srsp_valid),
    .srsp_ready(srsp_ready),
    .srsp_held(srsp_held),
    .srsp_dirty(srsp_dirty),
    .srsp_data(srsp_data),
    .wb_valid(wb_valid),
    .wb_ready(wb_ready),
    .wb_line(wb_line),
    .wb_kind(wb_kind),
    .wb_data(wb_data),
    .wback_valid(wback_valid),
    .coh_valid(coh_valid),
    .coh_ready(coh_ready),
    .coh_line(coh_line),
    .coh_kind(coh_kind),
    .l1fill_valid(l1fill_valid),
    .l1fill_tag(l1fill_tag),
    .at_step_valid(at_step_valid),
    .mt_at_accept(mt_at_accept),
    .at_step_line(at_step_line),
    .mt_at_m1(mt_at_m1),
    .at_lr_hold(at_lr_hold),
    .at_resv_line(at_resv_line),
    .mt_leave_valid_m1(mt_leave_valid_m1),
    .mt_leave_line_m1(mt_leave_line_m1),
    .mt_ma_valid(mt_ma_valid),
    .mt_ma_set(mt_ma_set),
    .mt_state_we_m1(mt_state_we_m1),
    .mt_state_set_m1(mt_state_set_m1),
    .mt_state_way_m1(mt_state_way_m1),
    .mt_state_m1(mt_state_m1),
    .mt_grant_m1(mt_grant_m1),
    .mt_read_m1(mt_read_m1),
    .mt_read_banks_m1(mt_read_banks_m1),
    .mt_read_set_m1(mt_read_set_m1),
    .mt_read_way_m1(mt_read_way_m1),
    .mt_install_we_m2(mt_install_we_m2),
    .mt_install_set_m2(mt_install_set_m2),
    .mt_install_way_m2(mt_install_way_m2),
    .mt_install_tag_m2(mt_install_tag_m2),
    .mt_install_state_m2(mt_install_state_m2),
    .mt_fill_we_m2(mt_fill_we_m2),
    .mt_fill_set_m2(mt_fill_set_m2),
    .mt_fill_way_m2(mt_fill_way_m2),
    .mt_fill_data_m2(mt_fill_data_m2),
    .mt_fill_valid_m2(mt_fill_valid_m2),
    .mt_fill_id_m2(mt_fill_id_m2),
    .mt_fill_err_m2(mt_fill_err_m2),
    .mt_wb_valid(mt_wb_valid),
    .mt_wb_line(mt_wb_line),
    .mt_ev_fill(mt_ev_fill),
    .mt_ev_writeback(mt_ev_writeback),
    .mt_ev_snoop(mt_ev_snoop),
    .mt_ev_snoop_dirty(mt_ev_snoop_dirty),
    .st_write_valid(st_write_valid),
    .st_write_set(st_write_set),
    .st_write_way(st_write_way),
    .mt_wb_credit(u_maint.mt_wb_credit),
    .mt_srsp_credit(u_maint.mt_srsp_credit),
    .mt_srsp_count(u_maint.mt_srsp_count),
    .mt_wb_unsent(u_maint.mt_wb_unsent),
    .mt_wb_sent(u_maint.mt_wb_sent)
);
