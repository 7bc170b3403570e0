module alloc_queues (
    clk,
    rst_n,
    dp_valid,
    dp_ld0_valid,
    dp_ld0_rob,
    dp_ld0_pc,
    dp_ld0_op,
    dp_ld1_valid,
    dp_ld1_rob,
    dp_ld1_pc,
    dp_ld1_op,
    dp_sq0_valid,
    dp_sq0_rob,
    dp_sq0_pc,
    dp_sq0_op,
    dp_sq1_valid,
    dp_sq1_rob,
    dp_sq1_pc,
    dp_sq1_op,
    sb_cm_fire,
    cm_ld_cnt,
    cm_sq_cnt,
    fl_valid,
    fl_rob,
    rob_oldest
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 4;
  parameter MDP_ENTRIES = 64;

  `include "chl_defs.vh"

  input clk;
  input rst_n;
  input dp_valid;
  input dp_ld0_valid;
  input [ROB_POS_W-1:0] dp_ld0_rob;
  input [PC_W-1:0] dp_ld0_pc;
  input [OP_W-1:0] dp_ld0_op;
  input dp_ld1_valid;
  input [ROB_POS_W-1:0] dp_ld1_rob;
  input [PC_W-1:0] dp_ld1_pc;
  input [OP_W-1:0] dp_ld1_op;
  input dp_sq0_valid;
  input [ROB_POS_W-1:0] dp_sq0_rob;
  input [PC_W-1:0] dp_sq0_pc;
  input [OP_W-1:0] dp_sq0_op;
  input dp_sq1_valid;
  input [ROB_POS_W-1:0] dp_sq1_rob;
  input [PC_W-1:0] dp_sq1_pc;
  input [OP_W-1:0] dp_sq1_op;
  input sb_cm_fire;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;

  // any position from which every live op lies less than 256 positions ahead
  input [ROB_POS_W-1:0] rob_oldest;

  localparam ROB_HALF = 1 << ROB_IDX_W;

  wire dp_ready;
  wire [LQ_IDX_W-1:0] dp_ld0_idx;
  wire [LQ_IDX_W-1:0] dp_ld1_idx;
  wire [SQ_IDX_W-1:0] dp_sq0_idx;
  wire [SQ_IDX_W-1:0] dp_sq1_idx;
  wire [LQ_ENTRIES-1:0] lq_kill;
  wire [SQ_ENTRIES-1:0] sq_kill;
  wire alloc_lq_we0;
  wire [LQ_IDX_W-1:0] alloc_lq_idx0;
  wire [ROB_POS_W-1:0] alloc_lq_rob0;
  wire [OP_W-1:0] alloc_lq_op0;
  wire [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  wire [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  wire [SQ_ENTRIES-1:0] alloc_lq_mask0;
  wire alloc_lq_we1;
  wire [LQ_IDX_W-1:0] alloc_lq_idx1;
  wire [ROB_POS_W-1:0] alloc_lq_rob1;
  wire [OP_W-1:0] alloc_lq_op1;
  wire [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  wire [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  wire [SQ_ENTRIES-1:0] alloc_lq_mask1;
  wire alloc_sq_we0;
  wire [SQ_IDX_W-1:0] alloc_sq_idx0;
  wire [ROB_POS_W-1:0] alloc_sq_rob0;
  wire [OP_W-1:0] alloc_sq_op0;
  wire [MDP_IDX_W-1:0] alloc_sq_pcidx0;
  wire alloc_sq_we1;
  wire [SQ_IDX_W-1:0] alloc_sq_idx1;
  wire [ROB_POS_W-1:0] alloc_sq_rob1;
  wire [OP_W-1:0] alloc_sq_op1;
  wire [MDP_IDX_W-1:0] alloc_sq_pcidx1;
  wire [LQ_PTR_W-1:0] alloc_lq_head;
  wire [LQ_PTR_W-1:0] alloc_lq_tail;
  wire [SQ_PTR_W-1:0] alloc_sq_head;
  wire [SQ_PTR_W-1:0] alloc_sq_tail;
  wire [LQ_ENTRIES-1:0] alloc_lq_commit;
  wire [SQ_ENTRIES-1:0] alloc_sq_commit;

  chl_alloc #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .dp_valid(dp_valid),
      .dp_ready(dp_ready),
      .dp_ld0_valid(dp_ld0_valid),
      .dp_ld0_rob(dp_ld0_rob),
      .dp_ld0_pc(dp_ld0_pc),
      .dp_ld0_op(dp_ld0_op),
      .dp_ld1_valid(dp_ld1_valid),
      .dp_ld1_rob(dp_ld1_rob),
      .dp_ld1_pc(dp_ld1_pc),
      .dp_ld1_op(dp_ld1_op),
      .dp_sq0_valid(dp_sq0_valid),
      .dp_sq0_rob(dp_sq0_rob),
      .dp_sq0_pc(dp_sq0_pc),
      .dp_sq0_op(dp_sq0_op),
      .dp_sq1_valid(dp_sq1_valid),
      .dp_sq1_rob(dp_sq1_rob),
      .dp_sq1_pc(dp_sq1_pc),
      .dp_sq1_op(dp_sq1_op),
      .dp_ld0_idx(dp_ld0_idx),
      .dp_ld1_idx(dp_ld1_idx),
      .dp_sq0_idx(dp_sq0_idx),
      .dp_sq1_idx(dp_sq1_idx),
      .sb_cm_fire(sb_cm_fire),
      .cm_ld_cnt(cm_ld_cnt),
      .cm_sq_cnt(cm_sq_cnt),
      .fl_valid(fl_valid),
      .lq_kill(lq_kill),
      .sq_kill(sq_kill),
      .alloc_lq_we0(alloc_lq_we0),
      .alloc_lq_idx0(alloc_lq_idx0),
      .alloc_lq_rob0(alloc_lq_rob0),
      .alloc_lq_op0(alloc_lq_op0),
      .alloc_lq_pcidx0(alloc_lq_pcidx0),
      .alloc_lq_sqpos0(alloc_lq_sqpos0),
      .alloc_lq_mask0(alloc_lq_mask0),
      .alloc_lq_we1(alloc_lq_we1),
      .alloc_lq_idx1(alloc_lq_idx1),
      .alloc_lq_rob1(alloc_lq_rob1),
      .alloc_lq_op1(alloc_lq_op1),
      .alloc_lq_pcidx1(alloc_lq_pcidx1),
      .alloc_lq_sqpos1(alloc_lq_sqpos1),
      .alloc_lq_mask1(alloc_lq_mask1),
      .alloc_sq_we0(alloc_sq_we0),
      .alloc_sq_idx0(alloc_sq_idx0),
      .alloc_sq_rob0(alloc_sq_rob0),
      .alloc_sq_op0(alloc_sq_op0),
      .alloc_sq_pcidx0(alloc_sq_pcidx0),
      .alloc_sq_we1(alloc_sq_we1),
      .alloc_sq_idx1(alloc_sq_idx1),
      .alloc_sq_rob1(alloc_sq_rob1),
      .alloc_sq_op1(alloc_sq_op1),
      .alloc_sq_pcidx1(alloc_sq_pcidx1),
      .alloc_lq_head(alloc_lq_head),
      .alloc_lq_tail(alloc_lq_tail),
      .alloc_sq_head(alloc_sq_head),
      .alloc_sq_tail(alloc_sq_tail),
      .alloc_lq_commit(alloc_lq_commit),
      .alloc_sq_commit(alloc_sq_commit)
  );

  // a is older than b, by the rule of the ROB positions
  function automatic logic rob_older(input logic [ROB_POS_W-1:0] a, input logic [ROB_POS_W-1:0] b);
    return (a[ROB_IDX_W] == b[ROB_IDX_W]) ? (a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0]) :
        (a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0]);
  endfunction

  function automatic [ROB_POS_W-1:0] rob_ahead;
    input [ROB_POS_W-1:0] from;
    input [ROB_POS_W-1:0] to;
    begin
      rob_ahead = to - from;
    end
  endfunction

  // entry distance from the head, in queue order
  function automatic [LQ_IDX_W:0] lq_from_head(input int entry, input logic [LQ_IDX_W-1:0] head);
    logic [LQ_IDX_W:0] index;
    index = entry[LQ_IDX_W:0];
    return (index >= {1'b0, head}) ? index - {1'b0, head} : index + LQ_ENTRIES - {1'b0, head};
  endfunction

  function automatic [SQ_IDX_W:0] sq_from_head(input int entry, input logic [SQ_IDX_W-1:0] head);
    logic [SQ_IDX_W:0] index;
    index = entry[SQ_IDX_W:0];
    return (index >= {1'b0, head}) ? index - {1'b0, head} : index + SQ_ENTRIES - {1'b0, head};
  endfunction

  function automatic [LQ_PTR_W-1:0] lq_used;
    input [LQ_PTR_W-1:0] head;
    input [LQ_PTR_W-1:0] tail;
    begin
      if (head[LQ_IDX_W] == tail[LQ_IDX_W])
        lq_used = {1'b0, tail[LQ_IDX_W-1:0]} - {1'b0, head[LQ_IDX_W-1:0]};
      else lq_used = {1'b0, tail[LQ_IDX_W-1:0]} + LQ_ENTRIES - {1'b0, head[LQ_IDX_W-1:0]};
    end
  endfunction

  function automatic [SQ_PTR_W-1:0] sq_used;
    input [SQ_PTR_W-1:0] head;
    input [SQ_PTR_W-1:0] tail;
    begin
      if (head[SQ_IDX_W] == tail[SQ_IDX_W])
        sq_used = {1'b0, tail[SQ_IDX_W-1:0]} - {1'b0, head[SQ_IDX_W-1:0]};
      else sq_used = {1'b0, tail[SQ_IDX_W-1:0]} + SQ_ENTRIES - {1'b0, head[SQ_IDX_W-1:0]};
    end
  endfunction

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // live entries as the LQ and SQ keep them
  reg [LQ_ENTRIES-1:0] lq_live;
  reg [SQ_ENTRIES-1:0] sq_live;
  reg [SQ_ENTRIES-1:0] sq_retired;
  reg [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  reg [SQ_ENTRIES*ROB_POS_W-1:0] sq_rob;
  reg [LQ_ENTRIES*SQ_ENTRIES-1:0] lq_mask;

  wire [1:0] lq_retire = sb_cm_fire ? cm_ld_cnt : 2'd0;
  wire [1:0] sq_retire = sb_cm_fire ? cm_sq_cnt : 2'd0;

  // kill vectors from the ROB positions
  genvar g;
  generate
    for (g = 0; g < LQ_ENTRIES; g = g + 1) begin : g_lq_kill
      assign lq_kill[g] = fl_valid & lq_live[g] & ~rob_older(lq_rob[g*ROB_POS_W+:ROB_POS_W], fl_rob);
    end
    for (g = 0; g < SQ_ENTRIES; g = g + 1) begin : g_sq_kill
      assign sq_kill[g] = fl_valid & sq_live[g] & ~rob_older(sq_rob[g*ROB_POS_W+:ROB_POS_W], fl_rob);
    end
  endgenerate

  // the ops at the heads retire, which are the oldest by the order checks below
  reg [LQ_ENTRIES-1:0] lq_retiring;
  reg [SQ_ENTRIES-1:0] sq_retiring;
  always @(*) begin
    for (int i = 0; i < LQ_ENTRIES; i++)
    lq_retiring[i] = lq_live[i] && lq_from_head(i, alloc_lq_head[LQ_IDX_W-1:0]) < lq_retire;
    for (int i = 0; i < SQ_ENTRIES; i++)
    sq_retiring[i] = sq_live[i] && sq_from_head(i, alloc_sq_head[SQ_IDX_W-1:0]) < sq_retire;
  end

  logic [LQ_IDX_W:0] lq_count;
  logic [SQ_IDX_W:0] sq_count;
  always @(*) begin
    lq_count = 0;
    sq_count = 0;
    for (int i = 0; i < LQ_ENTRIES; i++) lq_count = lq_count + lq_live[i];
    for (int i = 0; i < SQ_ENTRIES; i++) sq_count = sq_count + sq_live[i];
  end

  // dispatch, commit and flush rules
  wire ld1_group = dp_ld0_valid & dp_ld1_valid;
  wire sq1_group = dp_sq0_valid & dp_sq1_valid;

  always @(*) begin
    if (rst_n) begin
      assume (!(dp_valid && fl_valid));
      assume (!(dp_valid && dp_ld1_valid && !dp_ld0_valid));
      assume (!(dp_valid && dp_sq1_valid && !dp_sq0_valid));
      if (dp_valid) begin
        if (ld1_group) assume (rob_older(dp_ld0_rob, dp_ld1_rob));
        if (sq1_group) assume (rob_older(dp_sq0_rob, dp_sq1_rob));
        if (dp_ld0_valid && dp_sq0_valid) assume (dp_ld0_rob != dp_sq0_rob);
        if (dp_ld0_valid && sq1_group) assume (dp_ld0_rob != dp_sq1_rob);
        if (ld1_group && dp_sq0_valid) assume (dp_ld1_rob != dp_sq0_rob);
        if (ld1_group && sq1_group) assume (dp_ld1_rob != dp_sq1_rob);

        // every op of a group is younger than every live op, within the 256 of the ROB
        for (int i = 0; i < LQ_ENTRIES; i++) begin
          if (lq_live[i]) begin
            if (dp_ld0_valid) assume (rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], dp_ld0_rob));
            if (ld1_group) assume (rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], dp_ld1_rob));
            if (dp_sq0_valid) assume (rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], dp_sq0_rob));
            if (sq1_group) assume (rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], dp_sq1_rob));
          end
        end
        for (int i = 0; i < SQ_ENTRIES; i++) begin
          if (sq_live[i]) begin
            if (dp_ld0_valid) assume (rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], dp_ld0_rob));
            if (ld1_group) assume (rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], dp_ld1_rob));
            if (dp_sq0_valid) assume (rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], dp_sq0_rob));
            if (sq1_group) assume (rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], dp_sq1_rob));
          end
        end
        if (dp_ld0_valid) assume (rob_ahead(rob_oldest, dp_ld0_rob) < ROB_HALF);
        if (ld1_group) assume (rob_ahead(rob_oldest, dp_ld1_rob) < ROB_HALF);
        if (dp_sq0_valid) assume (rob_ahead(rob_oldest, dp_sq0_rob) < ROB_HALF);
        if (sq1_group) assume (rob_ahead(rob_oldest, dp_sq1_rob) < ROB_HALF);
      end

      for (int i = 0; i < LQ_ENTRIES; i++)
      if (lq_live[i]) assume (rob_ahead(rob_oldest, lq_rob[i*ROB_POS_W+:ROB_POS_W]) < ROB_HALF);
      for (int i = 0; i < SQ_ENTRIES; i++)
      if (sq_live[i]) assume (rob_ahead(rob_oldest, sq_rob[i*ROB_POS_W+:ROB_POS_W]) < ROB_HALF);

      if (sb_cm_fire) begin
        assume (cm_ld_cnt <= 2'd2 && cm_sq_cnt <= 2'd2);
        assume (cm_ld_cnt <= lq_count && cm_sq_cnt <= sq_count);
      end

      // a flush lies in the window of the live ops and kills no op that commits
      if (fl_valid) begin
        assume (rob_ahead(rob_oldest, fl_rob) < ROB_HALF);
        for (int i = 0; i < LQ_ENTRIES; i++)
        if (lq_retiring[i]) assume (rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], fl_rob));
        for (int i = 0; i < SQ_ENTRIES; i++)
        if (sq_retiring[i]) assume (rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], fl_rob));
      end
    end
  end

  // entry state
  wire [LQ_ENTRIES-1:0] lq_written = ({LQ_ENTRIES{alloc_lq_we0}} & (1 << alloc_lq_idx0)) |
      ({LQ_ENTRIES{alloc_lq_we1}} & (1 << alloc_lq_idx1));
  wire [SQ_ENTRIES-1:0] sq_written = ({SQ_ENTRIES{alloc_sq_we0}} & (1 << alloc_sq_idx0)) |
      ({SQ_ENTRIES{alloc_sq_we1}} & (1 << alloc_sq_idx1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_live <= {LQ_ENTRIES{1'b0}};
      sq_live <= {SQ_ENTRIES{1'b0}};
      sq_retired <= {SQ_ENTRIES{1'b0}};
    end else begin
      lq_live <= (lq_live & ~alloc_lq_commit & ~lq_kill) | lq_written;
      sq_live <= (sq_live & ~alloc_sq_commit & ~sq_kill) | sq_written;
      sq_retired <= alloc_sq_commit;
    end
  end

  // a commit clears its column, also in a row written in the same cycle
  generate
    for (g = 0; g < LQ_ENTRIES; g = g + 1) begin : g_lq_entry
      always @(posedge clk) begin
        if (alloc_lq_we0 && alloc_lq_idx0 == g) begin
          lq_rob[g*ROB_POS_W+:ROB_POS_W] <= dp_ld0_rob;
          lq_mask[g*SQ_ENTRIES+:SQ_ENTRIES] <= alloc_lq_mask0 & ~alloc_sq_commit;
        end else if (alloc_lq_we1 && alloc_lq_idx1 == g) begin
          lq_rob[g*ROB_POS_W+:ROB_POS_W] <= dp_ld1_rob;
          lq_mask[g*SQ_ENTRIES+:SQ_ENTRIES] <= alloc_lq_mask1 & ~alloc_sq_commit;
        end else begin
          lq_mask[g*SQ_ENTRIES+:SQ_ENTRIES] <= lq_mask[g*SQ_ENTRIES+:SQ_ENTRIES] & ~alloc_sq_commit;
        end
      end
    end
    for (g = 0; g < SQ_ENTRIES; g = g + 1) begin : g_sq_entry
      always @(posedge clk) begin
        if (alloc_sq_we0 && alloc_sq_idx0 == g) sq_rob[g*ROB_POS_W+:ROB_POS_W] <= dp_sq0_rob;
        else if (alloc_sq_we1 && alloc_sq_idx1 == g) sq_rob[g*ROB_POS_W+:ROB_POS_W] <= dp_sq1_rob;
      end
    end
  endgenerate

  // pointer ranges
  wire [LQ_PTR_W-1:0] lq_occupied = lq_used(alloc_lq_head, alloc_lq_tail);
  wire [SQ_PTR_W-1:0] sq_occupied = sq_used(alloc_sq_head, alloc_sq_tail);
  reg [LQ_ENTRIES-1:0] lq_range;
  reg [SQ_ENTRIES-1:0] sq_range;
  always @(*) begin
    logic [LQ_IDX_W:0] lq_offset;
    logic [SQ_IDX_W:0] sq_offset;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      lq_offset = lq_from_head(i, alloc_lq_head[LQ_IDX_W-1:0]);
      lq_range[i] = lq_offset < lq_occupied;
    end
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      sq_offset = sq_from_head(i, alloc_sq_head[SQ_IDX_W-1:0]);
      sq_range[i] = sq_offset < sq_occupied;
    end
  end

  // queue order of two live entries against their ROB order
  reg lq_order_ok;
  reg sq_order_ok;
  always @(*) begin
    logic [LQ_IDX_W:0] lq_offset;
    logic [SQ_IDX_W:0] sq_offset;
    logic [LQ_IDX_W:0] lq_offset_other;
    logic [SQ_IDX_W:0] sq_offset_other;
    lq_order_ok = 1'b1;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int j = 0; j < LQ_ENTRIES; j++) begin
        lq_offset = lq_from_head(i, alloc_lq_head[LQ_IDX_W-1:0]);
        lq_offset_other = lq_from_head(j, alloc_lq_head[LQ_IDX_W-1:0]);
        if (lq_live[i] && lq_live[j] && lq_offset < lq_offset_other &&
            !rob_older(lq_rob[i*ROB_POS_W+:ROB_POS_W], lq_rob[j*ROB_POS_W+:ROB_POS_W]))
          lq_order_ok = 1'b0;
      end
    end
    sq_order_ok = 1'b1;
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      for (int j = 0; j < SQ_ENTRIES; j++) begin
        sq_offset = sq_from_head(i, alloc_sq_head[SQ_IDX_W-1:0]);
        sq_offset_other = sq_from_head(j, alloc_sq_head[SQ_IDX_W-1:0]);
        if (sq_live[i] && sq_live[j] && sq_offset < sq_offset_other &&
            !rob_older(sq_rob[i*ROB_POS_W+:ROB_POS_W], sq_rob[j*ROB_POS_W+:ROB_POS_W]))
          sq_order_ok = 1'b0;
      end
    end
  end

  // snapshot masks of live loads
  reg mask_older_ok;
  reg mask_complete_ok;
  always @(*) begin
    logic mask_bit;
    logic store_older;
    mask_older_ok = 1'b1;
    mask_complete_ok = 1'b1;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int j = 0; j < SQ_ENTRIES; j++) begin
        mask_bit = lq_mask[i*SQ_ENTRIES+j];
        store_older = rob_older(sq_rob[j*ROB_POS_W+:ROB_POS_W], lq_rob[i*ROB_POS_W+:ROB_POS_W]);
        if (lq_live[i] && mask_bit && !(sq_live[j] && store_older)) mask_older_ok = 1'b0;
        if (lq_live[i] && sq_live[j] && store_older && !mask_bit) mask_complete_ok = 1'b0;
      end
    end
  end

  // flush of every entry that does not commit
  wire flush_all = fl_valid & ((lq_live & ~lq_retiring & ~lq_kill) == {LQ_ENTRIES{1'b0}}) &
      ((sq_live & ~sq_retiring & ~sq_kill) == {SQ_ENTRIES{1'b0}});
  reg flushed_all;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flushed_all <= 1'b0;
    else flushed_all <= flush_all;
  end

  logic [SQ_IDX_W:0] sq_retired_count;
  always @(*) begin
    sq_retired_count = 0;
    for (int i = 0; i < SQ_ENTRIES; i++) sq_retired_count = sq_retired_count + sq_retired[i];
  end

  always @(*) begin
    if (rst_n) begin
      // no entry allocated while it is valid, nor an SQ entry in the cycle after its commit
      if (alloc_lq_we0) assert (!lq_live[alloc_lq_idx0]);
      if (alloc_lq_we1) assert (!lq_live[alloc_lq_idx1] && alloc_lq_idx1 != alloc_lq_idx0);
      if (alloc_sq_we0) assert (!sq_live[alloc_sq_idx0] && !sq_retired[alloc_sq_idx0]);
      if (alloc_sq_we1)
        assert (!sq_live[alloc_sq_idx1] && !sq_retired[alloc_sq_idx1] &&
                alloc_sq_idx1 != alloc_sq_idx0);

      // heads, tails, counts and valid bits agree
      assert (alloc_lq_head[LQ_IDX_W-1:0] < LQ_ENTRIES && alloc_lq_tail[LQ_IDX_W-1:0] < LQ_ENTRIES);
      assert (alloc_sq_head[SQ_IDX_W-1:0] < SQ_ENTRIES && alloc_sq_tail[SQ_IDX_W-1:0] < SQ_ENTRIES);
      assert (lq_occupied <= LQ_ENTRIES && sq_occupied <= SQ_ENTRIES);
      assert (lq_live == lq_range && sq_live == sq_range);
      assert (alloc_lq_commit == lq_retiring && alloc_sq_commit == sq_retiring);
      assert (lq_order_ok && sq_order_ok);
      assert (dp_ld1_idx == ((dp_ld0_idx == LQ_ENTRIES - 1) ? 0 : dp_ld0_idx + 1'b1));
      assert (dp_sq1_idx == ((dp_sq0_idx == SQ_ENTRIES - 1) ? 0 : dp_sq0_idx + 1'b1));
      assert (dp_ld0_idx == alloc_lq_tail[LQ_IDX_W-1:0] && dp_sq0_idx == alloc_sq_tail[SQ_IDX_W-1:0]);
      if (dp_ready) assert (lq_occupied + 2 <= LQ_ENTRIES && sq_occupied + sq_retired_count + 2 <= SQ_ENTRIES);

      // both queues empty after a flush of every entry
      if (flushed_all) assert (alloc_lq_head == alloc_lq_tail && alloc_sq_head == alloc_sq_tail);

      // snapshot masks
      assert (mask_older_ok);
      assert (mask_complete_ok);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      cover (alloc_lq_we1 && alloc_lq_tail[LQ_IDX_W] && alloc_lq_idx1 == 0);
      cover (alloc_sq_we1 && alloc_sq_tail[SQ_IDX_W] && alloc_sq_idx1 == 0);
      cover (alloc_lq_we0 && sq_retire == 2'd2 && alloc_lq_mask0 != 0);
      cover (flush_all && lq_count >= 3 && sq_count >= 2 && lq_retire != 0);
      cover (flushed_all && dp_ready);
      cover (lq_live[0] && lq_mask[SQ_ENTRIES-1] && lq_mask[0]);
    end
  end

endmodule
