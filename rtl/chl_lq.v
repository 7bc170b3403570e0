module chl_lq (
    clk,
    rst_n,
    alloc_lq_we0,
    alloc_lq_idx0,
    alloc_lq_rob0,
    alloc_lq_op0,
    alloc_lq_pcidx0,
    alloc_lq_sqpos0,
    alloc_lq_mask0,
    alloc_lq_we1,
    alloc_lq_idx1,
    alloc_lq_rob1,
    alloc_lq_op1,
    alloc_lq_pcidx1,
    alloc_lq_sqpos1,
    alloc_lq_mask1,
    alloc_lq_commit,
    alloc_sq_commit,
    fl_valid,
    fl_rob,
    lq_kill,
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    lp0_s0_idx,
    lq_lp0_rd_rob,
    lq_lp0_rd_op,
    lq_lp0_rd_mask,
    lq_lp0_rd_sqpos,
    lq_lp0_rd_line,
    lq_lp0_rd_start,
    lq_lp0_rd_end,
    lp0_s1_valid,
    lp0_s1_idx,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s2_wr,
    lp0_s2_idx,
    lp0_s2_fwd_valid,
    lp0_s2_fwd_sb,
    lp0_s2_fwd_rob,
    lp0_s3_valid,
    lp0_s3_idx,
    lp0_s3_done,
    lp0_s3_wait,
    lp0_s3_wait_arg,
    lp1_s0_idx,
    lq_lp1_rd_rob,
    lq_lp1_rd_op,
    lq_lp1_rd_mask,
    lq_lp1_rd_sqpos,
    lq_lp1_rd_line,
    lq_lp1_rd_start,
    lq_lp1_rd_end,
    lp1_s1_valid,
    lp1_s1_idx,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s2_wr,
    lp1_s2_idx,
    lp1_s2_fwd_valid,
    lp1_s2_fwd_sb,
    lp1_s2_fwd_rob,
    lp1_s3_valid,
    lp1_s3_idx,
    lp1_s3_done,
    lp1_s3_wait,
    lp1_s3_wait_arg,
    rp_lp0_pick,
    rp_lp0_pick_idx,
    rp_lp1_pick,
    rp_lp1_pick_idx,
    sq_addr_ready,
    lq_waiting,
    lq_wait_kind,
    lq_wait_arg,
    lq_link_mask,
    lq_older_addr_known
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
  input [ROB_POS_W-1:0] alloc_lq_rob0;
  input [OP_W-1:0] alloc_lq_op0;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx0;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos0;
  input [SQ_ENTRIES-1:0] alloc_lq_mask0;
  input alloc_lq_we1;
  input [LQ_IDX_W-1:0] alloc_lq_idx1;
  input [ROB_POS_W-1:0] alloc_lq_rob1;
  input [OP_W-1:0] alloc_lq_op1;
  input [MDP_IDX_W-1:0] alloc_lq_pcidx1;
  input [SQ_PTR_W-1:0] alloc_lq_sqpos1;
  input [SQ_ENTRIES-1:0] alloc_lq_mask1;
  input [LQ_ENTRIES-1:0] alloc_lq_commit;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;

  // flush
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  output [LQ_ENTRIES-1:0] lq_kill;

  // coherence
  input coh_valid;
  output coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;

  // load pipe 0
  input [LQ_IDX_W-1:0] lp0_s0_idx;
  output [ROB_POS_W-1:0] lq_lp0_rd_rob;
  output [OP_W-1:0] lq_lp0_rd_op;
  output [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  output [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  output [LINE_W-1:0] lq_lp0_rd_line;
  output [LINE_OFF_W-1:0] lq_lp0_rd_start;
  output [LINE_OFF_W-1:0] lq_lp0_rd_end;
  input lp0_s1_valid;
  input [LQ_IDX_W-1:0] lp0_s1_idx;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input lp0_s2_wr;
  input [LQ_IDX_W-1:0] lp0_s2_idx;
  input lp0_s2_fwd_valid;
  input lp0_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp0_s2_fwd_rob;
  input lp0_s3_valid;
  input [LQ_IDX_W-1:0] lp0_s3_idx;
  input lp0_s3_done;
  input [WAIT_W-1:0] lp0_s3_wait;
  input [WAIT_ARG_W-1:0] lp0_s3_wait_arg;

  // load pipe 1
  input [LQ_IDX_W-1:0] lp1_s0_idx;
  output [ROB_POS_W-1:0] lq_lp1_rd_rob;
  output [OP_W-1:0] lq_lp1_rd_op;
  output [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  output [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  output [LINE_W-1:0] lq_lp1_rd_line;
  output [LINE_OFF_W-1:0] lq_lp1_rd_start;
  output [LINE_OFF_W-1:0] lq_lp1_rd_end;
  input lp1_s1_valid;
  input [LQ_IDX_W-1:0] lp1_s1_idx;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input lp1_s2_wr;
  input [LQ_IDX_W-1:0] lp1_s2_idx;
  input lp1_s2_fwd_valid;
  input lp1_s2_fwd_sb;
  input [ROB_POS_W-1:0] lp1_s2_fwd_rob;
  input lp1_s3_valid;
  input [LQ_IDX_W-1:0] lp1_s3_idx;
  input lp1_s3_done;
  input [WAIT_W-1:0] lp1_s3_wait;
  input [WAIT_ARG_W-1:0] lp1_s3_wait_arg;

  // reissue picks
  input rp_lp0_pick;
  input [LQ_IDX_W-1:0] rp_lp0_pick_idx;
  input rp_lp1_pick;
  input [LQ_IDX_W-1:0] rp_lp1_pick_idx;

  // wait state
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  output [LQ_ENTRIES-1:0] lq_waiting;
  output [LQ_ENTRIES*WAIT_W-1:0] lq_wait_kind;
  output [LQ_ENTRIES*WAIT_ARG_W-1:0] lq_wait_arg;
  output [LQ_ENTRIES-1:0] lq_link_mask;
  output [LQ_ENTRIES-1:0] lq_older_addr_known;

  `include "chl_age.vh"

  // entry states
  localparam LQ_STATE_W = 3;
  localparam LQ_FREE = 3'd0;
  localparam LQ_ALLOC = 3'd1;
  localparam LQ_PIPE = 3'd2;
  localparam LQ_WAIT = 3'd3;
  localparam LQ_DONE = 3'd4;

  reg coh_ready;
  reg [ROB_POS_W-1:0] lq_lp0_rd_rob;
  reg [OP_W-1:0] lq_lp0_rd_op;
  reg [SQ_ENTRIES-1:0] lq_lp0_rd_mask;
  reg [SQ_PTR_W-1:0] lq_lp0_rd_sqpos;
  reg [LINE_W-1:0] lq_lp0_rd_line;
  reg [LINE_OFF_W-1:0] lq_lp0_rd_start;
  reg [LINE_OFF_W-1:0] lq_lp0_rd_end;
  reg [ROB_POS_W-1:0] lq_lp1_rd_rob;
  reg [OP_W-1:0] lq_lp1_rd_op;
  reg [SQ_ENTRIES-1:0] lq_lp1_rd_mask;
  reg [SQ_PTR_W-1:0] lq_lp1_rd_sqpos;
  reg [LINE_W-1:0] lq_lp1_rd_line;
  reg [LINE_OFF_W-1:0] lq_lp1_rd_start;
  reg [LINE_OFF_W-1:0] lq_lp1_rd_end;

  // entry fields, flattened by entry
  wire [LQ_ENTRIES-1:0] lq_valid;
  wire [LQ_ENTRIES*LQ_STATE_W-1:0] lq_state;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] lq_rob;
  wire [LQ_ENTRIES*OP_W-1:0] lq_op;
  wire [LQ_ENTRIES*MDP_IDX_W-1:0] lq_pcidx;
  wire [LQ_ENTRIES*SQ_PTR_W-1:0] lq_sqpos;
  wire [LQ_ENTRIES*SQ_ENTRIES-1:0] lq_mask;
  wire [LQ_ENTRIES*LINE_W-1:0] lq_line;
  wire [LQ_ENTRIES*LINE_OFF_W-1:0] lq_start;
  wire [LQ_ENTRIES*LINE_OFF_W-1:0] lq_end;
  wire [LQ_ENTRIES-1:0] lq_passed_s1;
  wire [LQ_ENTRIES-1:0] lq_fwd_valid;
  wire [LQ_ENTRIES-1:0] lq_fwd_sb;
  wire [LQ_ENTRIES*ROB_POS_W-1:0] lq_fwd_rob;
  wire [LQ_ENTRIES-1:0] lq_rd0_sel;
  wire [LQ_ENTRIES-1:0] lq_rd1_sel;

  genvar e;

  generate
    for (e = 0; e < LQ_ENTRIES; e = e + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] ENTRY = e;

      reg valid;
      reg [LQ_STATE_W-1:0] state;
      reg [ROB_POS_W-1:0] rob;
      reg [OP_W-1:0] op;
      reg [MDP_IDX_W-1:0] pcidx;
      reg [SQ_PTR_W-1:0] sqpos;
      reg [SQ_ENTRIES-1:0] mask;
      reg [LINE_W-1:0] line;
      reg [LINE_OFF_W-1:0] start;
      reg [LINE_OFF_W-1:0] last;
      reg passed_s1;
      reg fwd_valid;
      reg fwd_sb;
      reg [ROB_POS_W-1:0] fwd_rob;
      reg [WAIT_W-1:0] wait_kind;
      reg [WAIT_ARG_W-1:0] wait_arg;
      reg link;

      // write port decode
      wire kill = fl_valid & valid & ~rob_older(rob, fl_rob);
      wire live = valid & ~kill & ~alloc_lq_commit[e];
      wire alloc0 = alloc_lq_we0 & (alloc_lq_idx0 == ENTRY);
      wire alloc1 = alloc_lq_we1 & (alloc_lq_idx1 == ENTRY);
      wire s1_0 = live & lp0_s1_valid & (lp0_s1_idx == ENTRY);
      wire s1_1 = live & lp1_s1_valid & (lp1_s1_idx == ENTRY);
      wire s2_0 = live & lp0_s2_wr & (lp0_s2_idx == ENTRY);
      wire s2_1 = live & lp1_s2_wr & (lp1_s2_idx == ENTRY);
      wire s3_0 = live & lp0_s3_valid & (lp0_s3_idx == ENTRY);
      wire s3_1 = live & lp1_s3_valid & (lp1_s3_idx == ENTRY);
      wire pick = live & ((rp_lp0_pick & (rp_lp0_pick_idx == ENTRY)) |
                          (rp_lp1_pick & (rp_lp1_pick_idx == ENTRY)));
      wire wait_0 = s3_0 & ~lp0_s3_done;
      wire wait_1 = s3_1 & ~lp1_s3_done;

      // mask row and link bit
      wire [SQ_ENTRIES-1:0] mask_written = alloc0 ? alloc_lq_mask0 : alloc1 ? alloc_lq_mask1 : mask;
      wire [SQ_ENTRIES-1:0] mask_next = mask_written & ~alloc_sq_commit;
      wire [WAIT_ARG_W-1:0] arg_next = wait_0 ? lp0_s3_wait_arg : wait_1 ? lp1_s3_wait_arg : wait_arg;

      // the link bit is registered from the next mask and argument, which keeps the 64:1 mask mux
      // off the reissue pick path
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask <= {SQ_ENTRIES{1'b0}};
          link <= 1'b0;
        end else begin
          mask <= mask_next;
          link <= mask_next[arg_next[SQ_IDX_W-1:0]];
        end
      end

      // state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          state <= LQ_FREE;
          passed_s1 <= 1'b0;
          fwd_valid <= 1'b0;
          wait_kind <= WAIT_NONE;
          wait_arg <= {WAIT_ARG_W{1'b0}};
        end else if (kill | alloc_lq_commit[e]) begin
          valid <= 1'b0;
          state <= LQ_FREE;
        end else if (alloc0 | alloc1) begin
          valid <= 1'b1;
          state <= LQ_ALLOC;
          passed_s1 <= 1'b0;
          fwd_valid <= 1'b0;
        end else begin
          if (pick | s1_0 | s1_1) begin
            state <= LQ_PIPE;
          end
          if (s1_0 | s1_1) begin
            passed_s1 <= 1'b1;
          end
          if (s2_0 | s2_1) begin
            fwd_valid <= s2_0 ? lp0_s2_fwd_valid : lp1_s2_fwd_valid;
          end
          if (s3_0 | s3_1) begin
            state <= (s3_0 ? lp0_s3_done : lp1_s3_done) ? LQ_DONE : LQ_WAIT;
          end
          if (wait_0 | wait_1) begin
            wait_kind <= wait_0 ? lp0_s3_wait : lp1_s3_wait;
            wait_arg  <= arg_next;
          end
        end
      end

      // payload
      always @(posedge clk) begin
        if (alloc0 | alloc1) begin
          rob <= alloc0 ? alloc_lq_rob0 : alloc_lq_rob1;
          op <= alloc0 ? alloc_lq_op0 : alloc_lq_op1;
          pcidx <= alloc0 ? alloc_lq_pcidx0 : alloc_lq_pcidx1;
          sqpos <= alloc0 ? alloc_lq_sqpos0 : alloc_lq_sqpos1;
        end
        if (s1_0 | s1_1) begin
          line  <= s1_0 ? lp0_s1_line : lp1_s1_line;
          start <= s1_0 ? lp0_s1_start : lp1_s1_start;
          last  <= s1_0 ? lp0_s1_end : lp1_s1_end;
        end
        if (s2_0 | s2_1) begin
          fwd_sb  <= s2_0 ? lp0_s2_fwd_sb : lp1_s2_fwd_sb;
          fwd_rob <= s2_0 ? lp0_s2_fwd_rob : lp1_s2_fwd_rob;
        end
      end

      // flattened views
      assign lq_valid[e] = valid;
      assign lq_state[e*LQ_STATE_W+:LQ_STATE_W] = state;
      assign lq_rob[e*ROB_POS_W+:ROB_POS_W] = rob;
      assign lq_op[e*OP_W+:OP_W] = op;
      assign lq_pcidx[e*MDP_IDX_W+:MDP_IDX_W] = pcidx;
      assign lq_sqpos[e*SQ_PTR_W+:SQ_PTR_W] = sqpos;
      assign lq_mask[e*SQ_ENTRIES+:SQ_ENTRIES] = mask;
      assign lq_line[e*LINE_W+:LINE_W] = line;
      assign lq_start[e*LINE_OFF_W+:LINE_OFF_W] = start;
      assign lq_end[e*LINE_OFF_W+:LINE_OFF_W] = last;
      assign lq_passed_s1[e] = passed_s1;
      assign lq_fwd_valid[e] = fwd_valid;
      assign lq_fwd_sb[e] = fwd_sb;
      assign lq_fwd_rob[e*ROB_POS_W+:ROB_POS_W] = fwd_rob;
      assign lq_rd0_sel[e] = lp0_s0_idx == ENTRY;
      assign lq_rd1_sel[e] = lp1_s0_idx == ENTRY;

      // flush and wait outputs
      assign lq_kill[e] = kill;
      assign lq_waiting[e] = lq_valid[e] & (lq_state[e*LQ_STATE_W+:LQ_STATE_W] == LQ_WAIT);
      assign lq_wait_kind[e*WAIT_W+:WAIT_W] = wait_kind;
      assign lq_wait_arg[e*WAIT_ARG_W+:WAIT_ARG_W] = wait_arg;
      assign lq_link_mask[e] = link;
      assign lq_older_addr_known[e] = ~|(mask & ~sq_addr_ready);
    end
  endgenerate

  // s0 read ports
  integer entry;

  always @(*) begin
    lq_lp0_rd_rob = {ROB_POS_W{1'b0}};
    lq_lp0_rd_op = {OP_W{1'b0}};
    lq_lp0_rd_mask = {SQ_ENTRIES{1'b0}};
    lq_lp0_rd_sqpos = {SQ_PTR_W{1'b0}};
    lq_lp0_rd_line = {LINE_W{1'b0}};
    lq_lp0_rd_start = {LINE_OFF_W{1'b0}};
    lq_lp0_rd_end = {LINE_OFF_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      lq_lp0_rd_rob = lq_lp0_rd_rob | ({ROB_POS_W{lq_rd0_sel[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      lq_lp0_rd_op = lq_lp0_rd_op | ({OP_W{lq_rd0_sel[entry]}} & lq_op[entry*OP_W+:OP_W]);
      lq_lp0_rd_mask = lq_lp0_rd_mask |
          ({SQ_ENTRIES{lq_rd0_sel[entry]}} & lq_mask[entry*SQ_ENTRIES+:SQ_ENTRIES]);
      lq_lp0_rd_sqpos = lq_lp0_rd_sqpos | ({SQ_PTR_W{lq_rd0_sel[entry]}} & lq_sqpos[entry*SQ_PTR_W+:SQ_PTR_W]);
      lq_lp0_rd_line = lq_lp0_rd_line | ({LINE_W{lq_rd0_sel[entry]}} & lq_line[entry*LINE_W+:LINE_W]);
      lq_lp0_rd_start = lq_lp0_rd_start |
          ({LINE_OFF_W{lq_rd0_sel[entry]}} & lq_start[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp0_rd_end = lq_lp0_rd_end | ({LINE_OFF_W{lq_rd0_sel[entry]}} & lq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
    end
  end

  always @(*) begin
    lq_lp1_rd_rob = {ROB_POS_W{1'b0}};
    lq_lp1_rd_op = {OP_W{1'b0}};
    lq_lp1_rd_mask = {SQ_ENTRIES{1'b0}};
    lq_lp1_rd_sqpos = {SQ_PTR_W{1'b0}};
    lq_lp1_rd_line = {LINE_W{1'b0}};
    lq_lp1_rd_start = {LINE_OFF_W{1'b0}};
    lq_lp1_rd_end = {LINE_OFF_W{1'b0}};
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      lq_lp1_rd_rob = lq_lp1_rd_rob | ({ROB_POS_W{lq_rd1_sel[entry]}} & lq_rob[entry*ROB_POS_W+:ROB_POS_W]);
      lq_lp1_rd_op = lq_lp1_rd_op | ({OP_W{lq_rd1_sel[entry]}} & lq_op[entry*OP_W+:OP_W]);
      lq_lp1_rd_mask = lq_lp1_rd_mask |
          ({SQ_ENTRIES{lq_rd1_sel[entry]}} & lq_mask[entry*SQ_ENTRIES+:SQ_ENTRIES]);
      lq_lp1_rd_sqpos = lq_lp1_rd_sqpos | ({SQ_PTR_W{lq_rd1_sel[entry]}} & lq_sqpos[entry*SQ_PTR_W+:SQ_PTR_W]);
      lq_lp1_rd_line = lq_lp1_rd_line | ({LINE_W{lq_rd1_sel[entry]}} & lq_line[entry*LINE_W+:LINE_W]);
      lq_lp1_rd_start = lq_lp1_rd_start |
          ({LINE_OFF_W{lq_rd1_sel[entry]}} & lq_start[entry*LINE_OFF_W+:LINE_OFF_W]);
      lq_lp1_rd_end = lq_lp1_rd_end | ({LINE_OFF_W{lq_rd1_sel[entry]}} & lq_end[entry*LINE_OFF_W+:LINE_OFF_W]);
    end
  end

  // coherence requests are accepted without effect
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_ready <= 1'b0;
    end else begin
      coh_ready <= 1'b1;
    end
  end

endmodule
