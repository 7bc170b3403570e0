module chl_mdp (
    clk,
    rst_n,
    alloc_lq_we0,
    alloc_lq_idx0,
    alloc_lq_pcidx0,
    alloc_lq_we1,
    alloc_lq_idx1,
    alloc_lq_pcidx1,
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_op0,
    alloc_sq_pcidx0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_op1,
    alloc_sq_pcidx1,
    lp0_s0_idx,
    lp0_s1_valid,
    lp0_s1_mask,
    lp0_s1_mask_lo,
    lp1_s0_idx,
    lp1_s1_valid,
    lp1_s1_mask,
    lp1_s1_mask_lo,
    sq_addr_ready,
    rp_train_valid,
    rp_train_lq_idx,
    rp_train_sq_idx,
    reg_mdp_disable,
    reg_mdp_clear_interval,
    mdp_lp0_s2_wait,
    mdp_lp0_s2_sq,
    mdp_lp1_s2_wait,
    mdp_lp1_s2_sq
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // allocation
  input alloc_lq_we0;
  input [LQ_IDX_W-1:0] alloc_lq_idx0;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  input alloc_lq_we1;
  input [LQ_IDX_W-1:0] alloc_lq_idx1;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  input alloc_sq_we0;
  input [SQ_IDX_W-1:0] alloc_sq_idx0;
  input [OP_W-1:0] alloc_sq_op0;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  input alloc_sq_we1;
  input [SQ_IDX_W-1:0] alloc_sq_idx1;
  input [OP_W-1:0] alloc_sq_op1;
  input [MDP_IDX_W-1:0] alloc_sq_pcidx1;

  // s0 and s1 of the load pipes
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  input lp0_s1_valid;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  input [LQ_IDX_W-1:0] lp1_s0_idx;
  input lp1_s1_valid;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  input [SQ_ENTRIES-1:0] sq_addr_ready;

  // training and control
  input rp_train_valid;
  input [LQ_IDX_W-1:0] rp_train_lq_idx;
  input [SQ_IDX_W-1:0] rp_train_sq_idx;
  input reg_mdp_disable;
  input [REG_DATA_W-1:0] reg_mdp_clear_interval;

  // s2 predicted wait
  output mdp_lp0_s2_wait;
  output [SQ_IDX_W-1:0] mdp_lp0_s2_sq;
  output mdp_lp1_s2_wait;
  output [SQ_IDX_W-1:0] mdp_lp1_s2_sq;

  localparam SET_W = 8;
  localparam SET_BYTES = (SET_W + 7) / 8;
  localparam SLOTS = 4;
  localparam WBUF_ENTRIES = 4;

  function [SQ_IDX_W-1:0] highest_index;
    input [SQ_ENTRIES-1:0] vector;
    integer position;
    begin
      highest_index = {SQ_IDX_W{1'b0}};
      for (position = 0; position < SQ_ENTRIES; position = position + 1) begin
        if (vector[position]) begin
          highest_index = position[SQ_IDX_W-1:0];
        end
      end
    end
  endfunction

  // table valid bits and the write buffer in front of the replicas
  reg [MDP_ENTRIES-1:0] mdp_valid;
  reg [WBUF_ENTRIES-1:0] wbuf_valid;
  reg [WBUF_ENTRIES*MDP_IDX_W-1:0] wbuf_idx;
  reg [WBUF_ENTRIES*SET_W-1:0] wbuf_set;

  wire wbuf_drain = wbuf_valid[0];
  wire [MDP_IDX_W-1:0] drain_idx = wbuf_idx[MDP_IDX_W-1:0];
  wire [SET_W-1:0] drain_set = wbuf_set[SET_W-1:0];

  // lookup slots: loads 0 and 1, sq ops 2 and 3
  wire [SLOTS-1:0] lookup_we = {alloc_sq_we1, alloc_sq_we0, alloc_lq_we1, alloc_lq_we0};
  wire [SLOTS*MDP_IDX_W-1:0] lookup_pcidx = {
    alloc_sq_pcidx1, alloc_sq_pcidx0, alloc_lq_pcidx1, alloc_lq_pcidx0
  };
  wire [KIND_W-1:0] alloc_kind0 = alloc_sq_op0[OP_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] alloc_kind1 = alloc_sq_op1[OP_KIND_LSB+:KIND_W];
  wire alloc_writes0 = (alloc_kind0 == KIND_STORE) | (alloc_kind0 == KIND_SC) |
      (alloc_kind0 == KIND_AMO);
  wire alloc_writes1 = (alloc_kind1 == KIND_STORE) | (alloc_kind1 == KIND_SC) |
      (alloc_kind1 == KIND_AMO);

  // lookup, d to d+1
  reg [SLOTS-1:0] look_we_l1;
  reg [SLOTS*MDP_IDX_W-1:0] look_pcidx_l1;
  reg [LQ_IDX_W-1:0] look_lq_idx0_l1;
  reg [LQ_IDX_W-1:0] look_lq_idx1_l1;
  reg [SQ_IDX_W-1:0] look_sq_idx0_l1;
  reg [SQ_IDX_W-1:0] look_sq_idx1_l1;
  reg look_writes0_l1;
  reg look_writes1_l1;
  reg look_disable_l1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_we_l1 <= {SLOTS{1'b0}};
    end else begin
      look_we_l1 <= lookup_we;
    end
  end

  always @(posedge clk) begin
    look_pcidx_l1   <= lookup_pcidx;
    look_lq_idx0_l1 <= alloc_lq_idx0;
    look_lq_idx1_l1 <= alloc_lq_idx1;
    look_sq_idx0_l1 <= alloc_sq_idx0;
    look_sq_idx1_l1 <= alloc_sq_idx1;
    look_writes0_l1 <= alloc_writes0;
    look_writes1_l1 <= alloc_writes1;
    look_disable_l1 <= reg_mdp_disable;
  end

  wire [SLOTS-1:0] look_has_l1;
  wire [SLOTS*SET_W-1:0] look_set_l1;

  genvar s;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire [MDP_IDX_W-1:0] pcidx = lookup_pcidx[s*MDP_IDX_W+:MDP_IDX_W];
      wire [MDP_IDX_W-1:0] pcidx_l1 = look_pcidx_l1[s*MDP_IDX_W+:MDP_IDX_W];
      reg drain_hit_l1;
      reg [SET_W-1:0] drain_set_l1;
      reg valid_l1;
      reg buffer_hit_l1;
      reg [SET_W-1:0] buffer_set_l1;
      wire [SET_W-1:0] ram_set_l1;
      integer slot;

      // the macro read of a row written in the same cycle is undefined, so the drained write is
      // taken from the buffer instead
      always @(posedge clk) begin
        drain_hit_l1 <= wbuf_drain & (drain_idx == pcidx);
        drain_set_l1 <= drain_set;
        valid_l1 <= mdp_valid[pcidx];
      end

      // the buffer of d+1 holds every write not yet drained, including those of a training
      // pushed at the end of d
      always @(*) begin
        buffer_hit_l1 = 1'b0;
        buffer_set_l1 = {SET_W{1'b0}};
        for (slot = 0; slot < WBUF_ENTRIES; slot = slot + 1) begin
          if (wbuf_valid[slot] && (wbuf_idx[slot*MDP_IDX_W+:MDP_IDX_W] == pcidx_l1)) begin
            buffer_hit_l1 = 1'b1;
            buffer_set_l1 = wbuf_set[slot*SET_W+:SET_W];
          end
        end
      end

      chl_ram_1r1w #(
          .DEPTH(MDP_ENTRIES),
          .WIDTH(SET_W)
      ) u_ssit (
          .clk  (clk),
          .ren  (lookup_we[s]),
          .raddr(pcidx),
          .rdata(ram_set_l1),
          .wen  (wbuf_drain),
          .waddr(drain_idx),
          .wdata(drain_set),
          .wmask({SET_BYTES{1'b1}})
      );

      wire early_hit_l1 = buffer_hit_l1 | drain_hit_l1;
      wire [SET_W-1:0] early_set_l1 = buffer_hit_l1 ? buffer_set_l1 : drain_set_l1;

      assign look_has_l1[s] = early_hit_l1 | valid_l1;
      assign look_set_l1[s*SET_W+:SET_W] = early_hit_l1 ? early_set_l1 : ram_set_l1;
    end
  endgenerate

  // per-entry answers, written at the end of d+1
  wire [LQ_ENTRIES*MDP_IDX_W-1:0] lq_pcidx;
  wire [LQ_ENTRIES*SET_W-1:0] lq_set;
  wire [LQ_ENTRIES-1:0] lq_has_set;
  wire [LQ_ENTRIES-1:0] lq_pred;
  wire [SQ_ENTRIES*MDP_IDX_W-1:0] sq_pcidx;
  wire [SQ_ENTRIES*SET_W-1:0] sq_set;
  wire [SQ_ENTRIES-1:0] sq_has_set;

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_lq
      localparam [LQ_IDX_W-1:0] ENTRY = e;
      wire write0 = look_we_l1[0] & (look_lq_idx0_l1 == ENTRY);
      wire write1 = look_we_l1[1] & (look_lq_idx1_l1 == ENTRY);
      wire [1:0] slot = write0 ? 2'd0 : 2'd1;
      reg [MDP_IDX_W-1:0] pcidx;
      reg [SET_W-1:0] set;
      reg has_set;
      reg pred;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          has_set <= 1'b0;
          pred <= 1'b0;
        end else if (write0 | write1) begin
          has_set <= look_has_l1[slot];
          pred <= look_has_l1[slot] & ~look_disable_l1;
        end
      end

      always @(posedge clk) begin
        if (write0 | write1) begin
          pcidx <= look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W];
          set   <= look_set_l1[slot*SET_W+:SET_W];
        end
      end

      assign lq_pcidx[e*MDP_IDX_W+:MDP_IDX_W] = pcidx;
      assign lq_set[e*SET_W+:SET_W] = set;
      assign lq_has_set[e] = has_set;
      assign lq_pred[e] = pred;
    end

    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_sq
      localparam [SQ_IDX_W-1:0] ENTRY = e;
      wire write0 = look_we_l1[2] & (look_sq_idx0_l1 == ENTRY);
      wire write1 = look_we_l1[3] & (look_sq_idx1_l1 == ENTRY);
      wire [1:0] slot = write0 ? 2'd2 : 2'd3;
      wire writes = write0 ? look_writes0_l1 : look_writes1_l1;
      reg [MDP_IDX_W-1:0] pcidx;
      reg [SET_W-1:0] set;
      reg has_set;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          has_set <= 1'b0;
        end else if (write0 | write1) begin
          has_set <= look_has_l1[slot] & writes;
        end
      end

      always @(posedge clk) begin
        if (write0 | write1) begin
          pcidx <= look_pcidx_l1[slot*MDP_IDX_W+:MDP_IDX_W];
          set   <= look_set_l1[slot*SET_W+:SET_W];
        end
      end

      assign sq_pcidx[e*MDP_IDX_W+:MDP_IDX_W] = pcidx;
      assign sq_set[e*SET_W+:SET_W] = set;
      assign sq_has_set[e] = has_set;
    end
  endgenerate

  // training, one cycle after the violation pick to keep the entry reads off its path
  reg train_t1;
  reg [LQ_ENTRIES-1:0] train_lq_onehot_t1;
  reg [SQ_ENTRIES-1:0] train_sq_onehot_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_t1 <= 1'b0;
    end else begin
      train_t1 <= rp_train_valid;
    end
  end

  // the indices are decoded before the register, which keeps the decode off the set reads
  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_train_lq
      localparam [LQ_IDX_W-1:0] ENTRY = e;
      always @(posedge clk) begin
        train_lq_onehot_t1[e] <= rp_train_lq_idx == ENTRY;
      end
    end

    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_train_sq
      localparam [SQ_IDX_W-1:0] ENTRY = e;
      always @(posedge clk) begin
        train_sq_onehot_t1[e] <= rp_train_sq_idx == ENTRY;
      end
    end
  endgenerate

  // s0 read of the load's answer
  reg lp0_pred_s0;
  reg lp1_pred_s0;
  reg [SET_W-1:0] lp0_set_s0;
  reg [SET_W-1:0] lp1_set_s0;
  reg train_load_has;
  reg [SET_W-1:0] train_load_set;
  reg [MDP_IDX_W-1:0] train_load_pcidx;
  integer row;

  // lq reads as and-or muxes, because the lq size need not be a power of two
  always @(*) begin
    lp0_pred_s0 = 1'b0;
    lp1_pred_s0 = 1'b0;
    lp0_set_s0 = {SET_W{1'b0}};
    lp1_set_s0 = {SET_W{1'b0}};
    train_load_has = 1'b0;
    train_load_set = {SET_W{1'b0}};
    train_load_pcidx = {MDP_IDX_W{1'b0}};
    for (row = 0; row < LQ_ENTRIES; row = row + 1) begin
      if (lp0_s0_idx == row[LQ_IDX_W-1:0]) begin
        lp0_pred_s0 = lq_pred[row];
        lp0_set_s0  = lq_set[row*SET_W+:SET_W];
      end
      if (lp1_s0_idx == row[LQ_IDX_W-1:0]) begin
        lp1_pred_s0 = lq_pred[row];
        lp1_set_s0  = lq_set[row*SET_W+:SET_W];
      end
      train_load_has = train_load_has | (train_lq_onehot_t1[row] & lq_has_set[row]);
      train_load_set = train_load_set | ({SET_W{train_lq_onehot_t1[row]}} & lq_set[row*SET_W+:SET_W]);
      train_load_pcidx = train_load_pcidx |
          ({MDP_IDX_W{train_lq_onehot_t1[row]}} & lq_pcidx[row*MDP_IDX_W+:MDP_IDX_W]);
    end
  end

  // s1 answer
  // The first s0 of a load can be the cycle d+1 of its lookup, so an answer written into the
  // load's entry at the end of s0 is taken in place of the read.
  wire [1:0] lp0_new = {
    look_we_l1[1] & (look_lq_idx1_l1 == lp0_s0_idx), look_we_l1[0] & (look_lq_idx0_l1 == lp0_s0_idx)
  };
  wire [1:0] lp1_new = {
    look_we_l1[1] & (look_lq_idx1_l1 == lp1_s0_idx), look_we_l1[0] & (look_lq_idx0_l1 == lp1_s0_idx)
  };
  wire [1:0] look_pred_l1 = look_has_l1[1:0] & {2{~look_disable_l1}};

  reg lp0_pred_read_s1;
  reg lp1_pred_read_s1;
  reg [SET_W-1:0] lp0_set_s1;
  reg [SET_W-1:0] lp1_set_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp0_pred_read_s1 <= 1'b0;
      lp1_pred_read_s1 <= 1'b0;
    end else begin
      lp0_pred_read_s1 <= lp0_new[0] ? look_pred_l1[0] : lp0_new[1] ? look_pred_l1[1] : lp0_pred_s0;
      lp1_pred_read_s1 <= lp1_new[0] ? look_pred_l1[0] : lp1_new[1] ? look_pred_l1[1] : lp1_pred_s0;
    end
  end

  always @(posedge clk) begin
    lp0_set_s1 <= lp0_new[0] ? look_set_l1[0+:SET_W] :
        lp0_new[1] ? look_set_l1[SET_W+:SET_W] : lp0_set_s0;
    lp1_set_s1 <= lp1_new[0] ? look_set_l1[0+:SET_W] :
        lp1_new[1] ? look_set_l1[SET_W+:SET_W] : lp1_set_s0;
  end

  // s1 set compare, qualified by the load's own mask so that a reused sq index never holds it
  wire lp0_pred_s1 = lp0_s1_valid & lp0_pred_read_s1;
  wire lp1_pred_s1 = lp1_s1_valid & lp1_pred_read_s1;
  reg [SQ_ENTRIES-1:0] lp0_same_s1;
  reg [SQ_ENTRIES-1:0] lp1_same_s1;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      lp0_same_s1[entry] = sq_has_set[entry] & (sq_set[entry*SET_W+:SET_W] == lp0_set_s1);
      lp1_same_s1[entry] = sq_has_set[entry] & (sq_set[entry*SET_W+:SET_W] == lp1_set_s1);
    end
  end

  wire [SQ_ENTRIES-1:0] lp0_hold_s1 = {SQ_ENTRIES{lp0_pred_s1}} & lp0_same_s1 & lp0_s1_mask &
      ~sq_addr_ready;
  wire [SQ_ENTRIES-1:0] lp1_hold_s1 = {SQ_ENTRIES{lp1_pred_s1}} & lp1_same_s1 & lp1_s1_mask &
      ~sq_addr_ready;

  // s2 youngest holding store
  reg [SQ_ENTRIES-1:0] lp0_hold_s2;
  reg [SQ_ENTRIES-1:0] lp0_hold_lo_s2;
  reg [SQ_ENTRIES-1:0] lp1_hold_s2;
  reg [SQ_ENTRIES-1:0] lp1_hold_lo_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp0_hold_s2 <= {SQ_ENTRIES{1'b0}};
      lp0_hold_lo_s2 <= {SQ_ENTRIES{1'b0}};
      lp1_hold_s2 <= {SQ_ENTRIES{1'b0}};
      lp1_hold_lo_s2 <= {SQ_ENTRIES{1'b0}};
    end else begin
      lp0_hold_s2 <= lp0_hold_s1;
      lp0_hold_lo_s2 <= lp0_hold_s1 & lp0_s1_mask_lo;
      lp1_hold_s2 <= lp1_hold_s1;
      lp1_hold_lo_s2 <= lp1_hold_s1 & lp1_s1_mask_lo;
    end
  end

  assign mdp_lp0_s2_wait = |lp0_hold_s2;
  assign mdp_lp0_s2_sq   = highest_index((|lp0_hold_lo_s2) ? lp0_hold_lo_s2 : lp0_hold_s2);
  assign mdp_lp1_s2_wait = |lp1_hold_s2;
  assign mdp_lp1_s2_sq   = highest_index((|lp1_hold_lo_s2) ? lp1_hold_lo_s2 : lp1_hold_s2);

  reg [MDP_IDX_W-1:0] train_store_pcidx;
  reg [SET_W-1:0] train_store_set;
  reg train_store_has;
  integer store;

  always @(*) begin
    train_store_pcidx = {MDP_IDX_W{1'b0}};
    train_store_set   = {SET_W{1'b0}};
    train_store_has   = 1'b0;
    for (store = 0; store < SQ_ENTRIES; store = store + 1) begin
      train_store_pcidx = train_store_pcidx |
          ({MDP_IDX_W{train_sq_onehot_t1[store]}} & sq_pcidx[store*MDP_IDX_W+:MDP_IDX_W]);
      train_store_set = train_store_set |
          ({SET_W{train_sq_onehot_t1[store]}} & sq_set[store*SET_W+:SET_W]);
      train_store_has = train_store_has | (train_sq_onehot_t1[store] & sq_has_set[store]);
    end
  end

  // a new set is named after the store's table index
  wire [SET_W-1:0] train_new_set;

  generate
    if (MDP_IDX_W >= SET_W) begin : g_new_set_cut
      assign train_new_set = train_store_pcidx[SET_W-1:0];
    end else begin : g_new_set_extend
      assign train_new_set = {{(SET_W - MDP_IDX_W) {1'b0}}, train_store_pcidx};
    end
  endgenerate
  wire train_load_lower = train_load_set < train_store_set;
  wire [SET_W-1:0] train_set = (train_load_has & train_store_has) ?
      (train_load_lower ? train_load_set : train_store_set) :
      train_load_has ? train_load_set : train_store_has ? train_store_set : train_new_set;

  // write buffer, shifted by the drain and then filled with both entries of a training
  reg [WBUF_ENTRIES-1:0] wbuf_valid_next;
  reg [WBUF_ENTRIES*MDP_IDX_W-1:0] wbuf_idx_next;
  reg [WBUF_ENTRIES*SET_W-1:0] wbuf_set_next;
  reg wbuf_placed;
  integer place;

  wire [WBUF_ENTRIES-1:0] wbuf_valid_shift = wbuf_drain ? (wbuf_valid >> 1) : wbuf_valid;
  wire wbuf_room = ~wbuf_valid_shift[WBUF_ENTRIES-2];
  wire train_push = train_t1 & wbuf_room;

  always @(*) begin
    wbuf_valid_next = wbuf_valid_shift;
    wbuf_idx_next = wbuf_drain ? (wbuf_idx >> MDP_IDX_W) : wbuf_idx;
    wbuf_set_next = wbuf_drain ? (wbuf_set >> SET_W) : wbuf_set;
    wbuf_placed = 1'b0;
    for (place = 0; place < WBUF_ENTRIES - 1; place = place + 1) begin
      if (train_push && !wbuf_placed && !wbuf_valid_shift[place]) begin
        wbuf_placed = 1'b1;
        wbuf_valid_next[place] = 1'b1;
        wbuf_valid_next[place+1] = 1'b1;
        wbuf_idx_next[place*MDP_IDX_W+:MDP_IDX_W] = train_load_pcidx;
        wbuf_idx_next[(place+1)*MDP_IDX_W+:MDP_IDX_W] = train_store_pcidx;
        wbuf_set_next[place*SET_W+:SET_W] = train_set;
        wbuf_set_next[(place+1)*SET_W+:SET_W] = train_set;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid <= {WBUF_ENTRIES{1'b0}};
    end else begin
      wbuf_valid <= wbuf_valid_next;
    end
  end

  always @(posedge clk) begin
    wbuf_idx <= wbuf_idx_next;
    wbuf_set <= wbuf_set_next;
  end

  // periodic clear, where the drained write of the same cycle survives
  reg [REG_DATA_W-1:0] clear_count;
  wire clear_on = |reg_mdp_clear_interval;
  wire clear_now = clear_on & (clear_count >= (reg_mdp_clear_interval - 1'b1));
  wire [MDP_ENTRIES-1:0] drain_onehot = wbuf_drain ?
      ({{(MDP_ENTRIES - 1) {1'b0}}, 1'b1} << drain_idx) : {MDP_ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_count <= {REG_DATA_W{1'b0}};
      mdp_valid   <= {MDP_ENTRIES{1'b0}};
    end else begin
      clear_count <= clear_now ? {REG_DATA_W{1'b0}} : clear_count + 1'b1;
      mdp_valid   <= (mdp_valid & {MDP_ENTRIES{~clear_now}}) | drain_onehot;
    end
  end

  wire unused_op_fields = &{
    1'b0, alloc_sq_op0[OP_W-1:OP_KIND_LSB+KIND_W], alloc_sq_op1[OP_W-1:OP_KIND_LSB+KIND_W]
  };

endmodule
