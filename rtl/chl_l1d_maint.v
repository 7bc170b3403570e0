module chl_l1d_maint (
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
    gack_valid,
    gack_ready,
    gack_id,
    snp_valid,
    snp_ready,
    snp_line,
    snp_kind,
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
    at_step_granted,
    mt_at_accept,
    at_step_line,
    at_step_read,
    at_step_write,
    at_step_bank,
    mt_at_m1,
    mt_at_owned_m1,
    mt_at_way_m1,
    at_lr_hold,
    at_resv_line,
    mt_leave_valid_m1,
    mt_leave_line_m1,
    mt_ma_valid,
    mt_ma_set,
    mt_look_valid_m0,
    mt_look_set_m0,
    mt_look_tag_m0,
    tag_sh_hit,
    tag_sh_way,
    tag_sh_state,
    tag_sh_victim_way,
    tag_sh_victim_state,
    tag_sh_victim_tag,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_state_way_m1,
    mt_state_m1,
    mt_grant_m1,
    mt_read_m1,
    mt_read_banks_m1,
    mt_read_set_m1,
    mt_read_way_m1,
    dat_rdata,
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
    mt_ev_snoop_dirty
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input gnt_valid;
  output gnt_ready;
  input [MSHR_TAG_W-1:0] gnt_id;
  input gnt_perm;
  input gnt_err;
  input [LINE_DATA_W-1:0] gnt_data;
  input [LINE_W-1:0] ms_gnt_line;
  input ms_gnt_kind;
  output gack_valid;
  input gack_ready;
  output [MSHR_TAG_W-1:0] gack_id;
  input snp_valid;
  output snp_ready;
  input [LINE_W-1:0] snp_line;
  input snp_kind;
  output srsp_valid;
  input srsp_ready;
  output srsp_held;
  output srsp_dirty;
  output [LINE_DATA_W-1:0] srsp_data;
  output wb_valid;
  input wb_ready;
  output [LINE_W-1:0] wb_line;
  output wb_kind;
  output [LINE_DATA_W-1:0] wb_data;
  input wback_valid;
  output coh_valid;
  input coh_ready;
  output [LINE_W-1:0] coh_line;
  output coh_kind;
  output l1fill_valid;
  output [MSHR_TAG_W-1:0] l1fill_tag;
  input at_step_valid;
  input at_step_granted;
  output mt_at_accept;
  input [LINE_W-1:0] at_step_line;
  input at_step_read;
  input at_step_write;
  input [BANK_W-1:0] at_step_bank;
  output mt_at_m1;
  output mt_at_owned_m1;
  output [WAY_W-1:0] mt_at_way_m1;
  input at_lr_hold;
  input [LINE_W-1:0] at_resv_line;
  output mt_leave_valid_m1;
  output [LINE_W-1:0] mt_leave_line_m1;
  output mt_ma_valid;
  output [SET_W-1:0] mt_ma_set;
  output mt_look_valid_m0;
  output [SET_W-1:0] mt_look_set_m0;
  output [TAG_W-1:0] mt_look_tag_m0;
  input tag_sh_hit;
  input [WAY_W-1:0] tag_sh_way;
  input [STATE_W-1:0] tag_sh_state;
  input [WAY_W-1:0] tag_sh_victim_way;
  input [STATE_W-1:0] tag_sh_victim_state;
  input [TAG_W-1:0] tag_sh_victim_tag;
  output mt_state_we_m1;
  output [SET_W-1:0] mt_state_set_m1;
  output [WAY_W-1:0] mt_state_way_m1;
  output [STATE_W-1:0] mt_state_m1;
  output mt_grant_m1;
  output mt_read_m1;
  output [BANKS-1:0] mt_read_banks_m1;
  output [SET_W-1:0] mt_read_set_m1;
  output [WAY_W-1:0] mt_read_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output mt_install_we_m2;
  output [SET_W-1:0] mt_install_set_m2;
  output [WAY_W-1:0] mt_install_way_m2;
  output [TAG_W-1:0] mt_install_tag_m2;
  output [STATE_W-1:0] mt_install_state_m2;
  output mt_fill_we_m2;
  output [SET_W-1:0] mt_fill_set_m2;
  output [WAY_W-1:0] mt_fill_way_m2;
  output [LINE_DATA_W-1:0] mt_fill_data_m2;
  output mt_fill_valid_m2;
  output [MSHR_TAG_W-1:0] mt_fill_id_m2;
  output mt_fill_err_m2;
  output [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  output [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;
  output mt_ev_fill;
  output mt_ev_writeback;
  output mt_ev_snoop;
  output mt_ev_snoop_dirty;

  localparam SRSP_SLOTS = 4;
  localparam SRSP_W = 2;
  localparam SRSP_CNT_W = 3;
  localparam WB_CNT_W = $clog2(L1D_WB_ENTRIES + 1);
  localparam GRANT_HOLD = 4;
  localparam HOLD_W = 3;
  localparam WB_LAST_SLOT = L1D_WB_ENTRIES - 1;
  localparam [WB_W-1:0] WB_LAST = WB_LAST_SLOT[WB_W-1:0];
  localparam [WB_CNT_W-1:0] WB_ONE = 1;
  localparam [WB_CNT_W-1:0] WB_ALL = L1D_WB_ENTRIES;
  localparam [SRSP_CNT_W-1:0] SRSP_ONE = 1;
  localparam [SRSP_CNT_W-1:0] SRSP_ALL = SRSP_SLOTS;
  localparam [HOLD_W-1:0] HOLD_START = GRANT_HOLD;
  localparam [BANKS-1:0] ALL_BANKS = {BANKS{1'b1}};
  localparam [BANKS-1:0] FIRST_BANK = 1;
  localparam [L1D_WB_ENTRIES-1:0] WB_FIRST = 1;
  localparam [SRSP_SLOTS-1:0] SRSP_FIRST = 1;

  function [WB_W-1:0] wb_next;
    input [WB_W-1:0] pointer;
    begin
      wb_next = (pointer == WB_LAST) ? {WB_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  function [WB_W-1:0] wb_index;
    input [L1D_WB_ENTRIES-1:0] onehot;
    integer position;
    begin
      wb_index = {WB_W{1'b0}};
      for (position = 0; position < L1D_WB_ENTRIES; position = position + 1) begin
        wb_index = wb_index | ({WB_W{onehot[position]}} & position[WB_W-1:0]);
      end
    end
  endfunction

  reg gack_valid;
  reg [MSHR_TAG_W-1:0] gack_id;
  reg srsp_valid;
  reg wb_valid;
  reg coh_valid;
  reg coh_kind;
  reg mt_at_m1;
  reg mt_at_owned_m1;
  reg mt_leave_valid_m1;
  reg [LINE_W-1:0] mt_leave_line_m1;
  reg mt_state_we_m1;
  reg [STATE_W-1:0] mt_state_m1;
  reg mt_grant_m1;
  reg mt_read_m1;
  reg [BANKS-1:0] mt_read_banks_m1;
  reg mt_install_we_m2;
  reg [STATE_W-1:0] mt_install_state_m2;
  reg mt_fill_valid_m2;
  reg [MSHR_TAG_W-1:0] mt_fill_id_m2;
  reg mt_fill_err_m2;
  reg [L1D_WB_ENTRIES-1:0] mt_wb_valid;
  reg [L1D_WB_ENTRIES*LINE_W-1:0] mt_wb_line;

  // the notices need no flow control, and the bound checker asserts coh_ready with each
  wire unused_coh_ready = coh_ready;

  // run flop, turn, credits and the grant hold
  reg mt_run;
  reg [OPK_W-1:0] mt_turn;
  reg mt_gnt_busy;
  reg [WB_CNT_W-1:0] mt_wb_credit;
  reg [SRSP_CNT_W-1:0] mt_srsp_credit;
  reg [HOLD_W-1:0] mt_hold_count;
  reg [LINE_W-1:0] mt_hold_line;
  reg mt_getm_after;
  reg [SET_W-1:0] mt_getm_set_after;
  reg mt_getm_step_after;

  // M0
  reg mt_valid_m0;
  reg [OPK_W-1:0] mt_kind_m0;
  reg [LINE_W-1:0] mt_line_m0;
  reg [MSHR_TAG_W-1:0] mt_id_m0;
  reg mt_perm_m0;
  reg mt_err_m0;
  reg mt_getm_m0;
  reg mt_toi_m0;
  reg mt_at_read_m0;
  reg mt_at_write_m0;
  reg [BANK_W-1:0] mt_at_bank_m0;

  // A grant is accepted only while no other grant is between its MA and its GrantAck, so one
  // register holds the granted line until M2.
  reg [LINE_DATA_W-1:0] mt_gnt_data;

  // M1
  reg mt_valid_m1;
  reg mt_ack_m1;
  reg mt_snoop_m1;
  reg [LINE_W-1:0] mt_line_m1;
  reg [MSHR_TAG_W-1:0] mt_id_m1;
  reg mt_err_m1;
  reg mt_getm_m1;
  reg mt_exclusive_m1;
  reg [WAY_W-1:0] mt_way_m1;
  reg mt_put_m1;
  reg mt_put_dirty_m1;
  reg mt_held_m1;
  reg mt_dirty_m1;
  reg mt_buffered_m1;
  reg [WB_W-1:0] mt_wb_slot_m1;

  // M2
  reg mt_snoop_m2;
  reg [LINE_W-1:0] mt_line_m2;
  reg mt_getm_m2;
  reg [WAY_W-1:0] mt_way_m2;
  reg mt_put_m2;
  reg mt_put_dirty_m2;
  reg [LINE_W-1:0] mt_victim_line_m2;
  reg mt_held_m2;
  reg mt_dirty_m2;
  reg mt_buffered_m2;
  reg [WB_W-1:0] mt_wb_slot_m2;

  // writeback buffer
  reg [L1D_WB_ENTRIES-1:0] mt_wb_kind;
  reg [L1D_WB_ENTRIES*LINE_DATA_W-1:0] mt_wb_data;
  reg [WB_W-1:0] mt_wb_head;
  reg [WB_W-1:0] mt_wb_send;
  reg [WB_W-1:0] mt_wb_tail;
  reg [WB_CNT_W-1:0] mt_wb_unsent;
  reg [WB_CNT_W-1:0] mt_wb_sent;

  // snoop response queue
  reg [SRSP_SLOTS-1:0] mt_srsp_held;
  reg [SRSP_SLOTS-1:0] mt_srsp_dirty;
  reg [SRSP_SLOTS*LINE_DATA_W-1:0] mt_srsp_data;
  reg [SRSP_W-1:0] mt_srsp_head;
  reg [SRSP_W-1:0] mt_srsp_tail;
  reg [SRSP_CNT_W-1:0] mt_srsp_count;

  // MA: entry conditions
  wire [SET_W-1:0] gnt_set = ms_gnt_line[SET_W-1:0];
  wire [SET_W-1:0] snp_set = snp_line[SET_W-1:0];
  wire [SET_W-1:0] at_set = at_step_line[SET_W-1:0];
  wire [SET_W-1:0] mt_set_m0 = mt_line_m0[SET_W-1:0];
  wire [SET_W-1:0] mt_set_m1 = mt_line_m1[SET_W-1:0];
  wire mt_atomic_m0 = mt_valid_m0 & (mt_kind_m0 == OPK_ATOMIC);
  wire mt_getm_gnt_m0 = mt_valid_m0 & (mt_kind_m0 == OPK_GRANT) & (mt_getm_m0 == ACQ_GETM);

  wire gnt_set_busy = (mt_valid_m0 & (mt_set_m0 == gnt_set)) |
      (mt_valid_m1 & (mt_set_m1 == gnt_set));
  wire snp_set_busy = (mt_valid_m0 & (mt_set_m0 == snp_set)) |
      (mt_valid_m1 & (mt_set_m1 == snp_set));
  wire at_set_busy = (mt_valid_m0 & (mt_set_m0 == at_set)) | (mt_valid_m1 & (mt_set_m1 == at_set));
  wire snp_lr_held = at_lr_hold & (snp_line == at_resv_line);
  wire snp_gnt_held = (mt_hold_count != {HOLD_W{1'b0}}) & (snp_line == mt_hold_line);

  // A GetM grant keeps MA empty in its M2 and closed to its set in the cycle after. The store
  // lane that waited on it then finds M0 free for its lookup and is ready before another op of
  // the set can take the line. The atomic step that waited on the grant may still enter in the
  // cycle after, so that it is in before the hold ends.
  wire getm_fill_m2 = mt_fill_valid_m2 & (mt_getm_m2 == ACQ_GETM);
  wire gnt_set_after = mt_getm_after & (mt_getm_set_after == gnt_set);
  wire snp_set_after = mt_getm_after & (mt_getm_set_after == snp_set);
  wire at_set_after = mt_getm_after & (mt_getm_set_after == at_set) & ~mt_getm_step_after;

  wire gnt_ok = gnt_valid & ~gnt_set_busy & ~gnt_set_after & ~mt_atomic_m0 & ~mt_gnt_busy &
      (mt_wb_credit != {WB_CNT_W{1'b0}});
  wire snp_ok = snp_valid & ~snp_set_busy & ~snp_set_after & ~snp_lr_held & ~snp_gnt_held &
      (mt_srsp_credit != {SRSP_CNT_W{1'b0}});
  // no atomic step beside a GetM grant in M0, so that its bank write misses the store lane's
  // ready cycle
  wire at_ok = at_step_valid & ~at_set_busy & ~at_set_after & ~mt_getm_gnt_m0;
  wire ma_run = mt_run & ~getm_fill_m2;

  // MA: one operation a cycle, mt_turn first and then in source order
  wire turn_gnt = mt_turn == OPK_GRANT;
  wire turn_snp = mt_turn == OPK_SNOOP;
  wire turn_at = mt_turn == OPK_ATOMIC;

  wire pick_gnt = ma_run & gnt_ok & (turn_gnt | (turn_snp & ~snp_ok & ~at_ok) | (turn_at & ~at_ok));
  wire pick_snp = ma_run & snp_ok & (turn_snp | (turn_at & ~at_ok & ~gnt_ok) | (turn_gnt & ~gnt_ok));
  wire pick_at = ma_run & at_ok & (turn_at | (turn_gnt & ~gnt_ok & ~snp_ok) | (turn_snp & ~snp_ok));

  assign gnt_ready = pick_gnt;
  assign snp_ready = pick_snp;
  assign mt_at_accept = pick_at;

  wire [LINE_W-1:0] ma_line = pick_gnt ? ms_gnt_line : (pick_snp ? snp_line : at_step_line);
  wire [ OPK_W-1:0] ma_kind = pick_gnt ? OPK_GRANT : (pick_snp ? OPK_SNOOP : OPK_ATOMIC);

  assign mt_ma_valid = pick_gnt | pick_snp | pick_at;
  assign mt_ma_set   = ma_line[SET_W-1:0];

  wire gack_fire = gack_valid & gack_ready;
  wire srsp_fire = srsp_valid & srsp_ready;
  wire wb_fire = wb_valid & wb_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_run <= 1'b0;
      mt_turn <= OPK_GRANT;
      mt_gnt_busy <= 1'b0;
      mt_valid_m0 <= 1'b0;
      mt_kind_m0 <= OPK_GRANT;
      mt_line_m0 <= {LINE_W{1'b0}};
      mt_id_m0 <= {MSHR_TAG_W{1'b0}};
      mt_perm_m0 <= PERM_S;
      mt_err_m0 <= 1'b0;
      mt_getm_m0 <= ACQ_GETS;
      mt_toi_m0 <= SNP_TOS;
      mt_at_read_m0 <= 1'b0;
      mt_at_write_m0 <= 1'b0;
      mt_at_bank_m0 <= {BANK_W{1'b0}};
    end else begin
      mt_run <= 1'b1;
      if (pick_gnt) mt_turn <= OPK_SNOOP;
      else if (pick_snp) mt_turn <= OPK_ATOMIC;
      else if (pick_at) mt_turn <= OPK_GRANT;
      mt_gnt_busy <= pick_gnt | (mt_gnt_busy & ~gack_fire);
      mt_valid_m0 <= mt_ma_valid;
      if (mt_ma_valid) begin
        mt_kind_m0 <= ma_kind;
        mt_line_m0 <= ma_line;
        mt_id_m0 <= gnt_id;
        mt_perm_m0 <= gnt_perm;
        mt_err_m0 <= gnt_err;
        mt_getm_m0 <= ms_gnt_kind;
        mt_toi_m0 <= snp_kind;
        mt_at_read_m0 <= at_step_read;
        mt_at_write_m0 <= at_step_write;
        mt_at_bank_m0 <= at_step_bank;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_gnt) mt_gnt_data <= gnt_data;
  end

  // M0: lookup of the set
  assign mt_look_valid_m0 = mt_valid_m0;
  assign mt_look_set_m0   = mt_set_m0;
  assign mt_look_tag_m0   = mt_line_m0[LINE_W-1:SET_W];

  wire gnt_m0 = mt_valid_m0 & (mt_kind_m0 == OPK_GRANT);
  wire snoop_m0 = mt_valid_m0 & (mt_kind_m0 == OPK_SNOOP);
  wire fill_m0 = gnt_m0 & ~mt_err_m0;
  wire found_s_m0 = tag_sh_hit & (tag_sh_state == STATE_S);
  wire found_e_m0 = tag_sh_hit & (tag_sh_state == STATE_E);
  wire found_m_m0 = tag_sh_hit & (tag_sh_state == STATE_M);

  // grant: the way of a copy in S, else the victim
  wire victim_way_m0 = fill_m0 & ~tag_sh_hit;
  wire victim_m0 = victim_way_m0 & (tag_sh_victim_state != STATE_I);
  wire victim_dirty_m0 = victim_m0 & (tag_sh_victim_state == STATE_M);
  wire victim_put_m0 = victim_dirty_m0 | (victim_m0 & (tag_sh_victim_state == STATE_E));
  wire [LINE_W-1:0] victim_line_m0 = {tag_sh_victim_tag, mt_set_m0};

  // snoop: the tags, else the writeback buffer
  wire snoop_hit_m0 = snoop_m0 & tag_sh_hit;
  wire snoop_dirty_m0 = snoop_hit_m0 & found_m_m0;
  wire snoop_write_m0 = snoop_hit_m0 & (mt_toi_m0 | ~found_s_m0);
  wire [L1D_WB_ENTRIES-1:0] wb_match_m0;
  genvar slot;

  generate
    for (slot = 0; slot < L1D_WB_ENTRIES; slot = slot + 1) begin : g_wb_match
      assign wb_match_m0[slot] = mt_wb_valid[slot] &
          (mt_wb_line[slot*LINE_W+:LINE_W] == mt_line_m0);
    end
  endgenerate

  wire buffered_m0 = snoop_m0 & ~tag_sh_hit & (|wb_match_m0);

  // atomic step: E or M found
  wire owned_m0 = mt_atomic_m0 & (found_e_m0 | found_m_m0);
  wire at_write_m0 = owned_m0 & mt_at_write_m0 & found_e_m0;
  wire at_read_m0 = owned_m0 & mt_at_read_m0;

  reg [STATE_W-1:0] new_state_m0;

  always @(*) begin
    if (mt_atomic_m0) new_state_m0 = STATE_M;
    else if (snoop_m0 & ~mt_toi_m0) new_state_m0 = STATE_S;
    else new_state_m0 = STATE_I;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_valid_m1 <= 1'b0;
      mt_ack_m1 <= 1'b0;
      mt_snoop_m1 <= 1'b0;
      mt_put_m1 <= 1'b0;
      mt_held_m1 <= 1'b0;
      mt_state_we_m1 <= 1'b0;
      mt_read_m1 <= 1'b0;
      mt_grant_m1 <= 1'b0;
      mt_at_m1 <= 1'b0;
      mt_at_owned_m1 <= 1'b0;
      mt_leave_valid_m1 <= 1'b0;
      coh_valid <= 1'b0;
      mt_line_m1 <= {LINE_W{1'b0}};
      mt_id_m1 <= {MSHR_TAG_W{1'b0}};
      mt_err_m1 <= 1'b0;
      mt_getm_m1 <= ACQ_GETS;
      mt_exclusive_m1 <= 1'b0;
      mt_way_m1 <= {WAY_W{1'b0}};
      mt_put_dirty_m1 <= 1'b0;
      mt_dirty_m1 <= 1'b0;
      mt_buffered_m1 <= 1'b0;
      mt_wb_slot_m1 <= {WB_W{1'b0}};
      mt_state_m1 <= STATE_I;
      mt_read_banks_m1 <= {BANKS{1'b0}};
      mt_leave_line_m1 <= {LINE_W{1'b0}};
      coh_kind <= COH_INVALIDATE;
    end else begin
      mt_valid_m1 <= mt_valid_m0;
      mt_ack_m1 <= gnt_m0;
      mt_snoop_m1 <= snoop_m0;
      mt_put_m1 <= victim_put_m0;
      mt_held_m1 <= snoop_hit_m0 | buffered_m0;
      mt_state_we_m1 <= victim_m0 | snoop_write_m0 | at_write_m0;
      mt_read_m1 <= victim_dirty_m0 | snoop_dirty_m0 | at_read_m0;
      mt_grant_m1 <= fill_m0;
      mt_at_m1 <= mt_atomic_m0;
      mt_at_owned_m1 <= owned_m0;
      mt_leave_valid_m1 <= victim_m0 | snoop_hit_m0 | buffered_m0;
      coh_valid <= victim_m0 | (snoop_hit_m0 & mt_toi_m0);
      if (mt_valid_m0) begin
        mt_line_m1 <= mt_line_m0;
        mt_id_m1 <= mt_id_m0;
        mt_err_m1 <= mt_err_m0;
        mt_getm_m1 <= mt_getm_m0;
        mt_exclusive_m1 <= (mt_getm_m0 == ACQ_GETM) | (mt_perm_m0 == PERM_E);
        mt_way_m1 <= victim_way_m0 ? tag_sh_victim_way : tag_sh_way;
        mt_put_dirty_m1 <= victim_dirty_m0;
        mt_dirty_m1 <= snoop_dirty_m0;
        mt_buffered_m1 <= buffered_m0;
        mt_wb_slot_m1 <= wb_index(wb_match_m0);
        mt_state_m1 <= new_state_m0;
        mt_read_banks_m1 <= mt_atomic_m0 ? (FIRST_BANK << mt_at_bank_m0) : ALL_BANKS;
        mt_leave_line_m1 <= gnt_m0 ? victim_line_m0 : mt_line_m0;
        coh_kind <= gnt_m0 ? COH_EVICT : COH_INVALIDATE;
      end
    end
  end

  // M1: state change, notice and readout
  assign mt_state_set_m1 = mt_set_m1;
  assign mt_state_way_m1 = mt_way_m1;
  assign mt_read_set_m1 = mt_set_m1;
  assign mt_read_way_m1 = mt_way_m1;
  assign mt_at_way_m1 = mt_way_m1;
  assign coh_line = mt_leave_line_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_snoop_m2 <= 1'b0;
      mt_install_we_m2 <= 1'b0;
      mt_put_m2 <= 1'b0;
      mt_fill_valid_m2 <= 1'b0;
      gack_valid <= 1'b0;
      mt_line_m2 <= {LINE_W{1'b0}};
      mt_getm_m2 <= ACQ_GETS;
      mt_way_m2 <= {WAY_W{1'b0}};
      mt_install_state_m2 <= STATE_I;
      mt_put_dirty_m2 <= 1'b0;
      mt_victim_line_m2 <= {LINE_W{1'b0}};
      mt_held_m2 <= 1'b0;
      mt_dirty_m2 <= 1'b0;
      mt_buffered_m2 <= 1'b0;
      mt_wb_slot_m2 <= {WB_W{1'b0}};
      mt_fill_id_m2 <= {MSHR_TAG_W{1'b0}};
      mt_fill_err_m2 <= 1'b0;
      gack_id <= {MSHR_TAG_W{1'b0}};
    end else begin
      mt_snoop_m2 <= mt_snoop_m1;
      mt_install_we_m2 <= mt_grant_m1;
      mt_put_m2 <= mt_put_m1;
      mt_fill_valid_m2 <= mt_ack_m1;
      gack_valid <= mt_ack_m1 | (gack_valid & ~gack_fire);
      if (mt_valid_m1) begin
        mt_line_m2 <= mt_line_m1;
        mt_getm_m2 <= mt_getm_m1;
        mt_way_m2 <= mt_way_m1;
        mt_install_state_m2 <= mt_exclusive_m1 ? STATE_E : STATE_S;
        mt_put_dirty_m2 <= mt_put_dirty_m1;
        mt_victim_line_m2 <= mt_leave_line_m1;
        mt_held_m2 <= mt_held_m1;
        mt_dirty_m2 <= mt_dirty_m1;
        mt_buffered_m2 <= mt_buffered_m1;
        mt_wb_slot_m2 <= mt_wb_slot_m1;
      end
      if (mt_ack_m1) begin
        mt_fill_id_m2 <= mt_id_m1;
        mt_fill_err_m2 <= mt_err_m1;
        gack_id <= mt_id_m1;
      end
    end
  end

  // M2: fill and install
  assign mt_install_set_m2 = mt_line_m2[SET_W-1:0];
  assign mt_install_way_m2 = mt_way_m2;
  assign mt_install_tag_m2 = mt_line_m2[LINE_W-1:SET_W];
  assign mt_fill_we_m2 = mt_install_we_m2;
  assign mt_fill_set_m2 = mt_line_m2[SET_W-1:0];
  assign mt_fill_way_m2 = mt_way_m2;
  assign mt_fill_data_m2 = mt_gnt_data;
  assign l1fill_valid = mt_fill_valid_m2;
  assign l1fill_tag = mt_fill_id_m2;

  // grant hold, from the install of a GetM grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_hold_count <= {HOLD_W{1'b0}};
      mt_hold_line  <= {LINE_W{1'b0}};
    end else if (mt_install_we_m2 & (mt_getm_m2 == ACQ_GETM)) begin
      mt_hold_count <= HOLD_START;
      mt_hold_line  <= mt_line_m2;
    end else if (mt_hold_count != {HOLD_W{1'b0}}) begin
      mt_hold_count <= mt_hold_count - 1'b1;
    end
  end

  // set of a GetM grant in the cycle after its M2, and whether the atomic step waited on it
  // The atomic unit holds one request, so a step that was filled by this grant is the only step
  // that can be valid in the cycle after.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_getm_after <= 1'b0;
      mt_getm_set_after <= {SET_W{1'b0}};
      mt_getm_step_after <= 1'b0;
    end else begin
      mt_getm_after <= getm_fill_m2;
      mt_getm_step_after <= getm_fill_m2 & at_step_granted;
      if (getm_fill_m2) mt_getm_set_after <= mt_line_m2[SET_W-1:0];
    end
  end

  // writeback buffer, in order: written at the tail, sent from mt_wb_send, acknowledged at the head
  wire wb_ack = wback_valid & (mt_wb_sent != {WB_CNT_W{1'b0}});
  wire wb_release = mt_fill_valid_m2 & ~mt_put_m2;
  wire [L1D_WB_ENTRIES-1:0] wb_put_slots = {L1D_WB_ENTRIES{mt_put_m2}} & (WB_FIRST << mt_wb_tail);
  wire [L1D_WB_ENTRIES-1:0] wb_ack_slots = {L1D_WB_ENTRIES{wb_ack}} & (WB_FIRST << mt_wb_head);
  wire [LINE_DATA_W-1:0] wb_put_data = {LINE_DATA_W{mt_put_dirty_m2}} & dat_rdata;

  wire [WB_CNT_W-1:0] wb_unsent_next = mt_wb_unsent + ({WB_CNT_W{mt_put_m2}} & WB_ONE) -
      ({WB_CNT_W{wb_fire}} & WB_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_wb_valid <= {L1D_WB_ENTRIES{1'b0}};
      mt_wb_credit <= WB_ALL;
      mt_wb_head <= {WB_W{1'b0}};
      mt_wb_send <= {WB_W{1'b0}};
      mt_wb_tail <= {WB_W{1'b0}};
      mt_wb_unsent <= {WB_CNT_W{1'b0}};
      mt_wb_sent <= {WB_CNT_W{1'b0}};
      wb_valid <= 1'b0;
    end else begin
      mt_wb_valid <= (mt_wb_valid | wb_put_slots) & ~wb_ack_slots;
      mt_wb_credit <= mt_wb_credit - ({WB_CNT_W{pick_gnt}} & WB_ONE) +
          ({WB_CNT_W{wb_release}} & WB_ONE) + ({WB_CNT_W{wb_ack}} & WB_ONE);
      if (mt_put_m2) mt_wb_tail <= wb_next(mt_wb_tail);
      if (wb_fire) mt_wb_send <= wb_next(mt_wb_send);
      if (wb_ack) mt_wb_head <= wb_next(mt_wb_head);
      mt_wb_unsent <= wb_unsent_next;
      mt_wb_sent <= mt_wb_sent + ({WB_CNT_W{wb_fire}} & WB_ONE) - ({WB_CNT_W{wb_ack}} & WB_ONE);
      wb_valid <= wb_unsent_next != {WB_CNT_W{1'b0}};
    end
  end

  // An acknowledged entry keeps its line and data. It is written again no earlier than the M2
  // of a grant accepted after the acknowledgement, which is after the M2 of every snoop that
  // found it.
  generate
    for (slot = 0; slot < L1D_WB_ENTRIES; slot = slot + 1) begin : g_wb_slot
      always @(posedge clk) begin
        if (wb_put_slots[slot]) begin
          mt_wb_line[slot*LINE_W+:LINE_W] <= mt_victim_line_m2;
          mt_wb_kind[slot] <= mt_put_dirty_m2 ? WB_PUTM : WB_PUTE;
          mt_wb_data[slot*LINE_DATA_W+:LINE_DATA_W] <= wb_put_data;
        end
      end
    end
  endgenerate

  assign wb_line = mt_wb_line[mt_wb_send*LINE_W+:LINE_W];
  assign wb_kind = mt_wb_kind[mt_wb_send];
  assign wb_data = mt_wb_data[mt_wb_send*LINE_DATA_W+:LINE_DATA_W];

  // snoop response queue
  wire srsp_push = mt_snoop_m2;
  wire buffered_dirty_m2 = mt_buffered_m2 & (mt_wb_kind[mt_wb_slot_m2] == WB_PUTM);
  wire srsp_push_dirty = mt_dirty_m2 | buffered_dirty_m2;
  wire [LINE_DATA_W-1:0] srsp_push_data =
      ({LINE_DATA_W{mt_dirty_m2}} & dat_rdata) |
      ({LINE_DATA_W{buffered_dirty_m2}} &
       mt_wb_data[mt_wb_slot_m2*LINE_DATA_W+:LINE_DATA_W]);

  wire [SRSP_CNT_W-1:0] srsp_count_next = mt_srsp_count + ({SRSP_CNT_W{srsp_push}} & SRSP_ONE) -
      ({SRSP_CNT_W{srsp_fire}} & SRSP_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_srsp_credit <= SRSP_ALL;
      mt_srsp_head <= {SRSP_W{1'b0}};
      mt_srsp_tail <= {SRSP_W{1'b0}};
      mt_srsp_count <= {SRSP_CNT_W{1'b0}};
      srsp_valid <= 1'b0;
    end else begin
      mt_srsp_credit <= mt_srsp_credit - ({SRSP_CNT_W{pick_snp}} & SRSP_ONE) +
          ({SRSP_CNT_W{srsp_fire}} & SRSP_ONE);
      if (srsp_push) mt_srsp_tail <= mt_srsp_tail + 1'b1;
      if (srsp_fire) mt_srsp_head <= mt_srsp_head + 1'b1;
      mt_srsp_count <= srsp_count_next;
      srsp_valid <= srsp_count_next != {SRSP_CNT_W{1'b0}};
    end
  end

  wire [SRSP_SLOTS-1:0] srsp_push_slots = {SRSP_SLOTS{srsp_push}} & (SRSP_FIRST << mt_srsp_tail);

  generate
    for (slot = 0; slot < SRSP_SLOTS; slot = slot + 1) begin : g_srsp_slot
      always @(posedge clk) begin
        if (srsp_push_slots[slot]) begin
          mt_srsp_held[slot] <= mt_held_m2;
          mt_srsp_dirty[slot] <= srsp_push_dirty;
          mt_srsp_data[slot*LINE_DATA_W+:LINE_DATA_W] <= srsp_push_data;
        end
      end
    end
  endgenerate

  assign srsp_held = mt_srsp_held[mt_srsp_head];
  assign srsp_dirty = mt_srsp_dirty[mt_srsp_head];
  assign srsp_data = mt_srsp_data[mt_srsp_head*LINE_DATA_W+:LINE_DATA_W];

  // events
  assign mt_ev_fill = mt_fill_valid_m2;
  assign mt_ev_writeback = wb_fire;
  assign mt_ev_snoop = snp_valid & snp_ready;
  assign mt_ev_snoop_dirty = srsp_fire & srsp_dirty;

endmodule
