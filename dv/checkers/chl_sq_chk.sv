module chl_sq_chk (
    clk,
    rst_n,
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
    sa_ready,
    sa_idx,
    sa_addr,
    sa_ppn2,
    sa_fault,
    sa_cause,
    sd_valid,
    sd_ready,
    sd_idx,
    sd_data,
    sq_sd_fire,
    fl_valid,
    fl_rob,
    sq_kill,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    lp0_s1_mask,
    lp0_s1_mask_lo,
    sq_lp0_s1_hit,
    sq_lp0_s1_hit_oh,
    sq_lp0_s1_unknown,
    lp0_s2_sq_sel,
    sq_lp0_s2_rob,
    sq_lp0_s2_kind,
    sq_lp0_s2_start,
    sq_lp0_s2_end,
    sq_lp0_s2_split,
    sq_lp0_s2_data,
    sq_lp0_s2_data_ready,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    lp1_s1_mask,
    lp1_s1_mask_lo,
    sq_lp1_s1_hit,
    sq_lp1_s1_hit_oh,
    sq_lp1_s1_unknown,
    lp1_s2_sq_sel,
    sq_lp1_s2_rob,
    sq_lp1_s2_kind,
    sq_lp1_s2_start,
    sq_lp1_s2_end,
    sq_lp1_s2_split,
    sq_lp1_s2_data,
    sq_lp1_s2_data_ready,
    sq_a1_valid,
    sq_a1_idx,
    sq_a1_rob,
    sq_a1_line,
    sq_a1_start,
    sq_a1_end,
    sq_a1_split,
    sq_a1_line2,
    sq_a1_end2,
    sq_addr_ready,
    sq_data_ready,
    sq_head0_op,
    sq_head0_rob,
    sq_head0_line,
    sq_head0_start,
    sq_head0_data,
    cpl0_valid,
    cpl0_rob,
    cpl0_exc,
    cpl0_cause,
    cpl0_data,
    cpl1_valid,
    cpl1_rob,
    cpl1_exc,
    cpl1_cause,
    cpl1_data,
    sq_valid,
    sq_from_head,
    sq_at_ready,
    at_cpl_valid,
    at_cpl_exc,
    at_cpl_cause,
    at_cpl_data,
    sq_window_kind,
    sq_window_line,
    sq_window_start,
    sq_window_end,
    sq_window_split,
    sq_window_data,
    sq_window_line2,
    sq_window_end2
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input clk;
  input rst_n;

  // allocation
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

  // store address and data
  input sa_valid;
  input sa_ready;
  input [SQ_IDX_W-1:0] sa_idx;
  input [PA_W-1:0] sa_addr;
  input [PPN_W-1:0] sa_ppn2;
  input sa_fault;
  input [CAUSE_W-1:0] sa_cause;
  input sd_valid;
  input sd_ready;
  input [SQ_IDX_W-1:0] sd_idx;
  input [DATA_W-1:0] sd_data;
  input sq_sd_fire;

  // flush
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input [SQ_ENTRIES-1:0] sq_kill;

  // load pipe 0 search and read
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input [SQ_ENTRIES-1:0] lp0_s1_mask;
  input [SQ_ENTRIES-1:0] lp0_s1_mask_lo;
  input sq_lp0_s1_hit;
  input [SQ_ENTRIES-1:0] sq_lp0_s1_hit_oh;
  input sq_lp0_s1_unknown;
  input [SQ_ENTRIES-1:0] lp0_s2_sq_sel;
  input [ROB_POS_W-1:0] sq_lp0_s2_rob;
  input [KIND_W-1:0] sq_lp0_s2_kind;
  input [LINE_OFF_W-1:0] sq_lp0_s2_start;
  input [LINE_OFF_W-1:0] sq_lp0_s2_end;
  input sq_lp0_s2_split;
  input [DATA_W-1:0] sq_lp0_s2_data;
  input sq_lp0_s2_data_ready;

  // load pipe 1 search and read
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input [SQ_ENTRIES-1:0] lp1_s1_mask;
  input [SQ_ENTRIES-1:0] lp1_s1_mask_lo;
  input sq_lp1_s1_hit;
  input [SQ_ENTRIES-1:0] sq_lp1_s1_hit_oh;
  input sq_lp1_s1_unknown;
  input [SQ_ENTRIES-1:0] lp1_s2_sq_sel;
  input [ROB_POS_W-1:0] sq_lp1_s2_rob;
  input [KIND_W-1:0] sq_lp1_s2_kind;
  input [LINE_OFF_W-1:0] sq_lp1_s2_start;
  input [LINE_OFF_W-1:0] sq_lp1_s2_end;
  input sq_lp1_s2_split;
  input [DATA_W-1:0] sq_lp1_s2_data;
  input sq_lp1_s2_data_ready;

  // store address pipe a1
  input sq_a1_valid;
  input [SQ_IDX_W-1:0] sq_a1_idx;
  input [ROB_POS_W-1:0] sq_a1_rob;
  input [LINE_W-1:0] sq_a1_line;
  input [LINE_OFF_W-1:0] sq_a1_start;
  input [LINE_OFF_W-1:0] sq_a1_end;
  input sq_a1_split;
  input [LINE_W-1:0] sq_a1_line2;
  input [LINE_OFF_W-1:0] sq_a1_end2;

  // entry state
  input [SQ_ENTRIES-1:0] sq_addr_ready;
  input [SQ_ENTRIES-1:0] sq_data_ready;

  // head entry
  input [OP_W-1:0] sq_head0_op;
  input [ROB_POS_W-1:0] sq_head0_rob;
  input [LINE_W-1:0] sq_head0_line;
  input [LINE_OFF_W-1:0] sq_head0_start;
  input [DATA_W-1:0] sq_head0_data;

  // completion 0
  input cpl0_valid;
  input [ROB_POS_W-1:0] cpl0_rob;
  input cpl0_exc;
  input [CAUSE_W-1:0] cpl0_cause;
  input [DATA_W-1:0] cpl0_data;

  // completion 1
  input cpl1_valid;
  input [ROB_POS_W-1:0] cpl1_rob;
  input cpl1_exc;
  input [CAUSE_W-1:0] cpl1_cause;
  input [DATA_W-1:0] cpl1_data;

  // entry valid bits of the queue
  input [SQ_ENTRIES-1:0] sq_valid;
  input [SQ_ENTRIES-1:0] sq_from_head;

  // atomics and fences at the head
  input sq_at_ready;
  input at_cpl_valid;
  input at_cpl_exc;
  input [CAUSE_W-1:0] at_cpl_cause;
  input [DATA_W-1:0] at_cpl_data;

  // head window
  input [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  input [SQ_WINDOW-1:0] sq_window_split;
  input [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  localparam [SQ_ENTRIES-1:0] ENTRY_ZERO = 1;
  localparam [LINE_OFF_W:0] OFFSET_ONE = 1;
  localparam int LINE_LAST_BYTE = (1 << LINE_OFF_W) - 1;
  localparam int PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  // queue model built from the ports
  logic [SQ_ENTRIES-1:0] shadow_valid;
  logic [SQ_ENTRIES-1:0] shadow_fence;
  logic [SQ_ENTRIES-1:0] shadow_wants_data;
  logic [SQ_ENTRIES-1:0] shadow_has_addr;
  logic [SQ_ENTRIES-1:0] shadow_has_data;
  logic [SQ_ENTRIES-1:0] shadow_exc;
  logic [SQ_ENTRIES-1:0] shadow_completed;
  logic [SQ_ENTRIES-1:0] shadow_committed_last;
  logic [SQ_ENTRIES-1:0] killed_last;
  logic [ROB_POS_W-1:0] shadow_rob[SQ_ENTRIES];
  logic [SIZE_W-1:0] shadow_size[SQ_ENTRIES];
  logic [CAUSE_W-1:0] shadow_cause[SQ_ENTRIES];
  logic [KIND_W-1:0] shadow_kind[SQ_ENTRIES];
  logic [SQ_ENTRIES-1:0] shadow_split;
  logic [LINE_W-1:0] shadow_line[SQ_ENTRIES];
  logic [LINE_OFF_W-1:0] shadow_start[SQ_ENTRIES];
  logic [LINE_OFF_W-1:0] shadow_end[SQ_ENTRIES];
  logic [LINE_W-1:0] shadow_line2[SQ_ENTRIES];
  logic [LINE_OFF_W-1:0] shadow_end2[SQ_ENTRIES];
  logic [DATA_W-1:0] shadow_data[SQ_ENTRIES];
  longint unsigned cycle;
  longint unsigned addr_cycle[SQ_ENTRIES];
  longint unsigned data_cycle[SQ_ENTRIES];

  logic sa_fire;
  logic sd_fire;
  logic [SQ_ENTRIES-1:0] alloc0_sel;
  logic [SQ_ENTRIES-1:0] alloc1_sel;
  logic [SQ_ENTRIES-1:0] alloc_sel;
  logic [SQ_ENTRIES-1:0] sa_write;
  logic [SQ_ENTRIES-1:0] sd_write;
  logic [SQ_ENTRIES-1:0] expected_kill;
  logic [SQ_ENTRIES-1:0] cpl0_entry;
  logic [SQ_ENTRIES-1:0] cpl1_entry;
  logic [SQ_ENTRIES-1:0] cpl_allowed;
  logic [CAUSE_W-1:0] cpl0_expected_cause;
  logic [CAUSE_W-1:0] cpl1_expected_cause;
  logic cpl_in_order;
  logic [LINE_OFF_W:0] sa_last;
  logic sa_atomic;
  logic sa_misaligned;
  logic sa_expected_exc;
  logic [CAUSE_W-1:0] sa_expected_cause;
  logic sa_cross;
  logic sa_expected_split;
  logic [LINE_OFF_W-1:0] sa_expected_end;
  logic [LINE_W-1:0] sa_expected_line2;
  logic [SQ_IDX_W-1:0] head0_idx;
  logic [SQ_ENTRIES-1:0] from_head_expected;

  // ops that complete only after executing at the head, and the result handed over for them
  logic [SQ_ENTRIES-1:0] shadow_executes;
  logic at_ready_expected;
  logic at_cpl_valid_last;
  logic at_cpl_exc_last;
  logic [CAUSE_W-1:0] at_cpl_cause_last;
  logic [DATA_W-1:0] at_cpl_data_last;
  logic [SQ_IDX_W-1:0] head0_idx_last;

  function automatic logic kind_fence(input logic [OP_W-1:0] op);
    return op[OP_KIND_LSB+:KIND_W] == KIND_FENCE || op[OP_KIND_LSB+:KIND_W] == KIND_FENCE_TSO;
  endfunction

  function automatic logic kind_atomic(input logic [KIND_W-1:0] kind);
    return kind == KIND_LR || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  // halves of shadow entry e against one load half
  function automatic logic first_half_overlaps(input int e, input logic [LINE_W-1:0] line,
                                               input logic [LINE_OFF_W-1:0] first,
                                               input logic [LINE_OFF_W-1:0] last);
    return shadow_line[e] == line && shadow_start[e] <= last && first <= shadow_end[e];
  endfunction

  function automatic logic second_half_overlaps(input int e, input logic [LINE_W-1:0] line,
                                                input logic [LINE_OFF_W-1:0] first,
                                                input logic [LINE_OFF_W-1:0] last);
    return shadow_split[e] && shadow_line2[e] == line && first <= shadow_end2[e];
  endfunction

  function automatic logic kind_wants_data(input logic [OP_W-1:0] op);
    logic [KIND_W-1:0] kind;
    kind = op[OP_KIND_LSB+:KIND_W];
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  // transfers of this cycle
  always_comb begin
    sa_fire = sa_valid && sa_ready;
    sd_fire = sd_valid && sd_ready;
    alloc0_sel = alloc_sq_we0 ? ENTRY_ZERO << alloc_sq_idx0 : '0;
    alloc1_sel = alloc_sq_we1 ? ENTRY_ZERO << alloc_sq_idx1 : '0;
    alloc_sel = alloc0_sel | alloc1_sel;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      expected_kill[e] = fl_valid && shadow_valid[e] && !rob_older(shadow_rob[e], fl_rob);
    end
    sa_write = sa_fire ? (ENTRY_ZERO << sa_idx) & shadow_valid & ~expected_kill : '0;
    sd_write = sd_fire ? (ENTRY_ZERO << sd_idx) & shadow_valid & ~expected_kill : '0;
    sa_last = {1'b0, sa_addr[LINE_OFF_W-1:0]} + (OFFSET_ONE << shadow_size[sa_idx]) - OFFSET_ONE;
    sa_atomic = kind_atomic(shadow_kind[sa_idx]);
    sa_misaligned = sa_atomic && (int'(sa_addr[DW_OFF_W-1:0]) % (1 << shadow_size[sa_idx])) != 0;
    sa_expected_exc = sa_fault || sa_misaligned;
    if (sa_fault) sa_expected_cause = sa_cause;
    else if (shadow_kind[sa_idx] == KIND_LR) sa_expected_cause = CAUSE_LOAD_MISALIGNED;
    else sa_expected_cause = CAUSE_STORE_MISALIGNED;
    sa_cross = sa_last[LINE_OFF_W];
    sa_expected_split = sa_cross && !sa_expected_exc;
    sa_expected_end = sa_cross ? LINE_OFF_W'(LINE_LAST_BYTE) : sa_last[LINE_OFF_W-1:0];
    if (&sa_addr[PAGE_OFF_W-1:LINE_OFF_W]) sa_expected_line2 = {sa_ppn2, PAGE_LINE_W'(0)};
    else sa_expected_line2 = sa_addr[PA_W-1:LINE_OFF_W] + 1'b1;
    head0_idx = alloc_sq_head[SQ_IDX_W-1:0];
    for (int e = 0; e < SQ_ENTRIES; e++) from_head_expected[e] = e >= int'(head0_idx);
  end

  // completions of this cycle
  always_comb begin
    cpl0_expected_cause = '0;
    cpl1_expected_cause = '0;
    cpl_in_order = rob_older(cpl0_rob, cpl1_rob);
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      shadow_executes[e] = shadow_valid[e] && shadow_kind[e] != KIND_STORE && !shadow_exc[e];
      cpl0_entry[e] = shadow_valid[e] && shadow_rob[e] == cpl0_rob;
      cpl1_entry[e] = shadow_valid[e] && shadow_rob[e] == cpl1_rob;
      if (shadow_executes[e]) cpl_allowed[e] = at_cpl_valid_last && e == int'(head0_idx_last);
      else
        cpl_allowed[e] = shadow_has_addr[e] && cycle >= addr_cycle[e] + 3 &&
            (shadow_exc[e] || (shadow_has_data[e] && cycle >= data_cycle[e] + 2));
      if (cpl0_entry[e]) cpl0_expected_cause = shadow_cause[e];
      if (cpl1_entry[e]) cpl1_expected_cause = shadow_cause[e];
    end
    at_ready_expected = shadow_executes[head0_idx] && !shadow_completed[head0_idx] &&
        !(cpl0_valid && cpl0_entry[head0_idx]) &&
        (shadow_fence[head0_idx] || shadow_has_addr[head0_idx]) &&
        (!shadow_wants_data[head0_idx] || shadow_has_data[head0_idx]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) at_cpl_valid_last <= 1'b0;
    else at_cpl_valid_last <= at_cpl_valid;
  end

  always_ff @(posedge clk) begin
    at_cpl_exc_last <= at_cpl_exc;
    at_cpl_cause_last <= at_cpl_cause;
    at_cpl_data_last <= at_cpl_data;
    head0_idx_last <= head0_idx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      shadow_valid <= '0;
      shadow_fence <= '0;
      shadow_wants_data <= '0;
      shadow_has_addr <= '0;
      shadow_has_data <= '0;
      shadow_exc <= '0;
      shadow_completed <= '0;
      shadow_committed_last <= '0;
      killed_last <= '0;
    end else begin
      cycle <= cycle + 1;
      shadow_committed_last <= alloc_sq_commit;
      killed_last <= sq_kill;
      shadow_valid <= (shadow_valid & ~expected_kill & ~alloc_sq_commit) | alloc_sel;
      shadow_has_addr <= (shadow_has_addr & ~alloc_sel) | sa_write;
      shadow_has_data <= (shadow_has_data & ~alloc_sel) | sd_write;
      shadow_exc <= (shadow_exc & ~alloc_sel) | (sa_expected_exc ? sa_write : '0);
      shadow_completed <= (shadow_completed & ~alloc_sel) | (cpl0_valid ? cpl0_entry : '0) |
          (cpl1_valid ? cpl1_entry : '0);
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (alloc0_sel[e]) begin
          shadow_rob[e] <= alloc_sq_rob0;
          shadow_size[e] <= alloc_sq_op0[OP_SIZE_LSB+:SIZE_W];
          shadow_kind[e] <= alloc_sq_op0[OP_KIND_LSB+:KIND_W];
          shadow_fence[e] <= kind_fence(alloc_sq_op0);
          shadow_wants_data[e] <= kind_wants_data(alloc_sq_op0);
        end
        if (alloc1_sel[e]) begin
          shadow_rob[e] <= alloc_sq_rob1;
          shadow_size[e] <= alloc_sq_op1[OP_SIZE_LSB+:SIZE_W];
          shadow_kind[e] <= alloc_sq_op1[OP_KIND_LSB+:KIND_W];
          shadow_fence[e] <= kind_fence(alloc_sq_op1);
          shadow_wants_data[e] <= kind_wants_data(alloc_sq_op1);
        end
        if (sa_write[e]) begin
          addr_cycle[e]   <= cycle;
          shadow_cause[e] <= sa_expected_cause;
          shadow_split[e] <= sa_expected_split;
          shadow_line[e]  <= sa_addr[PA_W-1:LINE_OFF_W];
          shadow_start[e] <= sa_addr[LINE_OFF_W-1:0];
          shadow_end[e]   <= sa_expected_end;
          shadow_line2[e] <= sa_expected_line2;
          shadow_end2[e]  <= sa_last[LINE_OFF_W-1:0];
        end
        if (sd_write[e]) begin
          data_cycle[e]  <= cycle;
          shadow_data[e] <= sd_data;
        end
      end
    end
  end

  // a1 registers expected from the address transfer of the previous cycle
  logic a1_expected_valid;
  logic [SQ_IDX_W-1:0] a1_expected_idx;
  logic [ROB_POS_W-1:0] a1_expected_rob;
  logic [LINE_W-1:0] a1_expected_line;
  logic [LINE_OFF_W-1:0] a1_expected_start;
  logic [LINE_OFF_W-1:0] a1_expected_end;
  logic a1_expected_split;
  logic [LINE_W-1:0] a1_expected_line2;
  logic [LINE_OFF_W-1:0] a1_expected_end2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_expected_valid <= 1'b0;
    end else begin
      a1_expected_valid <= sa_write != '0 && !sa_expected_exc && shadow_kind[sa_idx] != KIND_LR;
      if (sa_fire) begin
        a1_expected_idx   <= sa_idx;
        a1_expected_rob   <= shadow_rob[sa_idx];
        a1_expected_line  <= sa_addr[PA_W-1:LINE_OFF_W];
        a1_expected_start <= sa_addr[LINE_OFF_W-1:0];
        a1_expected_end   <= sa_expected_end;
        a1_expected_split <= sa_expected_split;
        a1_expected_line2 <= sa_expected_line2;
        a1_expected_end2  <= sa_last[LINE_OFF_W-1:0];
      end
    end
  end

  // search results expected from the shadow, the youngest match by rob position
  logic [SQ_ENTRIES-1:0] lp0_expected_match;
  logic [SQ_ENTRIES-1:0] lp0_first_half;
  logic [SQ_ENTRIES-1:0] lp0_second_half;
  logic [SQ_ENTRIES-1:0] lp0_expected_oh;
  logic lp0_expected_unknown;
  logic [SQ_ENTRIES-1:0] lp1_expected_match;
  logic [SQ_ENTRIES-1:0] lp1_first_half;
  logic [SQ_ENTRIES-1:0] lp1_second_half;
  logic [SQ_ENTRIES-1:0] lp1_expected_oh;
  logic lp1_expected_unknown;
  logic [SQ_ENTRIES-1:0] shadow_range;
  logic [SQ_ENTRIES-1:0] shadow_searched;

  always_comb begin
    int lp0_best;
    int lp1_best;
    shadow_range = shadow_has_addr & ~shadow_exc;
    for (int e = 0; e < SQ_ENTRIES; e++)
      shadow_searched[e] = shadow_range[e] && shadow_kind[e] != KIND_LR;
    lp0_best = -1;
    lp1_best = -1;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      lp0_first_half[e] = first_half_overlaps(e, lp0_s1_line, lp0_s1_start, lp0_s1_end);
      lp0_second_half[e] = second_half_overlaps(e, lp0_s1_line, lp0_s1_start, lp0_s1_end);
      lp0_expected_match[e] = lp0_s1_search && lp0_s1_mask[e] && shadow_searched[e] &&
          (lp0_first_half[e] || lp0_second_half[e]);
      if (lp0_expected_match[e] && (lp0_best < 0 || rob_older(shadow_rob[lp0_best], shadow_rob[e])))
        lp0_best = e;
      lp1_first_half[e] = first_half_overlaps(e, lp1_s1_line, lp1_s1_start, lp1_s1_end);
      lp1_second_half[e] = second_half_overlaps(e, lp1_s1_line, lp1_s1_start, lp1_s1_end);
      lp1_expected_match[e] = lp1_s1_search && lp1_s1_mask[e] && shadow_searched[e] &&
          (lp1_first_half[e] || lp1_second_half[e]);
      if (lp1_expected_match[e] && (lp1_best < 0 || rob_older(shadow_rob[lp1_best], shadow_rob[e])))
        lp1_best = e;
    end
    lp0_expected_oh = lp0_best < 0 ? '0 : ENTRY_ZERO << lp0_best;
    lp1_expected_oh = lp1_best < 0 ? '0 : ENTRY_ZERO << lp1_best;
    lp0_expected_unknown = lp0_s1_search && (lp0_s1_mask & ~(shadow_has_addr | shadow_fence)) != '0;
    lp1_expected_unknown = lp1_s1_search && (lp1_s1_mask & ~(shadow_has_addr | shadow_fence)) != '0;
  end

  // entries read in s2
  logic [SQ_IDX_W-1:0] lp0_s2_idx;
  logic [SQ_IDX_W-1:0] lp1_s2_idx;
  logic lp0_s2_single;
  logic lp1_s2_single;
  always_comb begin
    lp0_s2_single = $onehot(lp0_s2_sq_sel);
    lp1_s2_single = $onehot(lp1_s2_sq_sel);
    lp0_s2_idx = '0;
    lp1_s2_idx = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (lp0_s2_sq_sel[e]) lp0_s2_idx = SQ_IDX_W'(e);
      if (lp1_s2_sq_sel[e]) lp1_s2_idx = SQ_IDX_W'(e);
    end
  end

  // head window, registered from the entries at the head of the previous cycle
  logic [SQ_WINDOW-1:0] window_known;
  logic [SQ_WINDOW-1:0] window_ranged;
  logic [SQ_WINDOW-1:0] window_filled;
  logic [KIND_W-1:0] window_kind[SQ_WINDOW];
  logic [LINE_W-1:0] window_line[SQ_WINDOW];
  logic [LINE_OFF_W-1:0] window_start[SQ_WINDOW];
  logic [LINE_OFF_W-1:0] window_end[SQ_WINDOW];
  logic window_split[SQ_WINDOW];
  logic [LINE_W-1:0] window_line2[SQ_WINDOW];
  logic [LINE_OFF_W-1:0] window_end2[SQ_WINDOW];
  logic [DATA_W-1:0] window_data[SQ_WINDOW];
  logic [SQ_WINDOW-1:0] window_wrong;
  int window_entry[SQ_WINDOW];

  always_comb begin
    for (int w = 0; w < SQ_WINDOW; w++) window_entry[w] = (int'(head0_idx) + w) % SQ_ENTRIES;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_known  <= '0;
      window_ranged <= '0;
      window_filled <= '0;
    end else begin
      for (int w = 0; w < SQ_WINDOW; w++) begin
        window_known[w]  <= shadow_valid[window_entry[w]];
        window_ranged[w] <= shadow_valid[window_entry[w]] && shadow_range[window_entry[w]];
        window_filled[w] <= shadow_valid[window_entry[w]] && !expected_kill[window_entry[w]] &&
            shadow_has_data[window_entry[w]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < SQ_WINDOW; w++) begin
      window_kind[w]  <= shadow_kind[window_entry[w]];
      window_line[w]  <= shadow_line[window_entry[w]];
      window_start[w] <= shadow_start[window_entry[w]];
      window_end[w]   <= shadow_end[window_entry[w]];
      window_split[w] <= shadow_split[window_entry[w]];
      window_line2[w] <= shadow_line2[window_entry[w]];
      window_end2[w]  <= shadow_end2[window_entry[w]];
      window_data[w]  <= shadow_data[window_entry[w]];
    end
  end

  always_comb begin
    for (int w = 0; w < SQ_WINDOW; w++) begin
      window_wrong[w] = (window_known[w] && sq_window_kind[w*KIND_W+:KIND_W] != window_kind[w]) ||
          (window_ranged[w] && (sq_window_line[w*LINE_W+:LINE_W] != window_line[w] ||
          sq_window_start[w*LINE_OFF_W+:LINE_OFF_W] != window_start[w] ||
          sq_window_end[w*LINE_OFF_W+:LINE_OFF_W] != window_end[w] ||
          sq_window_split[w] != window_split[w] || (window_split[w] &&
          (sq_window_line2[w*LINE_W+:LINE_W] != window_line2[w] ||
          sq_window_end2[w*LINE_OFF_W+:LINE_OFF_W] != window_end2[w])))) ||
          (window_filled[w] && sq_window_data[w*DATA_W+:DATA_W] != window_data[w]);
    end
  end

  // store address and data ports
  sa_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> sa_ready !== 1'b1 && sd_ready !== 1'b1)
  else $error("sa_ready or sd_ready high in reset");

  ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> sa_ready && sd_ready)
  else $error("sa_ready or sd_ready low after reset");

  sd_fire_output :
  assert property (@(posedge clk) disable iff (!rst_n) sq_sd_fire == sd_fire)
  else $error("sq_sd_fire is not sd_valid & sd_ready");

  sd_to_waiting_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_fire |-> shadow_valid[sd_idx] && shadow_wants_data[sd_idx] && !shadow_has_data[sd_idx])
  else $error("store data for sq entry %0d, which does not expect data", sd_idx);

  sa_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_fire |-> shadow_valid[sa_idx] && !shadow_fence[sa_idx] && !shadow_has_addr[sa_idx])
  else $error("store address for sq entry %0d, which does not expect one", sa_idx);

  // allocation and commit
  alloc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_we1 |-> alloc_sq_we0 && alloc_sq_idx1 != alloc_sq_idx0)
  else $error("sq allocation slot 1 without slot 0");

  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_sel & (shadow_valid | shadow_committed_last)) == '0)
  else $error("sq allocation of a busy entry or one committed in the previous cycle");

  alloc_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> alloc_sel == '0)
  else $error("sq allocation in a flush cycle");

  commit_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_sq_commit & ~(shadow_valid & (shadow_completed | (cpl0_valid ? cpl0_entry : '0) |
      (cpl1_valid ? cpl1_entry : '0)))) == '0)
  else $error("sq commit of an entry that is not valid or has not completed");

  commit_no_exception :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_sq_commit & shadow_exc) == '0)
  else $error("sq commit of an entry that completed with an exception");

  commit_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_sq_commit & expected_kill) == '0)
  else $error("flush kills an sq entry that commits in the same cycle");

  // entry state
  valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sq_valid == shadow_valid)
  else $error("sq valid bits %h, expected %h", sq_valid, shadow_valid);

  addr_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((sq_addr_ready ^ (shadow_has_addr | shadow_fence)) & shadow_valid) == '0)
  else $error("sq_addr_ready does not follow the address transfers");

  data_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((sq_data_ready ^ shadow_has_data) & shadow_valid) == '0)
  else $error("sq_data_ready does not follow the data transfers");

  // flush
  kill_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sq_kill == expected_kill)
  else $error("sq_kill %h, expected %h", sq_kill, expected_kill);

  killed_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (sq_valid & killed_last) == '0)
  else $error("killed sq entries %h still valid", sq_valid & killed_last);

  // the completion pick orders the entries from this mask
  from_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sq_from_head == from_head_expected)
  else $error("sq head mask %h, expected %h for head %0d", sq_from_head, from_head_expected,
              head0_idx);

  // The head mask is updated from the commit vector alone, so the commits must be the oldest
  // entries and the head must advance by their number.
  logic [SQ_ENTRIES-1:0] commit_one_expected;
  logic [SQ_ENTRIES-1:0] commit_two_expected;
  assign commit_one_expected = SQ_ENTRIES'(1) << head0_idx;
  assign commit_two_expected = commit_one_expected |
      ((head0_idx == SQ_IDX_W'(SQ_ENTRIES - 1)) ? SQ_ENTRIES'(1) : commit_one_expected << 1);

  commit_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_commit == '0 || alloc_sq_commit == commit_one_expected ||
      alloc_sq_commit == commit_two_expected)
  else $error("sq commit vector %h is not the oldest entries from head %0d", alloc_sq_commit,
              head0_idx);

  head_follows_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> int'(alloc_sq_head) == (int'($past(alloc_sq_head)) + $countones($past(alloc_sq_commit)))
      % (2 * SQ_ENTRIES))
  else $error("sq head %0d did not advance by the commits", alloc_sq_head);

  // head read ports
  head0_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid[head0_idx] |-> sq_head0_rob == shadow_rob[head0_idx])
  else $error("sq_head0_rob %h is not the rob of entry %0d", sq_head0_rob, head0_idx);

  head0_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid[head0_idx] && shadow_range[head0_idx] |->
      sq_head0_line == shadow_line[head0_idx] && sq_head0_start == shadow_start[head0_idx])
  else $error("sq head 0 (entry %0d) differs from the entry's address", $sampled(head0_idx));

  // head window
  window_entries :
  assert property (@(posedge clk) disable iff (!rst_n) window_wrong == '0)
  else $error("sq head window slots %b differ from their entries", $sampled(window_wrong));

  // store address pipe a1
  a1_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> sq_a1_valid !== 1'b1)
  else $error("sq_a1_valid high in reset");

  a1_valid_follows_sa :
  assert property (@(posedge clk) disable iff (!rst_n) sq_a1_valid == a1_expected_valid)
  else $error("sq_a1_valid %b, expected %b", $sampled(sq_a1_valid), $sampled(a1_expected_valid));

  a1_first_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_a1_valid |-> sq_a1_idx == a1_expected_idx && sq_a1_rob == a1_expected_rob &&
      sq_a1_line == a1_expected_line && sq_a1_start == a1_expected_start &&
      sq_a1_end == a1_expected_end && sq_a1_split == a1_expected_split)
  else $error("sq_a1 for sq entry %0d differs from the address transfer", $sampled(sq_a1_idx));

  a1_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_a1_valid && sq_a1_split |-> sq_a1_line2 == a1_expected_line2 &&
      sq_a1_end2 == a1_expected_end2)
  else $error("sq_a1 second half of sq entry %0d is wrong", $sampled(sq_a1_idx));

  // load searches
  lp0_search_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_lp0_s1_hit == (lp0_expected_match != '0) && sq_lp0_s1_hit_oh == lp0_expected_oh &&
      sq_lp0_s1_unknown == lp0_expected_unknown)
  else
    $error(
        "pipe 0 sq search oh %h, expected %h", $sampled(sq_lp0_s1_hit_oh), $sampled(lp0_expected_oh)
    );

  lp1_search_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_lp1_s1_hit == (lp1_expected_match != '0) && sq_lp1_s1_hit_oh == lp1_expected_oh &&
      sq_lp1_s1_unknown == lp1_expected_unknown)
  else
    $error(
        "pipe 1 sq search oh %h, expected %h", $sampled(sq_lp1_s1_hit_oh), $sampled(lp1_expected_oh)
    );

  lp0_s2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp0_s2_single && shadow_range[lp0_s2_idx] |->
      sq_lp0_s2_split == shadow_split[lp0_s2_idx] && sq_lp0_s2_start == shadow_start[lp0_s2_idx] &&
      sq_lp0_s2_end == shadow_end[lp0_s2_idx])
  else $error("pipe 0 s2 read of sq entry %0d differs from its range", $sampled(lp0_s2_idx));

  lp1_s2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp1_s2_single && shadow_range[lp1_s2_idx] |->
      sq_lp1_s2_split == shadow_split[lp1_s2_idx] && sq_lp1_s2_start == shadow_start[lp1_s2_idx] &&
      sq_lp1_s2_end == shadow_end[lp1_s2_idx])
  else $error("pipe 1 s2 read of sq entry %0d differs from its range", $sampled(lp1_s2_idx));

  lp0_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sq_lp0_s1_hit_oh
  ) && sq_lp0_s1_hit == (sq_lp0_s1_hit_oh != '0))
  else $error("pipe 0 sq hit vector %h is not one-hot or disagrees with the hit", sq_lp0_s1_hit_oh);

  lp0_hit_older_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sq_lp0_s1_hit_oh & ~(lp0_s1_mask & sq_addr_ready)) == '0)
  else $error("pipe 0 sq hit outside mask & addr_ready");

  lp0_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lp0_s1_search |-> !sq_lp0_s1_hit && !sq_lp0_s1_unknown)
  else $error("pipe 0 sq search result without a search");

  lp1_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sq_lp1_s1_hit_oh
  ) && sq_lp1_s1_hit == (sq_lp1_s1_hit_oh != '0))
  else $error("pipe 1 sq hit vector %h is not one-hot or disagrees with the hit", sq_lp1_s1_hit_oh);

  lp1_hit_older_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sq_lp1_s1_hit_oh & ~(lp1_s1_mask & sq_addr_ready)) == '0)
  else $error("pipe 1 sq hit outside mask & addr_ready");

  lp1_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lp1_s1_search |-> !sq_lp1_s1_hit && !sq_lp1_s1_unknown)
  else $error("pipe 1 sq search result without a search");

  // completion
  cpl0_live :
  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid |-> $onehot(cpl0_entry))
  else $error("cpl0 rob %h names no live sq entry", cpl0_rob);

  cpl0_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl0_valid |-> (cpl0_entry & ~cpl_allowed) == '0)
  else $error("cpl0 rob %h before address + 2 or data + 1 cycles", cpl0_rob);

  cpl0_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl0_valid |-> (cpl0_entry & shadow_completed) == '0)
  else $error("cpl0 rob %h completes a second time", cpl0_rob);

  cpl0_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl0_valid && (cpl0_entry & shadow_executes) == '0 |->
      cpl0_exc == ((cpl0_entry & shadow_exc) != '0) &&
      (!cpl0_exc || cpl0_cause == cpl0_expected_cause) && cpl0_data == '0)
  else $error("cpl0 rob %h exc %b cause %0d data %h", cpl0_rob, cpl0_exc, cpl0_cause, cpl0_data);

  cpl0_executed_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl0_valid && (cpl0_entry & shadow_executes) != '0 |->
      cpl0_exc == at_cpl_exc_last && (!cpl0_exc || cpl0_cause == at_cpl_cause_last) &&
      cpl0_data == at_cpl_data_last)
  else $error("cpl0 rob %h exc %b cause %0d data %h differs from the atomic result", cpl0_rob,
              cpl0_exc, cpl0_cause, cpl0_data);

  cpl1_live :
  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> $onehot(cpl1_entry))
  else $error("cpl1 rob %h names no live sq entry", cpl1_rob);

  cpl1_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl1_valid |-> (cpl1_entry & ~cpl_allowed) == '0)
  else $error("cpl1 rob %h before address + 2 or data + 1 cycles", cpl1_rob);

  cpl1_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl1_valid |-> (cpl1_entry & shadow_completed) == '0)
  else $error("cpl1 rob %h completes a second time", cpl1_rob);

  cpl1_not_executed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl1_valid |-> (cpl1_entry & shadow_executes) == '0)
  else $error("cpl1 rob %h completes an atomic or fence", cpl1_rob);

  cpl1_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl1_valid |-> cpl1_exc == ((cpl1_entry & shadow_exc) != '0) &&
      (!cpl1_exc || cpl1_cause == cpl1_expected_cause) && cpl1_data == '0)
  else $error("cpl1 rob %h exc %b cause %0d data %h", cpl1_rob, cpl1_exc, cpl1_cause, cpl1_data);

  cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> cpl0_valid && cpl_in_order)
  else $error("cpl1 rob %h without an older cpl0", cpl1_rob);

  // atomics and fences
  at_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sq_at_ready == at_ready_expected)
  else $error("sq_at_ready %b, expected %b for head entry %0d", sq_at_ready, at_ready_expected,
              head0_idx);

  at_cpl_for_head :
  assert property (@(posedge clk) disable iff (!rst_n) at_cpl_valid |-> sq_at_ready)
  else $error("atomic result for head entry %0d, which is not waiting for one", head0_idx);

  // cases worth seeing
  two_completions :
  cover property (@(posedge clk) disable iff (!rst_n) cpl0_valid && cpl1_valid);

  lp0_hit_above_position :
  cover property (@(posedge clk) disable iff (!rst_n)
      (sq_lp0_s1_hit_oh & lp0_s1_mask & ~lp0_s1_mask_lo) != '0);

  lp0_hit_below_position :
  cover property (@(posedge clk) disable iff (!rst_n) (sq_lp0_s1_hit_oh & lp0_s1_mask_lo) != '0);

  address_to_killed_entry :
  cover property (@(posedge clk) disable iff (!rst_n) sa_fire && expected_kill[sa_idx]);

  data_to_killed_entry :
  cover property (@(posedge clk) disable iff (!rst_n) sd_fire && expected_kill[sd_idx]);

  split_store_address :
  cover property (@(posedge clk) disable iff (!rst_n) sq_a1_valid && sq_a1_split);

  page_crossing_store_address :
  cover property (@(posedge clk) disable iff (!rst_n)
      sa_write != '0 && sa_expected_split && &sa_addr[PAGE_OFF_W-1:LINE_OFF_W]);

  lp0_hit_second_half :
  cover property (@(posedge clk) disable iff (!rst_n) (sq_lp0_s1_hit_oh & lp0_second_half) != '0);

  lp1_hit_second_half :
  cover property (@(posedge clk) disable iff (!rst_n) (sq_lp1_s1_hit_oh & lp1_second_half) != '0);

  // a0 to a1 step of the flush request chain
  logic a0_enters;
  logic a0_dropped;
  logic [ROB_POS_W-1:0] a0_rob;
  logic [LINE_W-1:0] a0_line;
  logic [LINE_OFF_W-1:0] a0_start;
  logic [LINE_OFF_W-1:0] a0_end2;

  always_comb begin
    a0_enters = sa_fire && shadow_valid[sa_idx] && !expected_kill[sa_idx] && !sa_expected_exc &&
        (shadow_kind[sa_idx] == KIND_STORE || shadow_kind[sa_idx] == KIND_SC ||
        shadow_kind[sa_idx] == KIND_AMO);
    a0_dropped = sa_fire && shadow_valid[sa_idx] && expected_kill[sa_idx];
    a0_rob = shadow_rob[sa_idx];
    a0_line = sa_addr[PA_W-1:LINE_OFF_W];
    a0_start = sa_addr[LINE_OFF_W-1:0];
    a0_end2 = sa_last[LINE_OFF_W-1:0];
  end

  a1_from_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      a0_enters |=> sq_a1_valid && sq_a1_idx == $past(sa_idx) && sq_a1_rob == $past(a0_rob) &&
      sq_a1_line == $past(a0_line) && sq_a1_start == $past(a0_start) &&
      sq_a1_end == $past(sa_expected_end) && sq_a1_split == $past(sa_expected_split))
  else $error("store address of sq entry %0d not in a1 as transferred", $past(sa_idx));

  a1_second_half_from_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      a0_enters && sa_expected_split |=>
      sq_a1_line2 == $past(sa_expected_line2) && sq_a1_end2 == $past(a0_end2))
  else $error("second half of sq entry %0d not in a1 as transferred", $past(sa_idx));

  a1_only_after_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) !a0_enters |=> !sq_a1_valid)
  else $error("sq_a1_valid for sq entry %0d without a store address before it", sq_a1_idx);

  a1_drops_killed :
  assert property (@(posedge clk) disable iff (!rst_n) a0_dropped |=> !sq_a1_valid)
  else $error("store address of sq entry %0d killed at a0 reaches a1", $past(sa_idx));

endmodule

bind chl_sq chl_sq_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES)
) u_chl_sq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_sq_we0(alloc_sq_we0),
    .alloc_sq_idx0(alloc_sq_idx0),
    .alloc_sq_rob0(alloc_sq_rob0),
    .alloc_sq_op0(alloc_sq_op0),
    .alloc_sq_we1(alloc_sq_we1),
    .alloc_sq_idx1(alloc_sq_idx1),
    .alloc_sq_rob1(alloc_sq_rob1),
    .alloc_sq_op1(alloc_sq_op1),
    .alloc_sq_head(alloc_sq_head),
    .alloc_sq_commit(alloc_sq_commit),
    .sa_valid(sa_valid),
    .sa_ready(sa_ready),
    .sa_idx(sa_idx),
    .sa_addr(sa_addr),
    .sa_ppn2(sa_ppn2),
    .sa_fault(sa_fault),
    .sa_cause(sa_cause),
    .sd_valid(sd_valid),
    .sd_ready(sd_ready),
    .sd_idx(sd_idx),
    .sd_data(sd_data),
    .sq_sd_fire(sq_sd_fire),
    .fl_valid(fl_valid),
    .fl_rob(fl_rob),
    .sq_kill(sq_kill),
    .lp0_s1_search(lp0_s1_search),
    .lp0_s1_line(lp0_s1_line),
    .lp0_s1_start(lp0_s1_start),
    .lp0_s1_end(lp0_s1_end),
    .lp0_s1_mask(lp0_s1_mask),
    .lp0_s1_mask_lo(lp0_s1_mask_lo),
    .sq_lp0_s1_hit(sq_lp0_s1_hit),
    .sq_lp0_s1_hit_oh(sq_lp0_s1_hit_oh),
    .sq_lp0_s1_unknown(sq_lp0_s1_unknown),
    .lp0_s2_sq_sel(lp0_s2_sq_sel),
    .sq_lp0_s2_rob(sq_lp0_s2_rob),
    .sq_lp0_s2_kind(sq_lp0_s2_kind),
    .sq_lp0_s2_start(sq_lp0_s2_start),
    .sq_lp0_s2_end(sq_lp0_s2_end),
    .sq_lp0_s2_split(sq_lp0_s2_split),
    .sq_lp0_s2_data(sq_lp0_s2_data),
    .sq_lp0_s2_data_ready(sq_lp0_s2_data_ready),
    .lp1_s1_search(lp1_s1_search),
    .lp1_s1_line(lp1_s1_line),
    .lp1_s1_start(lp1_s1_start),
    .lp1_s1_end(lp1_s1_end),
    .lp1_s1_mask(lp1_s1_mask),
    .lp1_s1_mask_lo(lp1_s1_mask_lo),
    .sq_lp1_s1_hit(sq_lp1_s1_hit),
    .sq_lp1_s1_hit_oh(sq_lp1_s1_hit_oh),
    .sq_lp1_s1_unknown(sq_lp1_s1_unknown),
    .lp1_s2_sq_sel(lp1_s2_sq_sel),
    .sq_lp1_s2_rob(sq_lp1_s2_rob),
    .sq_lp1_s2_kind(sq_lp1_s2_kind),
    .sq_lp1_s2_start(sq_lp1_s2_start),
    .sq_lp1_s2_end(sq_lp1_s2_end),
    .sq_lp1_s2_split(sq_lp1_s2_split),
    .sq_lp1_s2_data(sq_lp1_s2_data),
    .sq_lp1_s2_data_ready(sq_lp1_s2_data_ready),
    .sq_a1_valid(sq_a1_valid),
    .sq_a1_idx(sq_a1_idx),
    .sq_a1_rob(sq_a1_rob),
    .sq_a1_line(sq_a1_line),
    .sq_a1_start(sq_a1_start),
    .sq_a1_end(sq_a1_end),
    .sq_a1_split(sq_a1_split),
    .sq_a1_line2(sq_a1_line2),
    .sq_a1_end2(sq_a1_end2),
    .sq_addr_ready(sq_addr_ready),
    .sq_data_ready(sq_data_ready),
    .sq_head0_op(sq_head0_op),
    .sq_head0_rob(sq_head0_rob),
    .sq_head0_line(sq_head0_line),
    .sq_head0_start(sq_head0_start),
    .sq_head0_data(sq_head0_data),
    .cpl0_valid(cpl0_valid),
    .cpl0_rob(cpl0_rob),
    .cpl0_exc(cpl0_exc),
    .cpl0_cause(cpl0_cause),
    .cpl0_data(cpl0_data),
    .cpl1_valid(cpl1_valid),
    .cpl1_rob(cpl1_rob),
    .cpl1_exc(cpl1_exc),
    .cpl1_cause(cpl1_cause),
    .cpl1_data(cpl1_data),
    .sq_valid(sq_valid),
    .sq_from_head(sq_from_head),
    .sq_at_ready(sq_at_ready),
    .at_cpl_valid(at_cpl_valid),
    .at_cpl_exc(at_cpl_exc),
    .at_cpl_cause(at_cpl_cause),
    .at_cpl_data(at_cpl_data),
    .sq_window_kind(sq_window_kind),
    .sq_window_line(sq_window_line),
    .sq_window_start(sq_window_start),
    .sq_window_end(sq_window_end),
    .sq_window_split(sq_window_split),
    .sq_window_data(sq_window_data),
    .sq_window_line2(sq_window_line2),
    .sq_window_end2(sq_window_end2)
);
