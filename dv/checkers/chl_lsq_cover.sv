module chl_lsq_cover (
    clk,
    rst_n,
    dp_valid,
    dp_ready,
    fl_valid,
    alloc_lq_we0,
    alloc_lq_we1,
    alloc_lq_sqpos0,
    alloc_lq_sqpos1,
    alloc_sq_tail,
    alloc_sq_commit,
    sq_kill,
    sa_valid,
    sa_ready,
    sa_idx,
    sa_addr,
    sq_sd_fire,
    sd_idx,
    lp0_s1_valid,
    lp0_s1_search,
    lp0_s1_half,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_mask,
    sq_lp0_s1_hit,
    sq_lp0_s1_hit_oh,
    lp0_s2_sq_sel,
    sq_lp0_s2_data_ready,
    lp0_s3_valid,
    lp0_s3_wait,
    lp0_s3_wait_arg,
    lp1_s1_valid,
    lp1_s1_search,
    lp1_s1_half,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_mask,
    sq_lp1_s1_hit,
    sq_lp1_s1_hit_oh,
    lp1_s2_sq_sel,
    sq_lp1_s2_data_ready,
    lp1_s3_valid,
    lp1_s3_wait,
    lp1_s3_wait_arg,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_acq_cand,
    sq_head0_op,
    at_acq_valid,
    l1at_req_valid,
    l1at_req_kind,
    l1at_req_addr,
    coh_valid,
    coh_ready,
    coh_line,
    rp_train_valid
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // dispatch, allocation and flush
  input dp_valid;
  input dp_ready;
  input fl_valid;
  input alloc_lq_we0;
  input alloc_lq_we1;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  input [SQ_PTR_W-1:0] alloc_sq_tail;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;
  input [SQ_ENTRIES-1:0] sq_kill;

  // store address and data
  input sa_valid;
  input sa_ready;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;

  // load pipe 0
  input lp0_s1_valid;
  input lp0_s1_search;
  input lp0_s1_half;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input sq_lp0_s1_hit;
  input [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  input [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  input sq_lp0_s2_data_ready;
  input lp0_s3_valid;
  input [WAIT_W-1:0] lp0_s3_wait;
  input [WAIT_ARG_W-1:0] lp0_s3_wait_arg;

  // load pipe 1
  input lp1_s1_valid;
  input lp1_s1_search;
  input lp1_s1_half;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input sq_lp1_s1_hit;
  input [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  input [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  input sq_lp1_s2_data_ready;
  input lp1_s3_valid;
  input [WAIT_W-1:0] lp1_s3_wait;
  input [WAIT_ARG_W-1:0] lp1_s3_wait_arg;

  // load queue waits and the acquire check
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_acq_cand;
  input [OP_W-1:0] sq_head0_op;
  input at_acq_valid;

  // atomic port, coherence and training
  input l1at_req_valid;
  input [ATOM_KIND_W-1:0] l1at_req_kind;
  input [PA_W-1:0] l1at_req_addr;
  input coh_valid;
  input coh_ready;
  input [LINE_W-1:0] coh_line;
  input rp_train_valid;

  // loads waiting on the data of a store that this flush kills
  logic [LQ_ENTRIES-1:0] data_wait_killed;
  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      data_wait_killed[entry] = lq_waiting[entry] &&
          lq_wait_kind[entry*WAIT_W+:WAIT_W] == WAIT_DATA &&
          sq_kill[lq_wait_arg[entry*WAIT_ARG_W+:SQ_IDX_W]];
    end
  end

  // store address against the doubleword of a load in s1
  logic store_meets_s1_0;
  logic store_meets_s1_1;
  assign store_meets_s1_0 = lp0_s1_search && lp0_s1_mask[sa_idx] &&
      sa_addr[PA_W-1:DW_OFF_W] == {lp0_s1_line, lp0_s1_start[LINE_OFF_W-1:DW_OFF_W]};
  assign store_meets_s1_1 = lp1_s1_search && lp1_s1_mask[sa_idx] &&
      sa_addr[PA_W-1:DW_OFF_W] == {lp1_s1_line, lp1_s1_start[LINE_OFF_W-1:DW_OFF_W]};

  // kind of the op whose acquire pulse was seen, read at the sq head
  logic [KIND_W-1:0] head_kind;
  logic acquire_fence_w_r;
  logic acquire_plain_lr;
  assign head_kind = sq_head0_op[OP_KIND_LSB+:KIND_W];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_fence_w_r <= 1'b0;
      acquire_plain_lr  <= 1'b0;
    end else begin
      acquire_fence_w_r <= at_acq_valid && head_kind == KIND_FENCE &&
          sq_head0_op[OP_SUCC_R_BIT] && !sq_head0_op[OP_PRED_R_BIT];
      acquire_plain_lr <= at_acq_valid && head_kind == KIND_LR && !sq_head0_op[OP_AQ_BIT];
    end
  end

  // review cases
  c_load_alloc_at_store_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (alloc_lq_we0 || alloc_lq_we1) && alloc_sq_commit != '0);

  c_data_in_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) sq_sd_fire &&
                  (lp0_s1_search && sq_lp0_s1_hit && sq_lp0_s1_hit_oh[sd_idx] ||
                   lp1_s1_search && sq_lp1_s1_hit && sq_lp1_s1_hit_oh[sd_idx]));

  c_data_in_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) sq_sd_fire &&
                  (lp0_s2_sq_sel[sd_idx] && !sq_lp0_s2_data_ready ||
                   lp1_s2_sq_sel[sd_idx] && !sq_lp1_s2_data_ready));

  c_data_in_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) sq_sd_fire &&
                  (lp0_s3_valid && lp0_s3_wait == WAIT_DATA && lp0_s3_wait_arg[SQ_IDX_W-1:0] == sd_idx ||
                   lp1_s3_valid && lp1_s3_wait == WAIT_DATA && lp1_s3_wait_arg[SQ_IDX_W-1:0] == sd_idx));

  c_acquire_fence_w_r :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_fence_w_r && lq_acq_cand != '0);

  c_split_second_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
                  lp0_s1_valid && lp0_s1_half || lp1_s1_valid && lp1_s1_half);

  c_sc_remote_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  l1at_req_valid && l1at_req_kind == ATOM_SC && coh_valid && coh_ready &&
                  coh_line == l1at_req_addr[PA_W-1:LINE_OFF_W]);

  c_acquire_plain_lr :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_plain_lr && lq_acq_cand != '0);

  c_group_store_before_load :
  cover property (@(posedge clk) disable iff (!rst_n)
                  alloc_lq_we0 && alloc_lq_sqpos0 != alloc_sq_tail ||
                  alloc_lq_we1 && alloc_lq_sqpos1 != alloc_sq_tail);

  c_group_store_before_load_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
                  alloc_lq_we0 && alloc_lq_sqpos0[SQ_IDX_W-1:0] < alloc_sq_tail[SQ_IDX_W-1:0] ||
                  alloc_lq_we1 && alloc_lq_sqpos1[SQ_IDX_W-1:0] < alloc_sq_tail[SQ_IDX_W-1:0]);

  c_flush_at_training :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rp_train_valid && fl_valid ##1 dp_valid && dp_ready);

  // corner cases of the requirements
  c_flush_kills_waited_store :
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && data_wait_killed != '0);

  c_store_addr_at_load_s1 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  sa_valid && sa_ready && (store_meets_s1_0 || store_meets_s1_1));

endmodule

module chl_lq_cover (
    clk,
    rst_n,
    fl_valid,
    fl_rob,
    coh_valid,
    coh_ready,
    coh_kind,
    sq_a1_line,
    sq_a1_split,
    lq_valid,
    lq_rob,
    lq_split,
    lq_line,
    lq_line2,
    lq_searched,
    lq_marked,
    lq_fwd_valid,
    lq_fwd_sb,
    lq_coh_seen,
    lq_coh_line,
    lq_hit_a1,
    lq_late_a1,
    lq_sl_cand,
    lq_ll_cand0,
    lq_ll_cand1,
    lq_ll_next0,
    lq_ll_next1
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input coh_valid;
  input coh_ready;
  input coh_kind;
  input [LINE_W-1:0] sq_a1_line;
  input sq_a1_split;
  input [LQ_ENTRIES-1:0] lq_valid;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  input [LQ_ENTRIES-1:0] lq_split;
  input [LQ_ENTRIES*LINE_W-1:0] lq_line;
  input [LQ_ENTRIES*LINE_W-1:0] lq_line2;
  input [LQ_ENTRIES-1:0] lq_searched;
  input [LQ_ENTRIES-1:0] lq_marked;
  input [LQ_ENTRIES-1:0] lq_fwd_valid;
  input [LQ_ENTRIES-1:0] lq_fwd_sb;
  input lq_coh_seen;
  input [LINE_W-1:0] lq_coh_line;
  input [LQ_ENTRIES-1:0] lq_hit_a1;
  input [LQ_ENTRIES-1:0] lq_late_a1;
  input [LQ_ENTRIES-1:0] lq_sl_cand;
  input [LQ_ENTRIES-1:0] lq_ll_cand0;
  input [LQ_ENTRIES-1:0] lq_ll_cand1;
  input [LQ_ENTRIES-1:0] lq_ll_next0;
  input [LQ_ENTRIES-1:0] lq_ll_next1;

  localparam ROB_WRAP_BIT = ROB_POS_W - 1;

  logic coh_kind_seen;
  logic [LQ_ENTRIES-1:0] invalidated;

  // per-entry views
  logic [LQ_ENTRIES-1:0] other_wrap;
  logic [LQ_ENTRIES-1:0] first_line_only;
  logic [LQ_ENTRIES-1:0] invalidation_hit;
  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      other_wrap[entry] = lq_valid[entry] && lq_rob[entry*ROB_POS_W+ROB_WRAP_BIT] != fl_rob[ROB_WRAP_BIT];
      first_line_only[entry] = lq_split[entry] && !sq_a1_split &&
          lq_line[entry*LINE_W+:LINE_W] == sq_a1_line && lq_line2[entry*LINE_W+:LINE_W] != sq_a1_line;
      invalidation_hit[entry] = lq_coh_seen && coh_kind_seen == COH_INVALIDATE && lq_searched[entry] &&
          (lq_line[entry*LINE_W+:LINE_W] == lq_coh_line ||
           lq_split[entry] && lq_line2[entry*LINE_W+:LINE_W] == lq_coh_line);
    end
  end

  // entries whose mark came from an invalidation rather than an eviction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_kind_seen <= COH_INVALIDATE;
      invalidated <= '0;
    end else begin
      if (coh_valid && coh_ready) coh_kind_seen <= coh_kind;
      invalidated <= invalidation_hit | (invalidated & lq_marked);
    end
  end

  // review cases
  c_resolve_past_sq_forward :
  cover property (@(posedge clk) disable iff (!rst_n) (lq_sl_cand & lq_fwd_valid & ~lq_fwd_sb) != '0);

  c_resolve_past_sb_forward :
  cover property (@(posedge clk) disable iff (!rst_n) (lq_sl_cand & lq_fwd_valid & lq_fwd_sb) != '0);

  c_load_load_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) ((lq_ll_cand0 | lq_ll_cand1) & lq_fwd_valid) != '0);

  c_split_first_line_resolve :
  cover property (@(posedge clk) disable iff (!rst_n) ((lq_hit_a1 | lq_late_a1) & first_line_only) != '0);

  // corner cases of the requirements
  c_flush_across_rob_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && other_wrap != '0);

  c_invalidation_between_loads :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ((lq_ll_next0 | lq_ll_next1) & invalidated & lq_marked) != '0);

endmodule

module chl_replay_cover (
    clk,
    rst_n,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    sq_data_ready,
    sq_sd_fire,
    sd_idx,
    rp_fill_match,
    rp_raise,
    rp_order_late
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_link_mask;
  input [SQ_ENTRIES-1:0] sq_data_ready;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;
  input [LQ_ENTRIES-1:0] rp_fill_match;
  input rp_raise;
  input rp_order_late;

  // data waits woken by this cycle's transfer, and data waits ended by the store's commit
  logic [LQ_ENTRIES-1:0] data_woken;
  logic [LQ_ENTRIES-1:0] data_unlinked;
  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      logic [SQ_IDX_W-1:0] store;
      logic data_wait;
      store = lq_wait_arg[entry*WAIT_ARG_W+:SQ_IDX_W];
      data_wait = lq_waiting[entry] && lq_wait_kind[entry*WAIT_W+:WAIT_W] == WAIT_DATA;
      data_woken[entry] = data_wait && lq_link_mask[entry] && sq_sd_fire && sd_idx == store;
      data_unlinked[entry] = data_wait && !lq_link_mask[entry] && !sq_data_ready[store] &&
          !(sq_sd_fire && sd_idx == store);
    end
  end

  c_data_wakes_three :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(data_woken) >= 3);

  c_fill_wakes_three :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(rp_fill_match) >= 3);

  c_data_wait_ends_by_commit :
  cover property (@(posedge clk) disable iff (!rst_n) data_unlinked != '0);

  c_late_candidate_raised :
  cover property (@(posedge clk) disable iff (!rst_n) rp_raise && rp_order_late);

endmodule

module chl_ldpipe_cover (
    clk,
    rst_n,
    la_valid,
    la_ready,
    la_addr,
    la_ppn2,
    la_fault,
    lp_s0_second,
    lp_s0_port_cross,
    lp_s2_fills,
    lp_s3_valid,
    lp_s3_response,
    l1_rsp_status,
    l1_rsp_tag,
    fill_valid,
    fill_tag
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  localparam FILL_SET_W = 1 << MSHR_TAG_W;
  localparam LINE_IN_PAGE_W = PAGE_OFF_W - LINE_OFF_W;

  input clk;
  input rst_n;
  input la_valid;
  input la_ready;
  input [PA_W-1:0] la_addr;
  input [PPN_W-1:0] la_ppn2;
  input la_fault;
  input lp_s0_second;
  input lp_s0_port_cross;
  input [FILL_SET_W-1:0] lp_s2_fills;
  input lp_s3_valid;
  input lp_s3_response;
  input [L1_STATUS_W-1:0] l1_rsp_status;
  input [MSHR_TAG_W-1:0] l1_rsp_tag;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;

  // fills seen by the s3 load in its s1 and s2 cycles
  logic [FILL_SET_W-1:0] fills_at_s1;
  logic [FILL_SET_W-1:0] fills_at_s2;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fills_at_s1 <= '0;
      fills_at_s2 <= '0;
    end else begin
      fills_at_s1 <= lp_s2_fills;
      fills_at_s2 <= fill_valid ? FILL_SET_W'(1) << fill_tag : '0;
    end
  end

  logic miss;
  logic no_mshr;
  logic fill_now;
  assign miss = lp_s3_valid && lp_s3_response && l1_rsp_status == L1_MISS;
  assign no_mshr = lp_s3_valid && lp_s3_response && l1_rsp_status == L1_MISS_NO_MSHR;
  assign fill_now = fill_valid && fill_tag == l1_rsp_tag;

  // page-crossing load whose second page does not follow the first
  logic [PPN_W-1:0] first_page;
  logic last_line_of_page;
  assign first_page = la_addr[PA_W-1:PAGE_OFF_W];
  assign last_line_of_page = &la_addr[PAGE_OFF_W-1:LINE_OFF_W];

  c_miss_fill_at_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) miss && fills_at_s1[l1_rsp_tag]);

  c_miss_fill_at_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) miss && fills_at_s2[l1_rsp_tag]);

  c_miss_fill_at_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) miss && fill_now);

  c_no_mshr_fill_at_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) no_mshr && fills_at_s1 != '0);

  c_no_mshr_fill_at_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) no_mshr && fills_at_s2 != '0);

  c_no_mshr_fill_at_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) no_mshr && fill_valid);

  c_page_cross_remapped :
  cover property (@(posedge clk) disable iff (!rst_n)
                  la_valid && la_ready && !lp_s0_second && !la_fault && lp_s0_port_cross &&
                  last_line_of_page && la_ppn2 != first_page + 1'b1);

endmodule

module chl_sq_cover (
    clk,
    rst_n,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_mask,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_mask,
    sq_range_valid,
    sq_line,
    sq_start,
    sq_end,
    sq_split
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] sq_range_valid;
  input [SQ_ENTRIES*LINE_W-1:0] sq_line;
  input [SQ_ENTRIES*LINE_OFF_W-1:0] sq_start;
  input [SQ_ENTRIES*LINE_OFF_W-1:0] sq_end;
  input [SQ_ENTRIES-1:0] sq_split;

  // older stores of the load's line that share a byte with it, and those that hold all of it.
  // Only stores inside one line are counted, which is enough to see the case.
  logic [SQ_ENTRIES-1:0] overlap0;
  logic [SQ_ENTRIES-1:0] overlap1;
  logic [SQ_ENTRIES-1:0] covering0;
  logic [SQ_ENTRIES-1:0] covering1;
  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [LINE_W-1:0] line;
      logic [LINE_OFF_W-1:0] first;
      logic [LINE_OFF_W-1:0] last;
      logic plain;
      line = sq_line[entry*LINE_W+:LINE_W];
      first = sq_start[entry*LINE_OFF_W+:LINE_OFF_W];
      last = sq_end[entry*LINE_OFF_W+:LINE_OFF_W];
      plain = sq_range_valid[entry] && !sq_split[entry];
      overlap0[entry] = plain && lp0_s1_mask[entry] && line == lp0_s1_line &&
          first <= lp0_s1_end && lp0_s1_start <= last;
      overlap1[entry] = plain && lp1_s1_mask[entry] && line == lp1_s1_line &&
          first <= lp1_s1_end && lp1_s1_start <= last;
      covering0[entry] = overlap0[entry] && first <= lp0_s1_start && last >= lp0_s1_end;
      covering1[entry] = overlap1[entry] && first <= lp1_s1_start && last >= lp1_s1_end;
    end
  end

  c_load_spans_two_stores :
  cover property (@(posedge clk) disable iff (!rst_n)
                  lp0_s1_search && $countones(overlap0) >= 2 && covering0 == '0 ||
                  lp1_s1_search && $countones(overlap1) >= 2 && covering1 == '0);

endmodule

module chl_mdp_cover (
    clk,
    rst_n,
    look_we_l1,
    look_pcidx_l1,
    look_lq_idx0_l1,
    look_lq_idx1_l1,
    wbuf_valid,
    wbuf_idx,
    wbuf_valid_shift,
    lp0_s0_idx,
    lp0_s1_mask,
    lp0_pred_s1,
    lp0_same_s1,
    lp0_hold_s1,
    lp1_s0_idx,
    lp1_s1_mask,
    lp1_pred_s1,
    lp1_same_s1,
    lp1_hold_s1,
    sq_addr_ready,
    lq_has_set,
    lq_pred,
    train_t1,
    train_push,
    train_lq_onehot_t1
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  localparam SLOTS = 4;
  localparam WBUF_ENTRIES = 4;

  input clk;
  input rst_n;
  input [SLOTS-1:0] look_we_l1;
  input [SLOTS*MDP_IDX_W-1:0] look_pcidx_l1;
  input [LQ_IDX_W-1:0] look_lq_idx0_l1;
  input [LQ_IDX_W-1:0] look_lq_idx1_l1;
  input [WBUF_ENTRIES-1:0] wbuf_valid;
  input [WBUF_ENTRIES*MDP_IDX_W-1:0] wbuf_idx;
  input [WBUF_ENTRIES-1:0] wbuf_valid_shift;
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input lp0_pred_s1;
  input [SQ_ENTRIES-1:0] lp0_same_s1;
  input [SQ_ENTRIES-1:0] lp0_hold_s1;
  input [LQ_IDX_W-1:0] lp1_s0_idx;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input lp1_pred_s1;
  input [SQ_ENTRIES-1:0] lp1_same_s1;
  input [SQ_ENTRIES-1:0] lp1_hold_s1;
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [LQ_ENTRIES-1:0] lq_has_set;
  input [LQ_ENTRIES-1:0] lq_pred;
  input train_t1;
  input train_push;
  input [LQ_ENTRIES-1:0] train_lq_onehot_t1;

  // lookups answered from the write buffer
  logic [SLOTS-1:0] buffer_hit;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      buffer_hit[slot] = 1'b0;
      for (int place = 0; place < WBUF_ENTRIES; place++) begin
        if (wbuf_valid[place] &&
            wbuf_idx[place*MDP_IDX_W+:MDP_IDX_W] == look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W]) begin
          buffer_hit[slot] = 1'b1;
        end
      end
    end
  end

  // loads allocated two cycles before their s1
  logic [1:0] alloc_we_l2;
  logic [LQ_IDX_W-1:0] alloc_idx0_l2;
  logic [LQ_IDX_W-1:0] alloc_idx1_l2;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_we_l2 <= '0;
    end else begin
      alloc_we_l2 <= look_we_l1[1:0];
    end
  end
  always_ff @(posedge clk) begin
    alloc_idx0_l2 <= look_lq_idx0_l1;
    alloc_idx1_l2 <= look_lq_idx1_l1;
  end

  // lq index of each pipe in s1
  logic [LQ_IDX_W-1:0] lp0_s1_idx;
  logic [LQ_IDX_W-1:0] lp1_s1_idx;
  always_ff @(posedge clk) begin
    lp0_s1_idx <= lp0_s0_idx;
    lp1_s1_idx <= lp1_s0_idx;
  end

  function automatic logic fresh(input logic [LQ_IDX_W-1:0] idx);
    fresh = alloc_we_l2[0] && alloc_idx0_l2 == idx || alloc_we_l2[1] && alloc_idx1_l2 == idx;
  endfunction

  // review cases
  c_predicted_at_first_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  lp0_pred_s1 && lp0_hold_s1 != '0 && fresh(lp0_s1_idx) ||
                  lp1_pred_s1 && lp1_hold_s1 != '0 && fresh(lp1_s1_idx));

  c_lookup_in_write_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) (look_we_l1 & buffer_hit) != '0);

  c_pred_set_store_younger :
  cover property (@(posedge clk) disable iff (!rst_n)
                  lp0_pred_s1 && (lp0_same_s1 & ~lp0_s1_mask & ~sq_addr_ready) != '0 ||
                  lp1_pred_s1 && (lp1_same_s1 & ~lp1_s1_mask & ~sq_addr_ready) != '0);

  c_training_two_writes_left :
  cover property (@(posedge clk) disable iff (!rst_n)
                  train_push && $countones(wbuf_valid_shift) == 2);

  c_training_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) train_t1 && !train_push);

  c_train_disabled_load :
  cover property (@(posedge clk) disable iff (!rst_n)
                  train_t1 && (train_lq_onehot_t1 & lq_has_set & ~lq_pred) != '0);

endmodule

bind chl_lsq chl_lsq_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_lsq_cover (.*);

bind chl_lq chl_lq_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_lq_cover (.*);

bind chl_replay chl_replay_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_replay_cover (.*);

bind chl_ldpipe chl_ldpipe_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_ldpipe_cover (.*);

bind chl_sq chl_sq_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_sq_cover (.*);

bind chl_mdp chl_mdp_cover #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_mdp_cover (.*);
