module chl_replay_chk (
    clk,
    rst_n,
    alloc_lq_head,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    lq_older_addr_known,
    lq_sl_cand,
    lq_ll_cand0,
    lq_ll_cand1,
    lq_rob,
    sq_addr_ready,
    sq_data_ready,
    sq_sd_fire,
    sd_idx,
    fill_valid,
    fill_tag,
    sb_valid,
    fl_valid,
    rp_lp0_pick,
    rp_lp0_pick_idx,
    rp_lp1_pick,
    rp_lp1_pick_idx,
    rp_lp0_s0_valid,
    rp_lp0_s0_idx,
    rp_lp1_s0_valid,
    rp_lp1_s0_idx,
    fr_valid,
    fr_rob,
    fr_cause,
    rp_ev_flush_store_load,
    rp_ev_flush_order,
    fl_rob,
    rp_lp0_pick_oh,
    rp_lp1_pick_oh,
    lq_kill,
    lq_sl_late,
    lq_acq_cand,
    sq_a1_idx,
    rp_train_valid,
    rp_train_lq_idx,
    rp_train_sq_idx
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input clk;
  input rst_n;

  // wait state
  input [LQ_PTR_W-1:0] alloc_lq_head;
  input [LQ_ENTRIES-1:0] lq_waiting;
  input [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  input [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  input [LQ_ENTRIES-1:0] lq_link_mask;
  input [LQ_ENTRIES-1:0] lq_older_addr_known;

  // ordering candidates
  input [LQ_ENTRIES-1:0] lq_sl_cand;
  input [LQ_ENTRIES-1:0] lq_ll_cand0;
  input [LQ_ENTRIES-1:0] lq_ll_cand1;
  input [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;

  // wake-up sources
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] sq_data_ready;
  input sq_sd_fire;
  input [SQ_IDX_W-1:0] sd_idx;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  input [SB_ENTRIES-1:0] sb_valid;
  input fl_valid;

  // reissue
  input rp_lp0_pick;
  input [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  input rp_lp1_pick;
  input [LQ_IDX_W-1:0] rp_lp1_pick_idx;
  input rp_lp0_s0_valid;
  input [LQ_IDX_W-1:0] rp_lp0_s0_idx;
  input rp_lp1_s0_valid;
  input [LQ_IDX_W-1:0] rp_lp1_s0_idx;

  // flush request
  input fr_valid;
  input [ROB_POS_W-1:0] fr_rob;
  input [FLUSH_CAUSE_W-1:0] fr_cause;
  input rp_ev_flush_store_load;
  input rp_ev_flush_order;

  // flush position
  input [ROB_POS_W-1:0] fl_rob;

  // one-hot picks, kill vector, late and acquire candidates
  input [LQ_ENTRIES-1:0] rp_lp0_pick_oh;
  input [LQ_ENTRIES-1:0] rp_lp1_pick_oh;
  input [LQ_ENTRIES-1:0] lq_kill;
  input [LQ_ENTRIES-1:0] lq_sl_late;
  input [LQ_ENTRIES-1:0] lq_acq_cand;

  // predictor training
  input [SQ_IDX_W-1:0] sq_a1_idx;
  input rp_train_valid;
  input [LQ_IDX_W-1:0] rp_train_lq_idx;
  input [SQ_IDX_W-1:0] rp_train_sq_idx;

  // place of an entry counting from the lq head
  function automatic int age_rank(input [LQ_IDX_W-1:0] idx, input [LQ_PTR_W-1:0] head);
    int place;
    int start;
    begin
      place = int'(idx);
      start = int'(head[LQ_IDX_W-1:0]);
      age_rank = (place >= start) ? place - start : place + LQ_ENTRIES - start;
    end
  endfunction

  // readiness of every waiting entry, with fill wake-ups held while the entry waits
  logic [LQ_ENTRIES-1:0] ready;
  logic [LQ_ENTRIES-1:0] fill_woken;
  logic [LQ_ENTRIES-1:0] fill_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_seen <= '0;
    end else begin
      fill_seen <= lq_waiting & (fill_seen | fill_woken);
    end
  end

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      logic [WAIT_ARG_W-1:0] arg;
      logic linked;
      logic holds;
      arg = lq_wait_arg[entry*WAIT_ARG_W+:WAIT_ARG_W];
      linked = lq_link_mask[entry];
      fill_woken[entry] = 1'b0;
      case (lq_wait_kind[entry*WAIT_W+:WAIT_W])
        WAIT_NONE: holds = 1'b1;
        WAIT_DATA:
        holds = sq_data_ready[arg[SQ_IDX_W-1:0]] || !linked || (sq_sd_fire && sd_idx == arg[SQ_IDX_W-1:0]);
        WAIT_COMMIT: holds = !linked;
        WAIT_DRAIN: holds = !sb_valid[arg[SB_IDX_W-1:0]];
        WAIT_ADDR: holds = lq_older_addr_known[entry];
        WAIT_FILL: begin
          fill_woken[entry] = fill_valid && fill_tag == arg[MSHR_TAG_W-1:0];
          holds = fill_woken[entry] || fill_seen[entry];
        end
        WAIT_ANY_FILL: begin
          fill_woken[entry] = fill_valid;
          holds = fill_woken[entry] || fill_seen[entry];
        end
        WAIT_PRED: holds = sq_addr_ready[arg[SQ_IDX_W-1:0]] || !linked;
        default: holds = 1'b0;
      endcase
      ready[entry] = lq_waiting[entry] && holds;
    end
  end

  // picks
  a_pick0_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_lp0_pick |-> rp_lp0_pick_idx < LQ_ENTRIES && ready[rp_lp0_pick_idx])
  else
    $error(
        "chl_replay: pick 0 names entry %0d, which is not waiting and ready",
        $sampled(
            rp_lp0_pick_idx
        )
    );

  a_pick1_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_lp1_pick |-> rp_lp1_pick_idx < LQ_ENTRIES && ready[rp_lp1_pick_idx])
  else
    $error(
        "chl_replay: pick 1 names entry %0d, which is not waiting and ready",
        $sampled(
            rp_lp1_pick_idx
        )
    );

  a_pick_order :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lp1_pick |-> rp_lp0_pick && age_rank(
      rp_lp0_pick_idx, alloc_lq_head
  ) < age_rank(
      rp_lp1_pick_idx, alloc_lq_head
  ))
  else
    $error(
        "chl_replay: pick 1 (entry %0d) without an older pick 0 (entry %0d)",
        $sampled(
            rp_lp1_pick_idx
        ),
        $sampled(
            rp_lp0_pick_idx
        )
    );

  a_no_pick_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> !rp_lp0_pick && !rp_lp1_pick)
  else $error("chl_replay: pick in a flush cycle");

  // s0 of the reissue
  a_s0_valid0 :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> rp_lp0_s0_valid == $past(
      rp_lp0_pick
  ) && (!rp_lp0_s0_valid || rp_lp0_s0_idx == $past(
      rp_lp0_pick_idx
  )))
  else $error("chl_replay: s0 of pipe 0 is not the pick of the cycle before");

  a_s0_valid1 :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> rp_lp1_s0_valid == $past(
      rp_lp1_pick
  ) && (!rp_lp1_s0_valid || rp_lp1_s0_idx == $past(
      rp_lp1_pick_idx
  )))
  else $error("chl_replay: s0 of pipe 1 is not the pick of the cycle before");

  a_s0_not_waiting0 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lp0_s0_valid |-> !lq_waiting[rp_lp0_s0_idx])
  else $error("chl_replay: entry %0d in s0 of pipe 0 is still waiting", $sampled(rp_lp0_s0_idx));

  a_s0_not_waiting1 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_lp1_s0_valid |-> !lq_waiting[rp_lp1_s0_idx])
  else $error("chl_replay: entry %0d in s0 of pipe 1 is still waiting", $sampled(rp_lp1_s0_idx));

  // flush request
  a_fr_held :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && !(fl_valid && !rob_older(
      fr_rob, fl_rob
  )) |=> fr_valid && (fr_rob == $past(
      fr_rob
  ) || rob_older(
      fr_rob, $past(fr_rob)
  )))
  else
    $error(
        "chl_replay: flush request for %h dropped or made younger without a flush", $past(fr_rob)
    );

  // oldest ordering candidate counting from the lq head
  logic order_any;
  logic order_store;
  logic [FLUSH_CAUSE_W-1:0] order_cause;
  logic order_late;
  logic [LQ_IDX_W-1:0] order_idx;
  logic [SQ_IDX_W-1:0] store_idx_a2;
  logic [SQ_IDX_W-1:0] store_idx_a3;
  logic [ROB_POS_W-1:0] order_rob;
  logic order_live;
  logic request_held;
  logic request_new;
  logic fr_valid_before;
  logic [ROB_POS_W-1:0] fr_rob_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid_before <= 1'b0;
    end else begin
      fr_valid_before <= fr_valid;
    end
  end

  always_ff @(posedge clk) fr_rob_before <= fr_rob;

  always_ff @(posedge clk) begin
    store_idx_a2 <= sq_a1_idx;
    store_idx_a3 <= store_idx_a2;
  end

  always_comb begin
    logic [LQ_ENTRIES-1:0] order;
    int best;
    order = lq_sl_cand | lq_ll_cand0 | lq_ll_cand1 | lq_acq_cand;
    order_any = |order;
    order_store = 1'b0;
    order_cause = FLUSH_STORE_LOAD;
    order_late = 1'b0;
    order_idx = '0;
    order_rob = '0;
    best = LQ_ENTRIES;
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      if (order[entry] && age_rank(entry[LQ_IDX_W-1:0], alloc_lq_head) < best) begin
        best = age_rank(entry[LQ_IDX_W-1:0], alloc_lq_head);
        order_rob = lq_rob[entry*ROB_POS_W+:ROB_POS_W];
        order_idx = entry[LQ_IDX_W-1:0];
        order_store = lq_sl_cand[entry];
        order_late = lq_sl_late[entry];
        order_cause = lq_sl_cand[entry] ? FLUSH_STORE_LOAD :
            (lq_ll_cand0[entry] || lq_ll_cand1[entry]) ? FLUSH_LOAD_LOAD : FLUSH_ACQUIRE;
      end
    end
    order_live   = order_any && !(fl_valid && !rob_older(order_rob, fl_rob));
    request_held = fr_valid && !(fl_valid && !rob_older(fr_rob, fl_rob));
    request_new  = fr_valid && !(fr_valid_before && fr_rob == fr_rob_before);
  end

  a_fr_raise :
  assert property (@(posedge clk) disable iff (!rst_n) order_live |=> fr_valid && (fr_rob == $past(
      order_rob
  ) || rob_older(
      fr_rob, $past(order_rob)
  )))
  else $error("chl_replay: no flush request for the candidate at %h", $past(order_rob));

  a_fr_take :
  assert property (@(posedge clk) disable iff (!rst_n) order_live && (!request_held || rob_older(
      order_rob, fr_rob
  )) |=> fr_rob == $past(
      order_rob
  ) && fr_cause == $past(
      order_cause
  ))
  else $error("chl_replay: flush request does not name the oldest candidate %h", $past(order_rob));

  a_fr_source :
  assert property (@(posedge clk) disable iff (!rst_n) request_new |-> $past(order_live))
  else $error("chl_replay: flush request for %h raised without a candidate", fr_rob);

  a_fr_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !request_held && !order_live |=> !fr_valid)
  else $error("chl_replay: flush request kept after a flush at or older than %h", $past(fr_rob));

  a_fr_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_ev_flush_store_load == (request_new && fr_cause == FLUSH_STORE_LOAD) &&
      rp_ev_flush_order == (request_new && fr_cause != FLUSH_STORE_LOAD))
  else $error("chl_replay: flush events disagree with the flush request");

  // the kill vector that drops a candidate agrees with fl_rob
  a_kill_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_any && lq_kill[order_idx] |-> fl_valid && !rob_older(
      order_rob, fl_rob
  ))
  else $error("chl_replay: kill of candidate %h without a flush at or older than it", order_rob);

  // predictor training
  a_train_event :
  assert property (@(posedge clk) disable iff (!rst_n) rp_train_valid == rp_ev_flush_store_load)
  else $error("chl_replay: training pulse disagrees with the store-load flush event");

  a_train_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_train_valid |-> fr_valid && fr_cause == FLUSH_STORE_LOAD && rp_train_lq_idx == $past(
      order_idx
  ) && lq_rob[rp_train_lq_idx*ROB_POS_W+:ROB_POS_W] == fr_rob)
  else $error("chl_replay: training names lq entry %0d, not the flushed load", rp_train_lq_idx);

  a_train_store :
  assert property (@(posedge clk) disable iff (!rst_n) rp_train_valid |-> rp_train_sq_idx == $past(
      order_late ? store_idx_a3 : store_idx_a2
  ))
  else
    $error(
        "chl_replay: training names sq entry %0d, not the store that found the load",
        rp_train_sq_idx
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rp_lp0_pick,
        rp_lp1_pick,
        rp_lp0_s0_valid,
        rp_lp1_s0_valid,
        fr_valid,
        rp_ev_flush_store_load,
        rp_ev_flush_order,
        rp_train_valid
      }
  ))
  else $error("chl_replay: unknown value on a control output");

  a_pick_oh :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rp_lp0_pick_oh
  ) && $onehot0(
      rp_lp1_pick_oh
  ) && (rp_lp0_pick_oh & rp_lp1_pick_oh) == '0 && (rp_lp0_pick_oh != '0) == rp_lp0_pick &&
      (rp_lp1_pick_oh != '0) == rp_lp1_pick)
  else $error("chl_replay: one-hot picks are not one-hot or disagree with the pick valids");

  // every ready entry older than a pick, or left out of two picks, is a fault
  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      a_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
        ready[e] && !fl_valid |-> rp_lp0_pick && age_rank(
          rp_lp0_pick_idx, alloc_lq_head
      ) <= age_rank(
          e, alloc_lq_head
      ))
      else
        $error(
            "chl_replay: ready entry %0d is older than pick 0 (entry %0d)",
            e,
            $sampled(
                rp_lp0_pick_idx
            )
        );

      a_second_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
        ready[e] && !fl_valid && rp_lp0_pick_idx != e |-> rp_lp1_pick && age_rank(
          rp_lp1_pick_idx, alloc_lq_head
      ) <= age_rank(
          e, alloc_lq_head
      ))
      else
        $error(
            "chl_replay: ready entry %0d is older than pick 1 (entry %0d)",
            e,
            $sampled(
                rp_lp1_pick_idx
            )
        );
    end
  endgenerate

  // every surviving candidate is covered by the request of the next cycle
  logic [LQ_ENTRIES-1:0] pending;

  always_comb begin
    pending = (lq_sl_cand | lq_ll_cand0 | lq_ll_cand1 | lq_acq_cand) & ~lq_kill;
  end

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_pending
      a_fr_covers :
      assert property (@(posedge clk) disable iff (!rst_n)
        pending[e] |=> fr_valid && (fr_rob == $past(lq_rob[e*ROB_POS_W+:ROB_POS_W]) ||
          rob_older(fr_rob, $past(lq_rob[e*ROB_POS_W+:ROB_POS_W]))))
      else $error("chl_replay: flush request %h is younger than candidate %0d of the cycle before",
                  fr_rob, e);
    end
  endgenerate

  // A ready load is passed over only for two older picks a cycle, so in a run without a flush
  // and without a load picked twice it is picked within LQ_ENTRIES / 2 cycles. A load picked again
  // within that many cycles (a bounce, or a short wait at full size) ends every run.
  localparam int PASS_LIMIT = (LQ_ENTRIES + 1) / 2;

  int since_pick[LQ_ENTRIES];
  int passed_over[LQ_ENTRIES];
  logic quick_return;

  always_comb begin
    quick_return = (rp_lp0_pick && since_pick[rp_lp0_pick_idx] < PASS_LIMIT) ||
        (rp_lp1_pick && since_pick[rp_lp1_pick_idx] < PASS_LIMIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        since_pick[entry] <= PASS_LIMIT;
        passed_over[entry] <= 0;
      end
    end else begin
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        logic picked;
        picked = (rp_lp0_pick && rp_lp0_pick_idx == entry[LQ_IDX_W-1:0]) ||
            (rp_lp1_pick && rp_lp1_pick_idx == entry[LQ_IDX_W-1:0]);
        if (picked) since_pick[entry] <= 0;
        else if (since_pick[entry] < PASS_LIMIT) since_pick[entry] <= since_pick[entry] + 1;
        if (ready[entry] && !picked && !fl_valid && !quick_return) passed_over[entry] <= passed_over[entry] + 1;
        else passed_over[entry] <= 0;
      end
    end
  end

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_progress
      a_pick_within :
      assert property (@(posedge clk) disable iff (!rst_n) passed_over[e] < PASS_LIMIT)
      else $error("chl_replay: ready entry %0d passed over for %0d cycles", e, passed_over[e]);
    end
  endgenerate

endmodule

bind chl_replay chl_replay_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_replay_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_lq_head(alloc_lq_head),
    .lq_waiting(lq_waiting),
    .lq_wait_kind(lq_wait_kind),
    .lq_wait_arg(lq_wait_arg),
    .lq_link_mask(lq_link_mask),
    .lq_older_addr_known(lq_older_addr_known),
    .lq_sl_cand(lq_sl_cand),
    .lq_ll_cand0(lq_ll_cand0),
    .lq_ll_cand1(lq_ll_cand1),
    .lq_rob(lq_rob),
    .sq_addr_ready(sq_addr_ready),
    .sq_data_ready(sq_data_ready),
    .sq_sd_fire(sq_sd_fire),
    .sd_idx(sd_idx),
    .fill_valid(fill_valid),
    .fill_tag(fill_tag),
    .sb_valid(sb_valid),
    .fl_valid(fl_valid),
    .rp_lp0_pick(rp_lp0_pick),
    .rp_lp0_pick_idx(rp_lp0_pick_idx),
    .rp_lp1_pick(rp_lp1_pick),
    .rp_lp1_pick_idx(rp_lp1_pick_idx),
    .rp_lp0_s0_valid(rp_lp0_s0_valid),
    .rp_lp0_s0_idx(rp_lp0_s0_idx),
    .rp_lp1_s0_valid(rp_lp1_s0_valid),
    .rp_lp1_s0_idx(rp_lp1_s0_idx),
    .fr_valid(fr_valid),
    .fr_rob(fr_rob),
    .fr_cause(fr_cause),
    .rp_ev_flush_store_load(rp_ev_flush_store_load),
    .rp_ev_flush_order(rp_ev_flush_order),
    .fl_rob(fl_rob),
    .rp_lp0_pick_oh(rp_lp0_pick_oh),
    .rp_lp1_pick_oh(rp_lp1_pick_oh),
    .lq_kill(lq_kill),
    .lq_sl_late(lq_sl_late),
    .lq_acq_cand(lq_acq_cand),
    .sq_a1_idx(sq_a1_idx),
    .rp_train_valid(rp_train_valid),
    .rp_train_lq_idx(rp_train_lq_idx),
    .rp_train_sq_idx(rp_train_sq_idx)
);
