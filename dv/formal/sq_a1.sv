module sq_a1 (
    clk,
    alloc_sq_we0,
    alloc_sq_idx0,
    alloc_sq_rob0,
    alloc_sq_op0,
    alloc_sq_we1,
    alloc_sq_idx1,
    alloc_sq_rob1,
    alloc_sq_op1,
    alloc_sq_head,
    alloc_sq_commit,
    sa_valid,
    sa_idx,
    sa_addr,
    sa_ppn2,
    sa_fault,
    sa_cause,
    sd_valid,
    sd_idx,
    sd_data,
    fl_valid,
    fl_rob,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_mask,
    lp0_s1_mask_lo,
    lp0_s2_sq_sel,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_mask,
    lp1_s1_mask_lo,
    lp1_s2_sq_sel,
    at_cpl_valid,
    at_cpl_exc,
    at_cpl_cause,
    at_cpl_data
);
  parameter LQ_ENTRIES = 8;
  parameter SQ_ENTRIES = 4;
  parameter SB_ENTRIES = 4;
  parameter MDP_ENTRIES = 64;

  `include "chl_defs.vh"

  input clk;
  input alloc_sq_we0;
  input [SQ_IDX_W-1:0] alloc_sq_idx0;
  input [ROB_POS_W-1:0] alloc_sq_rob0;
  input [OP_W-1:0] alloc_sq_op0;
  input alloc_sq_we1;
  input [SQ_IDX_W-1:0] alloc_sq_idx1;
  input [ROB_POS_W-1:0] alloc_sq_rob1;
  input [OP_W-1:0] alloc_sq_op1;
  input [SQ_PTR_W-1:0] alloc_sq_head;
  input [SQ_ENTRIES-1:0] alloc_sq_commit;
  input sa_valid;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input [PPN_W-1:0] sa_ppn2;
  input sa_fault;
  input [CAUSE_W-1:0] sa_cause;
  input sd_valid;
  input [SQ_IDX_W-1:0] sd_idx;
  input [DATA_W-1:0] sd_data;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  input [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  input [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  input at_cpl_valid;
  input at_cpl_exc;
  input [CAUSE_W-1:0] at_cpl_cause;
  input [DATA_W-1:0] at_cpl_data;

  wire sa_ready;
  wire sd_ready;
  wire sq_sd_fire;
  wire [SQ_ENTRIES-1:0] sq_kill;
  wire sq_lp0_s1_hit;
  wire [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  wire sq_lp0_s1_unknown;
  wire [ROB_POS_W-1:0] sq_lp0_s2_rob;
  wire [KIND_W-1:0] sq_lp0_s2_kind;
  wire [LINE_OFF_W-1:0] sq_lp0_s2_start;
  wire [LINE_OFF_W-1:0] sq_lp0_s2_end;
  wire sq_lp0_s2_split;
  wire [DATA_W-1:0] sq_lp0_s2_data;
  wire sq_lp0_s2_data_ready;
  wire sq_lp1_s1_hit;
  wire [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  wire sq_lp1_s1_unknown;
  wire [ROB_POS_W-1:0] sq_lp1_s2_rob;
  wire [KIND_W-1:0] sq_lp1_s2_kind;
  wire [LINE_OFF_W-1:0] sq_lp1_s2_start;
  wire [LINE_OFF_W-1:0] sq_lp1_s2_end;
  wire sq_lp1_s2_split;
  wire [DATA_W-1:0] sq_lp1_s2_data;
  wire sq_lp1_s2_data_ready;
  wire sq_a1_valid;
  wire [SQ_IDX_W-1:0] sq_a1_idx;
  wire [ROB_POS_W-1:0] sq_a1_rob;
  wire [LINE_W-1:0] sq_a1_line;
  wire [LINE_OFF_W-1:0] sq_a1_start;
  wire [LINE_OFF_W-1:0] sq_a1_end;
  wire sq_a1_split;
  wire [LINE_W-1:0] sq_a1_line2;
  wire [LINE_OFF_W-1:0] sq_a1_end2;
  wire [SQ_ENTRIES-1:0] sq_addr_ready;
  wire [SQ_ENTRIES-1:0] sq_data_ready;
  wire [OP_W-1:0] sq_head0_op;
  wire [ROB_POS_W-1:0] sq_head0_rob;
  wire [LINE_W-1:0] sq_head0_line;
  wire [LINE_OFF_W-1:0] sq_head0_start;
  wire [DATA_W-1:0] sq_head0_data;
  wire cpl0_valid;
  wire [ROB_POS_W-1:0] cpl0_rob;
  wire cpl0_exc;
  wire [CAUSE_W-1:0] cpl0_cause;
  wire [DATA_W-1:0] cpl0_data;
  wire cpl1_valid;
  wire [ROB_POS_W-1:0] cpl1_rob;
  wire cpl1_exc;
  wire [CAUSE_W-1:0] cpl1_cause;
  wire [DATA_W-1:0] cpl1_data;
  wire sq_at_ready;
  wire [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  wire [SQ_WINDOW-1:0] sq_window_split;
  wire [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  // reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = ~init;

  always @(posedge clk) init <= 1'b0;

  chl_sq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_sq_we0        (alloc_sq_we0),
      .alloc_sq_idx0       (alloc_sq_idx0),
      .alloc_sq_rob0       (alloc_sq_rob0),
      .alloc_sq_op0        (alloc_sq_op0),
      .alloc_sq_we1        (alloc_sq_we1),
      .alloc_sq_idx1       (alloc_sq_idx1),
      .alloc_sq_rob1       (alloc_sq_rob1),
      .alloc_sq_op1        (alloc_sq_op1),
      .alloc_sq_head       (alloc_sq_head),
      .alloc_sq_commit     (alloc_sq_commit),
      .sa_valid            (sa_valid),
      .sa_ready            (sa_ready),
      .sa_idx              (sa_idx),
      .sa_addr             (sa_addr),
      .sa_ppn2             (sa_ppn2),
      .sa_fault            (sa_fault),
      .sa_cause            (sa_cause),
      .sd_valid            (sd_valid),
      .sd_ready            (sd_ready),
      .sd_idx              (sd_idx),
      .sd_data             (sd_data),
      .sq_sd_fire          (sq_sd_fire),
      .fl_valid            (fl_valid),
      .fl_rob              (fl_rob),
      .sq_kill             (sq_kill),
      .lp0_s1_search       (lp0_s1_search),
      .lp0_s1_line         (lp0_s1_line),
      .lp0_s1_start        (lp0_s1_start),
      .lp0_s1_end          (lp0_s1_end),
      .lp0_s1_mask         (lp0_s1_mask),
      .lp0_s1_mask_lo      (lp0_s1_mask_lo),
      .sq_lp0_s1_hit       (sq_lp0_s1_hit),
      .sq_lp0_s1_hit_oh    (sq_lp0_s1_hit_oh),
      .sq_lp0_s1_unknown   (sq_lp0_s1_unknown),
      .lp0_s2_sq_sel       (lp0_s2_sq_sel),
      .sq_lp0_s2_rob       (sq_lp0_s2_rob),
      .sq_lp0_s2_kind      (sq_lp0_s2_kind),
      .sq_lp0_s2_start     (sq_lp0_s2_start),
      .sq_lp0_s2_end       (sq_lp0_s2_end),
      .sq_lp0_s2_split     (sq_lp0_s2_split),
      .sq_lp0_s2_data      (sq_lp0_s2_data),
      .sq_lp0_s2_data_ready(sq_lp0_s2_data_ready),
      .lp1_s1_search       (lp1_s1_search),
      .lp1_s1_line         (lp1_s1_line),
      .lp1_s1_start        (lp1_s1_start),
      .lp1_s1_end          (lp1_s1_end),
      .lp1_s1_mask         (lp1_s1_mask),
      .lp1_s1_mask_lo      (lp1_s1_mask_lo),
      .sq_lp1_s1_hit       (sq_lp1_s1_hit),
      .sq_lp1_s1_hit_oh    (sq_lp1_s1_hit_oh),
      .sq_lp1_s1_unknown   (sq_lp1_s1_unknown),
      .lp1_s2_sq_sel       (lp1_s2_sq_sel),
      .sq_lp1_s2_rob       (sq_lp1_s2_rob),
      .sq_lp1_s2_kind      (sq_lp1_s2_kind),
      .sq_lp1_s2_start     (sq_lp1_s2_start),
      .sq_lp1_s2_end       (sq_lp1_s2_end),
      .sq_lp1_s2_split     (sq_lp1_s2_split),
      .sq_lp1_s2_data      (sq_lp1_s2_data),
      .sq_lp1_s2_data_ready(sq_lp1_s2_data_ready),
      .sq_a1_valid         (sq_a1_valid),
      .sq_a1_idx           (sq_a1_idx),
      .sq_a1_rob           (sq_a1_rob),
      .sq_a1_line          (sq_a1_line),
      .sq_a1_start         (sq_a1_start),
      .sq_a1_end           (sq_a1_end),
      .sq_a1_split         (sq_a1_split),
      .sq_a1_line2         (sq_a1_line2),
      .sq_a1_end2          (sq_a1_end2),
      .sq_addr_ready       (sq_addr_ready),
      .sq_data_ready       (sq_data_ready),
      .sq_head0_op         (sq_head0_op),
      .sq_head0_rob        (sq_head0_rob),
      .sq_head0_line       (sq_head0_line),
      .sq_head0_start      (sq_head0_start),
      .sq_head0_data       (sq_head0_data),
      .cpl0_valid          (cpl0_valid),
      .cpl0_rob            (cpl0_rob),
      .cpl0_exc            (cpl0_exc),
      .cpl0_cause          (cpl0_cause),
      .cpl0_data           (cpl0_data),
      .cpl1_valid          (cpl1_valid),
      .cpl1_rob            (cpl1_rob),
      .cpl1_exc            (cpl1_exc),
      .cpl1_cause          (cpl1_cause),
      .cpl1_data           (cpl1_data),
      .sq_at_ready         (sq_at_ready),
      .at_cpl_valid        (at_cpl_valid),
      .at_cpl_exc          (at_cpl_exc),
      .at_cpl_cause        (at_cpl_cause),
      .at_cpl_data         (at_cpl_data),
      .sq_window_kind      (sq_window_kind),
      .sq_window_line      (sq_window_line),
      .sq_window_start     (sq_window_start),
      .sq_window_end       (sq_window_end),
      .sq_window_split     (sq_window_split),
      .sq_window_data      (sq_window_data),
      .sq_window_line2     (sq_window_line2),
      .sq_window_end2      (sq_window_end2)
  );

  // position a is older than position b
  function precedes;
    input [ROB_POS_W-1:0] a;
    input [ROB_POS_W-1:0] b;
    begin
      if (a[ROB_IDX_W] == b[ROB_IDX_W]) precedes = a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0];
      else precedes = a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0];
    end
  endfunction

  // distance from the first to the last byte of an access
  function [3:0] span;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: span = 4'd0;
        SIZE_HALF: span = 4'd1;
        SIZE_WORD: span = 4'd3;
        default:   span = 4'd7;
      endcase
    end
  endfunction

  // address bits that natural alignment needs to be zero
  function unaligned;
    input [SIZE_W-1:0] size;
    input [DW_OFF_W-1:0] offset;
    begin
      case (size)
        SIZE_BYTE: unaligned = 1'b0;
        SIZE_HALF: unaligned = offset[0];
        SIZE_WORD: unaligned = offset[1] | offset[0];
        default:   unaligned = offset != 3'd0;
      endcase
    end
  endfunction

  // ops held by the queue, from the allocation ports
  reg [SQ_ENTRIES-1:0] live;
  reg [SQ_ENTRIES-1:0] addressed;
  reg [SQ_ENTRIES*ROB_POS_W-1:0] op_rob;
  reg [SQ_ENTRIES*KIND_W-1:0] op_kind;
  reg [SQ_ENTRIES*SIZE_W-1:0] op_size;

  wire [SQ_ENTRIES-1:0] placed0 = alloc_sq_we0 ? {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << alloc_sq_idx0 :
      {SQ_ENTRIES{1'b0}};
  wire [SQ_ENTRIES-1:0] placed1 = alloc_sq_we1 ? {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << alloc_sq_idx1 :
      {SQ_ENTRIES{1'b0}};
  wire [SQ_ENTRIES-1:0] placed = placed0 | placed1;
  wire [KIND_W-1:0] kind0 = alloc_sq_op0[OP_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] kind1 = alloc_sq_op1[OP_KIND_LSB+:KIND_W];

  wire [SQ_ENTRIES-1:0] killed;

  // the address transfer and its op
  wire transfer = sa_valid && sa_ready;
  wire [SQ_ENTRIES-1:0] target = transfer ? {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << sa_idx :
      {SQ_ENTRIES{1'b0}};
  wire [ROB_POS_W-1:0] target_rob = op_rob[sa_idx*ROB_POS_W+:ROB_POS_W];
  wire [KIND_W-1:0] target_kind = op_kind[sa_idx*KIND_W+:KIND_W];
  wire [SIZE_W-1:0] target_size = op_size[sa_idx*SIZE_W+:SIZE_W];
  wire target_atomic = target_kind == KIND_LR || target_kind == KIND_SC || target_kind == KIND_AMO;
  wire target_writes = target_kind == KIND_STORE || target_kind == KIND_SC ||
      target_kind == KIND_AMO;
  wire target_misaligned = target_atomic && unaligned(target_size, sa_addr[DW_OFF_W-1:0]);

  always @(posedge clk) begin
    if (init) begin
      live <= {SQ_ENTRIES{1'b0}};
      addressed <= {SQ_ENTRIES{1'b0}};
    end else begin
      live <= (live & ~killed & ~alloc_sq_commit) | placed;
      addressed <= (addressed & ~placed) | (target & live);
    end
  end

  genvar e;

  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_op
      assign killed[e] = fl_valid && live[e] && !precedes(op_rob[e*ROB_POS_W+:ROB_POS_W], fl_rob);

      always @(posedge clk) begin
        if (placed0[e]) begin
          op_rob[e*ROB_POS_W+:ROB_POS_W] <= alloc_sq_rob0;
          op_kind[e*KIND_W+:KIND_W] <= kind0;
          op_size[e*SIZE_W+:SIZE_W] <= alloc_sq_op0[OP_SIZE_LSB+:SIZE_W];
        end
        if (placed1[e]) begin
          op_rob[e*ROB_POS_W+:ROB_POS_W] <= alloc_sq_rob1;
          op_kind[e*KIND_W+:KIND_W] <= kind1;
          op_size[e*SIZE_W+:SIZE_W] <= alloc_sq_op1[OP_SIZE_LSB+:SIZE_W];
        end
      end
    end
  endgenerate

  // port rules
  always @(*) begin
    if (!init) begin
      if (alloc_sq_we1) assume (alloc_sq_we0 && alloc_sq_idx1 != alloc_sq_idx0);
      assume (!(fl_valid && placed != {SQ_ENTRIES{1'b0}}));
      assume ((placed & live) == {SQ_ENTRIES{1'b0}});
      if (alloc_sq_we0) assume (kind0 >= KIND_STORE && kind0 <= KIND_FENCE_TSO);
      if (alloc_sq_we1) assume (kind1 >= KIND_STORE && kind1 <= KIND_FENCE_TSO);
      assume ((alloc_sq_commit & ~(live & ~killed)) == {SQ_ENTRIES{1'b0}});
      if (transfer) begin
        assume (live[sa_idx] && !addressed[sa_idx]);
        assume (target_atomic || target_kind == KIND_STORE);
      end
    end
  end

  // the op's line, byte range and second half, from its address and size
  wire [PA_W-1:0] last_byte = sa_addr + {{(PA_W - 4) {1'b0}}, span(target_size)};
  wire crosses_line = last_byte[PA_W-1:LINE_OFF_W] != sa_addr[PA_W-1:LINE_OFF_W];
  wire crosses_page = last_byte[PA_W-1:PAGE_OFF_W] != sa_addr[PA_W-1:PAGE_OFF_W];
  wire [LINE_W-1:0] first_line = sa_addr[PA_W-1:LINE_OFF_W];
  wire [LINE_OFF_W-1:0] first_start = sa_addr[LINE_OFF_W-1:0];
  wire [LINE_OFF_W-1:0] first_end = crosses_line ? {LINE_OFF_W{1'b1}} : last_byte[LINE_OFF_W-1:0];
  wire [LINE_W-1:0] second_line = crosses_page ?
      {sa_ppn2, last_byte[PAGE_OFF_W-1:LINE_OFF_W]} : last_byte[PA_W-1:LINE_OFF_W];
  wire [LINE_OFF_W-1:0] second_end = last_byte[LINE_OFF_W-1:0];

  // a0 outcome
  wire survives = live[sa_idx] && !killed[sa_idx];
  wire enters = transfer && survives && target_writes && !sa_fault && !target_misaligned;
  wire dropped = transfer && live[sa_idx] && killed[sa_idx];

  // a1 expected from the transfer of the cycle before
  reg due;
  reg drop_due;
  reg [SQ_IDX_W-1:0] due_idx;
  reg [ROB_POS_W-1:0] due_rob;
  reg [LINE_W-1:0] due_line;
  reg [LINE_OFF_W-1:0] due_start;
  reg [LINE_OFF_W-1:0] due_end;
  reg due_split;
  reg due_page;
  reg [LINE_W-1:0] due_line2;
  reg [LINE_OFF_W-1:0] due_end2;
  reg [KIND_W-1:0] due_kind;
  reg fault_due;
  reg lr_due;
  reg misaligned_due;
  reg flush_beside;
  reg due_last;

  always @(posedge clk) begin
    due <= !init && enters;
    drop_due <= !init && dropped;
    fault_due <= !init && transfer && survives && sa_fault;
    lr_due <= !init && transfer && survives && target_kind == KIND_LR;
    misaligned_due <= !init && transfer && survives && !sa_fault && target_misaligned;
    flush_beside <= !init && enters && fl_valid;
    due_last <= due;
    due_idx <= sa_idx;
    due_rob <= target_rob;
    due_line <= first_line;
    due_start <= first_start;
    due_end <= first_end;
    due_split <= crosses_line;
    due_page <= crosses_page;
    due_line2 <= second_line;
    due_end2 <= second_end;
    due_kind <= target_kind;
  end

  // the queue's entries against the ops above
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_entry
      always @(*) begin
        if (!init && live[e]) begin
          assert (dut.sq_rob[e*ROB_POS_W+:ROB_POS_W] == op_rob[e*ROB_POS_W+:ROB_POS_W]);
          assert (dut.sq_op[e*OP_W+OP_KIND_LSB+:KIND_W] == op_kind[e*KIND_W+:KIND_W]);
          assert (dut.sq_op[e*OP_W+OP_SIZE_LSB+:SIZE_W] == op_size[e*SIZE_W+:SIZE_W]);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init) begin
      assert (dut.sq_valid == live);

      // a transfer of a surviving store, sc or amo in n is in a1 in n+1
      if (due) begin
        assert (sq_a1_valid && sq_a1_idx == due_idx && sq_a1_rob == due_rob);
        assert (sq_a1_line == due_line && sq_a1_start == due_start && sq_a1_end == due_end);
        assert (sq_a1_split == due_split);
        if (due_split) assert (sq_a1_line2 == due_line2 && sq_a1_end2 == due_end2);
      end

      // and nothing else is
      if (sq_a1_valid) assert (due);

      // an op killed in the cycle of its transfer never reaches a1
      if (drop_due) assert (!sq_a1_valid);
    end
  end

  // cases the properties must meet
  always @(*) begin
    if (!init) begin
      cover (due && due_kind == KIND_STORE && !due_split);
      cover (due && due_split && !due_page);
      cover (due && due_split && due_page);
      cover (due && due_kind == KIND_SC);
      cover (due && due_kind == KIND_AMO);
      cover (drop_due);
      cover (flush_beside);
      cover (fault_due);
      cover (lr_due);
      cover (misaligned_due);
      cover (due && fl_valid && !precedes(sq_a1_rob, fl_rob));
      cover (due && due_last);
    end
  end

endmodule
