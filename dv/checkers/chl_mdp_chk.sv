module chl_mdp_chk (
    clk,
    rst_n,
    lookup_we,
    lookup_pcidx,
    look_we_l1,
    look_pcidx_l1,
    look_has_l1,
    look_set_l1,
    wbuf_valid,
    wbuf_idx,
    wbuf_set,
    mdp_valid,
    clear_now,
    clear_count,
    reg_mdp_clear_interval,
    lq_pred,
    lq_has_set,
    lq_set,
    lp0_s0_idx,
    lp1_s0_idx,
    lp0_pred_read_s1,
    lp1_pred_read_s1,
    lp0_set_s1,
    lp1_set_s1,
    lp0_s1_mask,
    lp1_s1_mask,
    sq_addr_ready,
    lp0_hold_s1,
    lp1_hold_s1,
    lp0_hold_s2,
    lp1_hold_s2,
    mdp_lp0_s2_wait,
    mdp_lp0_s2_sq,
    mdp_lp1_s2_wait,
    mdp_lp1_s2_sq,
    train_t1,
    train_push,
    train_load_pcidx,
    train_store_pcidx,
    train_set
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  localparam SET_W = 8;
  localparam SLOTS = 4;
  localparam WBUF_ENTRIES = 4;

  input clk;
  input rst_n;

  // lookup
  input [SLOTS-1:0] lookup_we;
  input [SLOTS*MDP_IDX_W-1:0] lookup_pcidx;
  input [SLOTS-1:0] look_we_l1;
  input [SLOTS*MDP_IDX_W-1:0] look_pcidx_l1;
  input [SLOTS-1:0] look_has_l1;
  input [SLOTS*SET_W-1:0] look_set_l1;

  // table and write buffer
  input [WBUF_ENTRIES-1:0] wbuf_valid;
  input [WBUF_ENTRIES*MDP_IDX_W-1:0] wbuf_idx;
  input [WBUF_ENTRIES*SET_W-1:0] wbuf_set;
  input [MDP_ENTRIES-1:0] mdp_valid;
  input clear_now;
  input [REG_DATA_W-1:0] clear_count;
  input [REG_DATA_W-1:0] reg_mdp_clear_interval;

  // per-entry answers and the s1 and s2 checks
  input [LQ_ENTRIES-1:0] lq_pred;
  input [LQ_ENTRIES-1:0] lq_has_set;
  input [LQ_ENTRIES*SET_W-1:0] lq_set;
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  input [LQ_IDX_W-1:0] lp1_s0_idx;
  input lp0_pred_read_s1;
  input lp1_pred_read_s1;
  input [SET_W-1:0] lp0_set_s1;
  input [SET_W-1:0] lp1_set_s1;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] lp0_hold_s1;
  input [SQ_ENTRIES-1:0] lp1_hold_s1;
  input [SQ_ENTRIES-1:0] lp0_hold_s2;
  input [SQ_ENTRIES-1:0] lp1_hold_s2;
  input mdp_lp0_s2_wait;
  input [SQ_IDX_W-1:0] mdp_lp0_s2_sq;
  input mdp_lp1_s2_wait;
  input [SQ_IDX_W-1:0] mdp_lp1_s2_sq;

  // training
  input train_t1;
  input train_push;
  input [MDP_IDX_W-1:0] train_load_pcidx;
  input [MDP_IDX_W-1:0] train_store_pcidx;
  input [SET_W-1:0] train_set;

  // reference table, written by the drains and cleared with the valid bits
  logic shadow_valid[MDP_ENTRIES];
  logic [SET_W-1:0] shadow_set[MDP_ENTRIES];
  logic [SLOTS-1:0] expect_has;
  logic [SLOTS*SET_W-1:0] expect_set;
  logic [SLOTS-1:0] expect_has_d;
  logic [SLOTS*SET_W-1:0] expect_set_d;
  logic [SLOTS-1:0] expect_has_l1;
  logic [SLOTS*SET_W-1:0] expect_set_l1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < MDP_ENTRIES; entry++) shadow_valid[entry] <= 1'b0;
    end else begin
      if (clear_now) begin
        for (int entry = 0; entry < MDP_ENTRIES; entry++) shadow_valid[entry] <= 1'b0;
      end
      if (wbuf_valid[0]) begin
        shadow_valid[wbuf_idx[MDP_IDX_W-1:0]] <= 1'b1;
        shadow_set[wbuf_idx[MDP_IDX_W-1:0]] <= wbuf_set[SET_W-1:0];
      end
    end
  end

  // the youngest buffered write of an index wins over the table
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [MDP_IDX_W-1:0] index;
      index = lookup_pcidx[slot*MDP_IDX_W+:MDP_IDX_W];
      expect_has[slot] = shadow_valid[index];
      expect_set[slot*SET_W+:SET_W] = shadow_set[index];
      for (int place = 0; place < WBUF_ENTRIES; place++) begin
        if (wbuf_valid[place] && wbuf_idx[place*MDP_IDX_W+:MDP_IDX_W] == index) begin
          expect_has[slot] = 1'b1;
          expect_set[slot*SET_W+:SET_W] = wbuf_set[place*SET_W+:SET_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_has_d <= expect_has;
    expect_set_d <= expect_set;
  end

  // writes that entered the buffer by the end of d win over what d saw
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [MDP_IDX_W-1:0] index;
      index = look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W];
      expect_has_l1[slot] = expect_has_d[slot];
      expect_set_l1[slot*SET_W+:SET_W] = expect_set_d[slot*SET_W+:SET_W];
      for (int place = 0; place < WBUF_ENTRIES; place++) begin
        if (wbuf_valid[place] && wbuf_idx[place*MDP_IDX_W+:MDP_IDX_W] == index) begin
          expect_has_l1[slot] = 1'b1;
          expect_set_l1[slot*SET_W+:SET_W] = wbuf_set[place*SET_W+:SET_W];
        end
      end
    end
  end

  generate
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_lookup_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
                       look_we_l1[slot] |-> look_has_l1[slot] == expect_has_l1[slot])
      else $error("mdp: lookup of slot %0d disagrees with the table on its valid bit", slot);

      a_lookup_set :
      assert property (@(posedge clk) disable iff (!rst_n)
                       look_we_l1[slot] && look_has_l1[slot] |->
                       look_set_l1[slot*SET_W+:SET_W] == expect_set_l1[slot*SET_W+:SET_W])
      else $error("mdp: lookup of slot %0d returns a set the table does not hold", slot);

      // a lookup in d sees the training taken in d, whose request was output in d-1
      a_lookup_sees_training :
      assert property (@(posedge clk) disable iff (!rst_n)
                       look_we_l1[slot] && $past(train_push) &&
                       ($past(train_load_pcidx) == look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W] ||
                        $past(train_store_pcidx) == look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W]) |->
                       look_has_l1[slot] && look_set_l1[slot*SET_W+:SET_W] == $past(train_set))
      else $error("mdp: lookup of slot %0d missed the training of the cycle before", slot);
    end
  endgenerate

  // write buffer
  a_wbuf_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((wbuf_valid + 1'b1) & wbuf_valid) == '0)
  else $error("mdp: write buffer entries are not packed from the drain end");

  a_wbuf_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   train_push |=> $countones(wbuf_valid) == $countones($past(wbuf_valid)) + 2 -
                   ($past(wbuf_valid[0]) ? 1 : 0))
  else $error("mdp: a training did not add two buffered writes");

  a_wbuf_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   train_t1 && !train_push |-> $countones(wbuf_valid) - (wbuf_valid[0] ? 1 : 0) >
                   WBUF_ENTRIES - 2)
  else $error("mdp: a training was dropped with room in the write buffer");

  // occupancy by the interface rule, counted apart from the buffer's valid bits
  int occupancy;
  int occupancy_left;
  assign occupancy_left = occupancy > 0 ? occupancy - 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) occupancy <= 0;
    else occupancy <= occupancy_left + (train_t1 && occupancy_left <= 2 ? 2 : 0);
  end

  a_wbuf_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $countones(wbuf_valid) == occupancy && train_push == (train_t1 && occupancy_left <= 2))
  else $error("mdp: write buffer occupancy or drop differs from the rule");

  a_wbuf_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wbuf_valid[0] |=> mdp_valid[$past(wbuf_idx[MDP_IDX_W-1:0])])
  else $error("mdp: a drained write left its valid bit clear");

  // clear
  a_clear_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_now == (reg_mdp_clear_interval != 0 &&
                                 clear_count >= reg_mdp_clear_interval - 1))
  else $error("mdp: clear outside its interval");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_now && !wbuf_valid[0] |=> mdp_valid == '0 && clear_count == 0)
  else $error("mdp: valid bits survive a clear");

  a_clear_keeps_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_now && wbuf_valid[0] |=>
                   mdp_valid == (MDP_ENTRIES'(1) << $past(wbuf_idx[MDP_IDX_W-1:0])))
  else $error("mdp: a clear did not keep exactly the write drained in its cycle");

  // answers and the predicted wait
  a_pred_has_set :
  assert property (@(posedge clk) disable iff (!rst_n) (lq_pred & ~lq_has_set) == '0)
  else $error("mdp: a load is predicted without a set");

  // the answer registered in s0 is the one the load's entry holds in s1
  logic [LQ_IDX_W-1:0] lp0_idx_s1;
  logic [LQ_IDX_W-1:0] lp1_idx_s1;

  always_ff @(posedge clk) begin
    lp0_idx_s1 <= lp0_s0_idx;
    lp1_idx_s1 <= lp1_s0_idx;
  end

  a_s1_answer0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && int'(lp0_idx_s1) < LQ_ENTRIES |->
                   lp0_pred_read_s1 == lq_pred[lp0_idx_s1] && (!lq_has_set[lp0_idx_s1] ||
                   lp0_set_s1 == lq_set[int'(lp0_idx_s1)*SET_W+:SET_W]))
  else $error("mdp: pipe 0 compares an answer that its load's entry does not hold");

  a_s1_answer1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && int'(lp1_idx_s1) < LQ_ENTRIES |->
                   lp1_pred_read_s1 == lq_pred[lp1_idx_s1] && (!lq_has_set[lp1_idx_s1] ||
                   lp1_set_s1 == lq_set[int'(lp1_idx_s1)*SET_W+:SET_W]))
  else $error("mdp: pipe 1 compares an answer that its load's entry does not hold");

  a_hold_older_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((lp0_hold_s1 & ~(lp0_s1_mask & ~sq_addr_ready)) |
                    (lp1_hold_s1 & ~(lp1_s1_mask & ~sq_addr_ready))) == '0)
  else $error("mdp: a load is held by a store that is younger or has its address");

  a_wait_names_hold0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mdp_lp0_s2_wait == (lp0_hold_s2 != '0) &&
                   (!mdp_lp0_s2_wait || lp0_hold_s2[mdp_lp0_s2_sq]))
  else $error("mdp: pipe 0 waits on a store that does not hold it");

  a_wait_names_hold1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mdp_lp1_s2_wait == (lp1_hold_s2 != '0) &&
                   (!mdp_lp1_s2_wait || lp1_hold_s2[mdp_lp1_s2_sq]))
  else $error("mdp: pipe 1 waits on a store that does not hold it");

  c_prediction :
  cover property (@(posedge clk) disable iff (!rst_n) mdp_lp0_s2_wait || mdp_lp1_s2_wait);

  c_lookup_after_training :
  cover property (@(posedge clk) disable iff (!rst_n) train_push ##1 look_we_l1 != '0);

  c_clear_with_drain :
  cover property (@(posedge clk) disable iff (!rst_n) clear_now && wbuf_valid[0]);

  c_training_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) train_t1 && !train_push);

endmodule

bind chl_mdp chl_mdp_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_mdp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_we(lookup_we),
    .lookup_pcidx(lookup_pcidx),
    .look_we_l1(look_we_l1),
    .look_pcidx_l1(look_pcidx_l1),
    .look_has_l1(look_has_l1),
    .look_set_l1(look_set_l1),
    .wbuf_valid(wbuf_valid),
    .wbuf_idx(wbuf_idx),
    .wbuf_set(wbuf_set),
    .mdp_valid(mdp_valid),
    .clear_now(clear_now),
    .clear_count(clear_count),
    .reg_mdp_clear_interval(reg_mdp_clear_interval),
    .lq_pred(lq_pred),
    .lq_has_set(lq_has_set),
    .lq_set(lq_set),
    .lp0_s0_idx(lp0_s0_idx),
    .lp1_s0_idx(lp1_s0_idx),
    .lp0_pred_read_s1(lp0_pred_read_s1),
    .lp1_pred_read_s1(lp1_pred_read_s1),
    .lp0_set_s1(lp0_set_s1),
    .lp1_set_s1(lp1_set_s1),
    .lp0_s1_mask(lp0_s1_mask),
    .lp1_s1_mask(lp1_s1_mask),
    .sq_addr_ready(sq_addr_ready),
    .lp0_hold_s1(lp0_hold_s1),
    .lp1_hold_s1(lp1_hold_s1),
    .lp0_hold_s2(lp0_hold_s2),
    .lp1_hold_s2(lp1_hold_s2),
    .mdp_lp0_s2_wait(mdp_lp0_s2_wait),
    .mdp_lp0_s2_sq(mdp_lp0_s2_sq),
    .mdp_lp1_s2_wait(mdp_lp1_s2_wait),
    .mdp_lp1_s2_sq(mdp_lp1_s2_sq),
    .train_t1(train_t1),
    .train_push(train_push),
    .train_load_pcidx(train_load_pcidx),
    .train_store_pcidx(train_store_pcidx),
    .train_set(train_set)
);
