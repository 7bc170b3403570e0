module chl_ldpipe_chk (
    clk,
    rst_n,
    la_valid,
    la_ready,
    la_idx,
    la_addr,
    la_ppn2,
    la_fault,
    la_cause,
    rp_pick,
    rp_s0_valid,
    rp_s0_idx,
    lp_s0_idx,
    lq_rd_rob,
    lq_rd_op,
    lq_rd_mask,
    lq_rd_sqpos,
    lq_rd_line,
    lq_rd_start,
    lq_rd_end,
    lp_s1_valid,
    lp_s1_search,
    lp_s1_idx,
    lp_s1_line,
    lp_s1_start,
    lp_s1_end,
    lp_s1_mask,
    lp_s1_mask_lo,
    sq_s1_hit,
    sq_s1_hit_oh,
    sq_s1_unknown,
    sb_s1_hit,
    sb_s1_hit_oh,
    l1_req_valid,
    l1_req_ready,
    l1_req_addr,
    l1_req_size,
    lp_s2_sq_sel,
    lp_s2_sb_sel,
    sq_s2_rob,
    sq_s2_kind,
    sq_s2_start,
    sq_s2_end,
    sq_s2_split,
    sq_s2_data,
    sq_s2_data_ready,
    sb_s2_data,
    sb_s2_mask,
    sb_s2_dw,
    lp_s2_wr,
    lp_s2_idx,
    lp_s2_fwd_valid,
    lp_s2_fwd_sb,
    lp_s2_fwd_rob,
    l1_rsp_valid,
    l1_rsp_status,
    l1_rsp_tag,
    l1_rsp_data,
    fill_valid,
    fill_tag,
    lp_s3_valid,
    lp_s3_idx,
    lp_s3_done,
    lp_s3_wait,
    lp_s3_wait_arg,
    wb_valid,
    wb_rob,
    wb_idx,
    wb_data,
    wb_exc,
    wb_cause,
    fl_valid,
    fl_rob,
    reg_conservative,
    lp_ev_forward,
    lp_ev_replay,
    lp_ev_wait,
    lp_s1_rob,
    lp_s2_valid,
    lp_s2_rob,
    lp_s3_rob
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input clk;
  input rst_n;
  input la_valid;
  input la_ready;
  input [LQ_IDX_W-1:0] la_idx;
  input [PA_W-1:0] la_addr;
  input [PPN_W-1:0] la_ppn2;
  input la_fault;
  input [CAUSE_W-1:0] la_cause;
  input rp_pick;
  input rp_s0_valid;
  input [LQ_IDX_W-1:0] rp_s0_idx;
  input [LQ_IDX_W-1:0] lp_s0_idx;
  input [ROB_POS_W-1:0] lq_rd_rob;
  input [OP_W-1:0] lq_rd_op;
  input [SQ_ENTRIES-1:0] lq_rd_mask;
  input [SQ_PTR_W-1:0] lq_rd_sqpos;
  input [LINE_W-1:0] lq_rd_line;
  input [LINE_OFF_W-1:0] lq_rd_start;
  input [LINE_OFF_W-1:0] lq_rd_end;
  input lp_s1_valid;
  input lp_s1_search;
  input [LQ_IDX_W-1:0] lp_s1_idx;
  input [LINE_W-1:0] lp_s1_line;
  input [LINE_OFF_W-1:0] lp_s1_start;
  input [LINE_OFF_W-1:0] lp_s1_end;
  input [SQ_ENTRIES-1:0] lp_s1_mask;
  input [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  input sq_s1_hit;
  input [SQ_ENTRIES-1:0] sq_s1_hit_oh;
  input sq_s1_unknown;
  input sb_s1_hit;
  input [SB_ENTRIES-1:0] sb_s1_hit_oh;
  input l1_req_valid;
  input l1_req_ready;
  input [PA_W-1:0] l1_req_addr;
  input [SIZE_W-1:0] l1_req_size;
  input [SQ_ENTRIES-1:0] lp_s2_sq_sel;
  input [SB_ENTRIES-1:0] lp_s2_sb_sel;
  input [ROB_POS_W-1:0] sq_s2_rob;
  input [KIND_W-1:0] sq_s2_kind;
  input [LINE_OFF_W-1:0] sq_s2_start;
  input [LINE_OFF_W-1:0] sq_s2_end;
  input sq_s2_split;
  input [DATA_W-1:0] sq_s2_data;
  input sq_s2_data_ready;
  input [DATA_W-1:0] sb_s2_data;
  input [DW_BYTES-1:0] sb_s2_mask;
  input [DW_IN_LINE_W-1:0] sb_s2_dw;
  input lp_s2_wr;
  input [LQ_IDX_W-1:0] lp_s2_idx;
  input lp_s2_fwd_valid;
  input lp_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp_s2_fwd_rob;
  input l1_rsp_valid;
  input [L1_STATUS_W-1:0] l1_rsp_status;
  input [MSHR_TAG_W-1:0] l1_rsp_tag;
  input [DATA_W-1:0] l1_rsp_data;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  input lp_s3_valid;
  input [LQ_IDX_W-1:0] lp_s3_idx;
  input lp_s3_done;
  input [WAIT_W-1:0] lp_s3_wait;
  input [WAIT_ARG_W-1:0] lp_s3_wait_arg;
  input wb_valid;
  input [ROB_POS_W-1:0] wb_rob;
  input [LQ_IDX_W-1:0] wb_idx;
  input [DATA_W-1:0] wb_data;
  input wb_exc;
  input [CAUSE_W-1:0] wb_cause;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input reg_conservative;
  input lp_ev_forward;
  input lp_ev_replay;
  input [WAIT_W-1:0] lp_ev_wait;
  input [ROB_POS_W-1:0] lp_s1_rob;
  input lp_s2_valid;
  input [ROB_POS_W-1:0] lp_s2_rob;
  input [ROB_POS_W-1:0] lp_s3_rob;

  // stage kills and transfers
  wire s0_take = rp_s0_valid || (la_valid && la_ready);
  wire s0_kill = fl_valid && !rob_older(lq_rd_rob, fl_rob);
  wire s1_kill = fl_valid && !rob_older(lp_s1_rob, fl_rob);
  wire s2_kill = fl_valid && !rob_older(lp_s2_rob, fl_rob);
  wire s3_kill = fl_valid && !rob_older(lp_s3_rob, fl_rob);
  wire s1_enter = s0_take && !s0_kill;
  wire s2_enter = lp_s1_valid && !s1_kill;
  wire s3_enter = lp_s2_valid && !s2_kill;
  wire s3_complete = lp_s3_valid && lp_s3_done;
  wire wb_enter = s3_complete && !s3_kill;
  wire l1_accept = l1_req_valid && l1_req_ready;

  // clear in reset and set by the first edge after it
  reg  running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // s0 read as seen in s1
  reg [ LQ_IDX_W-1:0] last_s0_idx;
  reg [ROB_POS_W-1:0] last_s0_rob;

  always @(posedge clk) begin
    last_s0_idx <= lp_s0_idx;
    last_s0_rob <= lq_rd_rob;
  end

  // reset values
  a_reset_quiet :
  assert property (@(posedge clk) !running |-> !la_ready && !lp_s1_valid &&
                   !l1_req_valid && !lp_s2_wr && !lp_s3_valid && !wb_valid &&
                   !lp_ev_forward && !lp_ev_replay)
  else $error("ldpipe: a ready or valid output is high in reset");

  // address port
  a_la_ready_register :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> la_ready == !$past(rp_pick))
  else $error("ldpipe: la_ready does not follow the previous cycle's replay pick");

  a_la_ready_reissue :
  assert property (@(posedge clk) disable iff (!rst_n) rp_s0_valid |-> !la_ready)
  else $error("ldpipe: la_ready high in the S0 cycle of a reissue");

  a_s0_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s0_idx == (rp_s0_valid ? rp_s0_idx : la_idx))
  else $error("ldpipe: S0 reads the wrong LQ entry");

  // stage progression
  a_s1_from_s0 :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> lp_s1_valid == $past(s1_enter))
  else $error("ldpipe: S1 valid does not match the S0 transfer");

  a_s1_index :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_valid |-> lp_s1_idx == last_s0_idx)
  else $error("ldpipe: S1 holds another LQ index than S0 read");

  a_s1_rob :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_valid |-> lp_s1_rob == last_s0_rob)
  else $error("ldpipe: S1 holds another ROB position than S0 read");

  a_s2_from_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> lp_s2_valid == $past(s2_enter))
  else $error("ldpipe: S2 valid does not match S1");

  a_s3_from_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> lp_s3_valid == $past(s3_enter))
  else $error("ldpipe: S3 valid does not match S2");

  // flush
  a_s0_flush :
  assert property (@(posedge clk) disable iff (!rst_n) s0_take && s0_kill |=> !lp_s1_valid)
  else $error("ldpipe: a load killed in S0 reached S1");

  a_s1_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_valid && s1_kill |=> !lp_s2_valid)
  else $error("ldpipe: a load killed in S1 reached S2");

  a_s2_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s2_valid && s2_kill |=> !lp_s3_valid)
  else $error("ldpipe: a load killed in S2 reached S3");

  a_s3_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s3_valid && s3_kill |=> !wb_valid)
  else $error("ldpipe: a load killed in S3 was written back");

  // l1d request and response
  a_request_from_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) l1_req_valid |-> lp_s1_valid && lp_s1_search)
  else $error("ldpipe: L1D request without a searching S1 load");

  a_request_for_search :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_search |-> l1_req_valid)
  else $error("ldpipe: searching S1 load without an L1D request");

  a_request_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1_req_valid |-> l1_req_addr == {lp_s1_line, lp_s1_start})
  else $error("ldpipe: L1D request address differs from the S1 search address");

  a_search_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_search |-> lp_s1_start <= lp_s1_end)
  else $error("ldpipe: S1 search with a byte range that leaves the line");

  a_response_timing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(rst_n, 2) |-> l1_rsp_valid == $past(l1_accept, 2))
  else $error("ldpipe: L1D response not exactly two cycles after an accepted request");

  // search results from the queues
  a_sq_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sq_s1_hit_oh))
  else $error("ldpipe: SQ search result is not one-hot or zero");

  a_sq_hit_flag :
  assert property (@(posedge clk) disable iff (!rst_n) sq_s1_hit == |sq_s1_hit_oh)
  else $error("ldpipe: SQ hit disagrees with its one-hot");

  a_sb_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sb_s1_hit_oh))
  else $error("ldpipe: SB search result is not one-hot or zero");

  a_sb_hit_flag :
  assert property (@(posedge clk) disable iff (!rst_n) sb_s1_hit == |sb_s1_hit_oh)
  else $error("ldpipe: SB hit disagrees with its one-hot");

  a_search_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lp_s1_search |-> !sq_s1_hit && !sq_s1_unknown && !sb_s1_hit)
  else $error("ldpipe: SQ or SB reports a hit with no search");

  // s2 selects
  a_sq_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lp_s2_sq_sel))
  else $error("ldpipe: SQ select is not one-hot or zero");

  a_sb_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lp_s2_sb_sel))
  else $error("ldpipe: SB select is not one-hot or zero");

  a_sel_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(|lp_s2_sq_sel && |lp_s2_sb_sel))
  else $error("ldpipe: SQ and SB selected together");

  a_sel_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lp_s2_valid |-> lp_s2_sq_sel == '0 && lp_s2_sb_sel == '0 && !lp_s2_wr)
  else $error("ldpipe: S2 selects or writes with no load in S2");

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s2_fwd_sb |-> lp_s2_fwd_valid && lp_s2_wr)
  else $error("ldpipe: SB forward recorded without a forward");

  // s3 outcome
  a_forward_completes :
  assert property (@(posedge clk) disable iff (!rst_n) lp_ev_forward |-> s3_complete && !s3_kill)
  else $error("ldpipe: forward event without a completing S3 load");

  a_replay_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_ev_replay |-> lp_s3_valid && !lp_s3_done && !s3_kill)
  else $error("ldpipe: replay event for a completing or missing S3 load");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && !s3_kill |-> s3_complete != lp_ev_replay)
  else $error("ldpipe: S3 load has no outcome or more than one");

  a_replay_wait_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_ev_replay |-> lp_ev_wait == lp_s3_wait && lp_s3_wait != WAIT_PRED)
  else $error("ldpipe: replay event with a wrong wait kind");

  // s4 writeback
  a_writeback_after_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> wb_valid == $past(wb_enter))
  else $error("ldpipe: writeback not exactly one cycle after a completing S3 load");

  a_writeback_index :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_idx == $past(lp_s3_idx))
  else $error("ldpipe: writeback names another LQ index than S3 completed");

  a_writeback_rob :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_rob == $past(lp_s3_rob))
  else $error("ldpipe: writeback names another ROB position than S3 completed");

endmodule

bind chl_ldpipe chl_ldpipe_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_ldpipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .la_valid(la_valid),
    .la_ready(la_ready),
    .la_idx(la_idx),
    .la_addr(la_addr),
    .la_ppn2(la_ppn2),
    .la_fault(la_fault),
    .la_cause(la_cause),
    .rp_pick(rp_pick),
    .rp_s0_valid(rp_s0_valid),
    .rp_s0_idx(rp_s0_idx),
    .lp_s0_idx(lp_s0_idx),
    .lq_rd_rob(lq_rd_rob),
    .lq_rd_op(lq_rd_op),
    .lq_rd_mask(lq_rd_mask),
    .lq_rd_sqpos(lq_rd_sqpos),
    .lq_rd_line(lq_rd_line),
    .lq_rd_start(lq_rd_start),
    .lq_rd_end(lq_rd_end),
    .lp_s1_valid(lp_s1_valid),
    .lp_s1_search(lp_s1_search),
    .lp_s1_idx(lp_s1_idx),
    .lp_s1_line(lp_s1_line),
    .lp_s1_start(lp_s1_start),
    .lp_s1_end(lp_s1_end),
    .lp_s1_mask(lp_s1_mask),
    .lp_s1_mask_lo(lp_s1_mask_lo),
    .sq_s1_hit(sq_s1_hit),
    .sq_s1_hit_oh(sq_s1_hit_oh),
    .sq_s1_unknown(sq_s1_unknown),
    .sb_s1_hit(sb_s1_hit),
    .sb_s1_hit_oh(sb_s1_hit_oh),
    .l1_req_valid(l1_req_valid),
    .l1_req_ready(l1_req_ready),
    .l1_req_addr(l1_req_addr),
    .l1_req_size(l1_req_size),
    .lp_s2_sq_sel(lp_s2_sq_sel),
    .lp_s2_sb_sel(lp_s2_sb_sel),
    .sq_s2_rob(sq_s2_rob),
    .sq_s2_kind(sq_s2_kind),
    .sq_s2_start(sq_s2_start),
    .sq_s2_end(sq_s2_end),
    .sq_s2_split(sq_s2_split),
    .sq_s2_data(sq_s2_data),
    .sq_s2_data_ready(sq_s2_data_ready),
    .sb_s2_data(sb_s2_data),
    .sb_s2_mask(sb_s2_mask),
    .sb_s2_dw(sb_s2_dw),
    .lp_s2_wr(lp_s2_wr),
    .lp_s2_idx(lp_s2_idx),
    .lp_s2_fwd_valid(lp_s2_fwd_valid),
    .lp_s2_fwd_sb(lp_s2_fwd_sb),
    .lp_s2_fwd_rob(lp_s2_fwd_rob),
    .l1_rsp_valid(l1_rsp_valid),
    .l1_rsp_status(l1_rsp_status),
    .l1_rsp_tag(l1_rsp_tag),
    .l1_rsp_data(l1_rsp_data),
    .fill_valid(fill_valid),
    .fill_tag(fill_tag),
    .lp_s3_valid(lp_s3_valid),
    .lp_s3_idx(lp_s3_idx),
    .lp_s3_done(lp_s3_done),
    .lp_s3_wait(lp_s3_wait),
    .lp_s3_wait_arg(lp_s3_wait_arg),
    .wb_valid(wb_valid),
    .wb_rob(wb_rob),
    .wb_idx(wb_idx),
    .wb_data(wb_data),
    .wb_exc(wb_exc),
    .wb_cause(wb_cause),
    .fl_valid(fl_valid),
    .fl_rob(fl_rob),
    .reg_conservative(reg_conservative),
    .lp_ev_forward(lp_ev_forward),
    .lp_ev_replay(lp_ev_replay),
    .lp_ev_wait(lp_ev_wait),
    .lp_s1_rob(lp_s1_rob),
    .lp_s2_valid(lp_s2_valid),
    .lp_s2_rob(lp_s2_rob),
    .lp_s3_rob(lp_s3_rob)
);
