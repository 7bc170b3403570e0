module chl_ldpipe (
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
    lq_rd_split,
    lq_rd_line2,
    lq_rd_end2,
    lp_s0_bounce,
    lp_s1_valid,
    lp_s1_search,
    lp_s1_idx,
    lp_s1_line,
    lp_s1_start,
    lp_s1_end,
    lp_s1_mask,
    lp_s1_mask_lo,
    lp_s1_split,
    lp_s1_line2,
    lp_s1_end2,
    lp_s1_half,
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
    lp_s2_line,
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
    mdp_s2_wait,
    mdp_s2_sq,
    lp_s3_wait_known
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;

  `include "chl_defs.vh"

  input clk;
  input rst_n;

  // address port
  input la_valid;
  output la_ready;
  input [LQ_IDX_W-1:0] la_idx;
  input [PA_W-1:0] la_addr;
  input [PPN_W-1:0] la_ppn2;
  input la_fault;
  input [CAUSE_W-1:0] la_cause;

  // reissue
  input rp_pick;
  input rp_s0_valid;
  input [LQ_IDX_W-1:0] rp_s0_idx;

  // s0 load queue read
  output [LQ_IDX_W-1:0] lp_s0_idx;
  input [ROB_POS_W-1:0] lq_rd_rob;
  input [OP_W-1:0] lq_rd_op;
  input [SQ_ENTRIES-1:0] lq_rd_mask;
  input [SQ_PTR_W-1:0] lq_rd_sqpos;
  input [LINE_W-1:0] lq_rd_line;
  input [LINE_OFF_W-1:0] lq_rd_start;
  input [LINE_OFF_W-1:0] lq_rd_end;
  input lq_rd_split;
  input [LINE_W-1:0] lq_rd_line2;
  input [LINE_OFF_W-1:0] lq_rd_end2;
  output lp_s0_bounce;

  // s1 search
  output lp_s1_valid;
  output lp_s1_search;
  output [LQ_IDX_W-1:0] lp_s1_idx;
  output [LINE_W-1:0] lp_s1_line;
  output [LINE_OFF_W-1:0] lp_s1_start;
  output [LINE_OFF_W-1:0] lp_s1_end;
  output [SQ_ENTRIES-1:0] lp_s1_mask;
  output [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  output lp_s1_split;
  output [LINE_W-1:0] lp_s1_line2;
  output [LINE_OFF_W-1:0] lp_s1_end2;
  output lp_s1_half;
  input sq_s1_hit;
  input [SQ_ENTRIES-1:0] sq_s1_hit_oh;
  input sq_s1_unknown;
  input sb_s1_hit;
  input [SB_ENTRIES-1:0] sb_s1_hit_oh;

  // l1d request
  output l1_req_valid;
  input l1_req_ready;
  output [PA_W-1:0] l1_req_addr;
  output [SIZE_W-1:0] l1_req_size;

  // s2 read
  output [SQ_ENTRIES-1:0] lp_s2_sq_sel;
  output [SB_ENTRIES-1:0] lp_s2_sb_sel;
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
  output lp_s2_wr;
  output [LQ_IDX_W-1:0] lp_s2_idx;
  output lp_s2_fwd_valid;
  output lp_s2_fwd_sb;
  output [ROB_POS_W-1:0] lp_s2_fwd_rob;
  output [LINE_W-1:0] lp_s2_line;

  // s3 response and outcome
  input l1_rsp_valid;
  input [L1_STATUS_W-1:0] l1_rsp_status;
  input [MSHR_TAG_W-1:0] l1_rsp_tag;
  input [DATA_W-1:0] l1_rsp_data;
  input fill_valid;
  input [MSHR_TAG_W-1:0] fill_tag;
  output lp_s3_valid;
  output [LQ_IDX_W-1:0] lp_s3_idx;
  output lp_s3_done;
  output [WAIT_W-1:0] lp_s3_wait;
  output [WAIT_ARG_W-1:0] lp_s3_wait_arg;

  // s4 writeback
  output wb_valid;
  output [ROB_POS_W-1:0] wb_rob;
  output [LQ_IDX_W-1:0] wb_idx;
  output [DATA_W-1:0] wb_data;
  output wb_exc;
  output [CAUSE_W-1:0] wb_cause;

  // flush, control and events
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input reg_conservative;
  output lp_ev_forward;
  output lp_ev_replay;
  output [WAIT_W-1:0] lp_ev_wait;

  // predicted wait
  input mdp_s2_wait;
  input [SQ_IDX_W-1:0] mdp_s2_sq;
  // s3 wait decided before the l1d response
  output lp_s3_wait_known;

  `include "chl_age.vh"

  localparam BYTE_W = 8;
  localparam HALF_W = 16;
  localparam WORD_W = 32;
  localparam FILL_SET_W = 1 << MSHR_TAG_W;
  localparam LINE_IN_PAGE_W = PAGE_OFF_W - LINE_OFF_W;
  localparam [LINE_IN_PAGE_W-1:0] NEXT_LINE = 1;
  localparam [LINE_OFF_W-1:0] LINE_LAST = {LINE_OFF_W{1'b1}};

  // last byte offset of an access of each size
  function [LINE_OFF_W:0] size_span;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: size_span = 7'd0;
        SIZE_HALF: size_span = 7'd1;
        SIZE_WORD: size_span = 7'd3;
        default:   size_span = 7'd7;
      endcase
    end
  endfunction

  function [FILL_SET_W-1:0] fill_decode;
    input valid;
    input [MSHR_TAG_W-1:0] tag;
    integer t;
    begin
      for (t = 0; t < FILL_SET_W; t = t + 1) begin
        fill_decode[t] = valid && (tag == t[MSHR_TAG_W-1:0]);
      end
    end
  endfunction

  reg la_ready;
  reg lp_s1_valid;
  reg lp_s1_search;
  reg [LQ_IDX_W-1:0] lp_s1_idx;
  reg [LINE_W-1:0] lp_s1_line;
  reg [LINE_OFF_W-1:0] lp_s1_start;
  reg [LINE_OFF_W-1:0] lp_s1_end;
  reg [SQ_ENTRIES-1:0] lp_s1_mask;
  reg [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  reg lp_s1_split;
  reg [LINE_W-1:0] lp_s1_line2;
  reg [LINE_OFF_W-1:0] lp_s1_end2;
  reg lp_s1_half;
  reg l1_req_valid;
  reg [PA_W-1:0] l1_req_addr;
  reg [SIZE_W-1:0] l1_req_size;
  reg [LINE_W-1:0] lp_s2_line;
  reg wb_valid;
  reg [ROB_POS_W-1:0] wb_rob;
  reg [LQ_IDX_W-1:0] wb_idx;
  reg [DATA_W-1:0] wb_data;
  reg wb_exc;
  reg [CAUSE_W-1:0] wb_cause;

  // s0 source select
  // the second pass of a line-crossing load owns s0 in the cycle after the first pass, so a
  // reissue picked for that cycle is bounced back to the lq
  reg lp_s0_second;
  wire lp_s0_port = la_valid & la_ready;
  wire lp_s0_take = lp_s0_second | rp_s0_valid | lp_s0_port;
  wire lp_s0_kill = fl_valid & ~rob_older(lq_rd_rob, fl_rob);
  wire lp_s0_valid = lp_s0_take & ~lp_s0_kill;
  wire lp_s0_reissue = ~lp_s0_second & rp_s0_valid;

  assign lp_s0_bounce = lp_s0_second & rp_s0_valid;
  assign lp_s0_idx = lp_s0_second ? lp_s1_idx : rp_s0_valid ? rp_s0_idx : la_idx;

  // s0 port address and its halves
  wire [SIZE_W-1:0] lp_s0_size = lq_rd_op[OP_SIZE_LSB+:SIZE_W];
  wire lp_s0_fault = ~lp_s0_second & ~rp_s0_valid & la_fault;
  wire [LINE_W-1:0] lp_s0_port_line = la_addr[PA_W-1:LINE_OFF_W];
  wire [LINE_OFF_W-1:0] lp_s0_port_start = la_addr[LINE_OFF_W-1:0];
  wire [LINE_OFF_W:0] lp_s0_port_last = {1'b0, lp_s0_port_start} + size_span(lp_s0_size);
  wire lp_s0_port_cross = lp_s0_port_last[LINE_OFF_W];
  wire [LINE_OFF_W-1:0] lp_s0_port_end = lp_s0_port_cross ? LINE_LAST : lp_s0_port_last[LINE_OFF_W-1:0];

  // the next line stays in the page unless the first line is the last one of its page
  wire [LINE_IN_PAGE_W-1:0] lp_s0_port_row = lp_s0_port_line[LINE_IN_PAGE_W-1:0];
  wire [PPN_W-1:0] lp_s0_port_page2 = (&lp_s0_port_row) ? la_ppn2 :
      lp_s0_port_line[LINE_W-1:LINE_IN_PAGE_W];
  wire [LINE_W-1:0] lp_s0_port_line2 = {lp_s0_port_page2, lp_s0_port_row + NEXT_LINE};

  // s0 address, range and halves of the load
  wire lp_s0_first = lp_s0_reissue ? lq_rd_split : ~lp_s0_second & lp_s0_port_cross & ~la_fault;
  wire lp_s0_split = lp_s0_second | lp_s0_first;
  wire [LINE_W-1:0] lp_s0_line = lp_s0_second ? lp_s1_line2 :
      rp_s0_valid ? lq_rd_line : lp_s0_port_line;
  wire [LINE_OFF_W-1:0] lp_s0_start = lp_s0_second ? {LINE_OFF_W{1'b0}} :
      rp_s0_valid ? lq_rd_start : lp_s0_port_start;
  wire [LINE_OFF_W-1:0] lp_s0_end = lp_s0_second ? lp_s1_end2 :
      rp_s0_valid ? lq_rd_end : lp_s0_port_end;
  wire [LINE_W-1:0] lp_s0_line2 = lp_s0_second ? lp_s1_line2 :
      rp_s0_valid ? lq_rd_line2 : lp_s0_port_line2;
  wire [LINE_OFF_W-1:0] lp_s0_end2 = lp_s0_second ? lp_s1_end2 :
      rp_s0_valid ? lq_rd_end2 : lp_s0_port_last[LINE_OFF_W-1:0];

  // s0 older stores below the load's own sq position
  reg [SQ_ENTRIES-1:0] lp_s0_below;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      lp_s0_below[entry] = entry < lq_rd_sqpos[SQ_IDX_W-1:0];
    end
  end

  wire [SQ_ENTRIES-1:0] lp_s0_mask_lo = lq_rd_mask & lp_s0_below;

  // s0 to s1
  reg [ROB_POS_W-1:0] lp_s1_rob;
  reg [SIZE_W-1:0] lp_s1_size;
  reg lp_s1_signed;
  reg lp_s1_fault;
  reg lp_s1_conservative;
  reg [CAUSE_W-1:0] lp_s1_cause;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_ready <= 1'b0;
      lp_s0_second <= 1'b0;
      lp_s1_valid <= 1'b0;
      lp_s1_search <= 1'b0;
      l1_req_valid <= 1'b0;
      lp_s1_fault <= 1'b0;
      lp_s1_split <= 1'b0;
      lp_s1_half <= 1'b0;
      lp_s1_conservative <= 1'b0;
    end else begin
      la_ready <= ~rp_pick & ~(lp_s0_take & lp_s0_first);
      lp_s0_second <= lp_s0_valid & lp_s0_first;
      lp_s1_valid <= lp_s0_valid;
      lp_s1_search <= lp_s0_valid & ~lp_s0_fault;
      l1_req_valid <= lp_s0_valid & ~lp_s0_fault;
      lp_s1_fault <= lp_s0_fault;
      lp_s1_split <= lp_s0_split;
      lp_s1_half <= lp_s0_second;
      // the second pass keeps the mode that its first pass was given
      lp_s1_conservative <= lp_s0_second ? lp_s1_conservative : reg_conservative;
    end
  end

  always @(posedge clk) begin
    lp_s1_idx <= lp_s0_idx;
    lp_s1_rob <= lq_rd_rob;
    lp_s1_line <= lp_s0_line;
    lp_s1_start <= lp_s0_start;
    lp_s1_end <= lp_s0_end;
    lp_s1_line2 <= lp_s0_line2;
    lp_s1_end2 <= lp_s0_end2;
    lp_s1_mask <= lq_rd_mask;
    lp_s1_mask_lo <= lp_s0_mask_lo;
    lp_s1_size <= lp_s0_size;
    lp_s1_signed <= lq_rd_op[OP_SIGNED_BIT];
    lp_s1_cause <= la_cause;
  end

  // keep a second copy of the address for the l1d to split the search fan-out
  always @(posedge clk) begin
    l1_req_addr <= {lp_s0_line, lp_s0_start};
    l1_req_size <= lp_s0_size;
  end

  // s1 flush and load bytes
  wire lp_s1_kill = fl_valid & ~rob_older(lp_s1_rob, fl_rob);
  wire lp_s1_one_dw = lp_s1_start[LINE_OFF_W-1:DW_OFF_W] == lp_s1_end[LINE_OFF_W-1:DW_OFF_W];
  reg [DW_BYTES-1:0] lp_s1_bytes;
  integer byte_pos;

  always @(*) begin
    for (byte_pos = 0; byte_pos < DW_BYTES; byte_pos = byte_pos + 1) begin
      lp_s1_bytes[byte_pos] = (lp_s1_start[DW_OFF_W-1:0] <= byte_pos[DW_OFF_W-1:0]) &&
          (lp_s1_end[DW_OFF_W-1:0] >= byte_pos[DW_OFF_W-1:0]);
    end
  end

  // s1 to s2
  reg lp_s2_valid;
  reg lp_s2_search;
  reg lp_s2_fault;
  reg lp_s2_split;
  reg lp_s2_half;
  reg lp_s2_conservative;
  reg lp_s2_sq_hit;
  reg lp_s2_unknown;
  reg lp_s2_sb_hit;
  reg lp_s2_accepted;
  reg [SQ_ENTRIES-1:0] lp_s2_sq_oh;
  reg [SB_ENTRIES-1:0] lp_s2_sb_oh;
  reg [FILL_SET_W-1:0] lp_s2_fills;
  reg [LQ_IDX_W-1:0] lp_s2_idx;
  reg [ROB_POS_W-1:0] lp_s2_rob;
  reg [LINE_OFF_W-1:0] lp_s2_start;
  reg [LINE_OFF_W-1:0] lp_s2_end;
  reg [SIZE_W-1:0] lp_s2_size;
  reg lp_s2_signed;
  reg lp_s2_one_dw;
  reg [DW_BYTES-1:0] lp_s2_bytes;
  reg [CAUSE_W-1:0] lp_s2_cause;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_s2_valid <= 1'b0;
      lp_s2_search <= 1'b0;
      lp_s2_fault <= 1'b0;
      lp_s2_split <= 1'b0;
      lp_s2_half <= 1'b0;
      lp_s2_conservative <= 1'b0;
      lp_s2_sq_hit <= 1'b0;
      lp_s2_unknown <= 1'b0;
      lp_s2_sb_hit <= 1'b0;
      lp_s2_accepted <= 1'b0;
      lp_s2_sq_oh <= {SQ_ENTRIES{1'b0}};
      lp_s2_sb_oh <= {SB_ENTRIES{1'b0}};
      lp_s2_fills <= {FILL_SET_W{1'b0}};
    end else begin
      lp_s2_valid <= lp_s1_valid & ~lp_s1_kill;
      lp_s2_search <= lp_s1_search & ~lp_s1_kill;
      lp_s2_fault <= lp_s1_fault;
      lp_s2_split <= lp_s1_split;
      lp_s2_half <= lp_s1_half;
      lp_s2_conservative <= lp_s1_conservative;
      lp_s2_sq_hit <= sq_s1_hit;
      lp_s2_unknown <= sq_s1_unknown;
      lp_s2_sb_hit <= sb_s1_hit;
      lp_s2_accepted <= l1_req_valid & l1_req_ready;
      lp_s2_sq_oh <= sq_s1_hit_oh;
      lp_s2_sb_oh <= sb_s1_hit_oh;
      lp_s2_fills <= fill_decode(fill_valid, fill_tag);
    end
  end

  always @(posedge clk) begin
    lp_s2_idx <= lp_s1_idx;
    lp_s2_rob <= lp_s1_rob;
    lp_s2_line <= lp_s1_line;
    lp_s2_start <= lp_s1_start;
    lp_s2_end <= lp_s1_end;
    lp_s2_size <= lp_s1_size;
    lp_s2_signed <= lp_s1_signed;
    lp_s2_one_dw <= lp_s1_one_dw;
    lp_s2_bytes <= lp_s1_bytes;
    lp_s2_cause <= lp_s1_cause;
  end

  wire lp_s2_first = lp_s2_split & ~lp_s2_half;

  // s2 store reads
  wire lp_s2_sq_take = lp_s2_search & lp_s2_sq_hit;
  wire lp_s2_sb_take = lp_s2_search & ~lp_s2_sq_hit & lp_s2_sb_hit;

  assign lp_s2_sq_sel = lp_s2_sq_oh & {SQ_ENTRIES{lp_s2_sq_take}};
  assign lp_s2_sb_sel = lp_s2_sb_oh & {SB_ENTRIES{lp_s2_sb_take}};

  reg [WAIT_ARG_W-1:0] lp_s2_sq_arg;
  reg [WAIT_ARG_W-1:0] lp_s2_sb_arg;
  integer sq_entry;
  integer sb_entry;

  always @(*) begin
    lp_s2_sq_arg = {WAIT_ARG_W{1'b0}};
    for (sq_entry = 0; sq_entry < SQ_ENTRIES; sq_entry = sq_entry + 1) begin
      if (lp_s2_sq_oh[sq_entry]) begin
        lp_s2_sq_arg = lp_s2_sq_arg | sq_entry[WAIT_ARG_W-1:0];
      end
    end
  end

  always @(*) begin
    lp_s2_sb_arg = {WAIT_ARG_W{1'b0}};
    for (sb_entry = 0; sb_entry < SB_ENTRIES; sb_entry = sb_entry + 1) begin
      if (lp_s2_sb_oh[sb_entry]) begin
        lp_s2_sb_arg = lp_s2_sb_arg | sb_entry[WAIT_ARG_W-1:0];
      end
    end
  end

  // s2 coverage
  wire lp_s2_sq_store = sq_s2_kind == KIND_STORE;
  wire lp_s2_sq_covers = ~sq_s2_split & (sq_s2_start <= lp_s2_start) & (sq_s2_end >= lp_s2_end);
  wire lp_s2_sb_covers = lp_s2_one_dw & (lp_s2_start[LINE_OFF_W-1:DW_OFF_W] == sb_s2_dw) &
      ~|(lp_s2_bytes & ~sb_s2_mask);
  wire [DW_OFF_W-1:0] lp_s2_sq_shift = lp_s2_start[DW_OFF_W-1:0] - sq_s2_start[DW_OFF_W-1:0];

  // s2 outcome
  // out of conservative mode an older store without an address is passed over, and the
  // reverse search catches the load if that store turns out to overlap it
  reg lp_s2_exc;
  reg lp_s2_forward;
  reg lp_s2_fwd_from_sb;
  reg lp_s2_cache;
  reg [WAIT_W-1:0] lp_s2_wait;
  reg [WAIT_ARG_W-1:0] lp_s2_wait_arg;

  always @(*) begin
    lp_s2_exc = 1'b0;
    lp_s2_forward = 1'b0;
    lp_s2_fwd_from_sb = 1'b0;
    lp_s2_cache = 1'b0;
    lp_s2_wait = WAIT_NONE;
    lp_s2_wait_arg = {WAIT_ARG_W{1'b0}};
    if (lp_s2_fault) begin
      lp_s2_exc = 1'b1;
    end else if (lp_s2_unknown && lp_s2_conservative) begin
      lp_s2_wait = WAIT_ADDR;
    end else if (mdp_s2_wait) begin
      lp_s2_wait = WAIT_PRED;
      lp_s2_wait_arg[SQ_IDX_W-1:0] = mdp_s2_sq;
    end else if (lp_s2_sq_hit) begin
      lp_s2_wait_arg = lp_s2_sq_arg;
      if (!lp_s2_sq_store || !lp_s2_sq_covers) begin
        lp_s2_wait = WAIT_COMMIT;
      end else if (sq_s2_data_ready) begin
        lp_s2_forward = 1'b1;
      end else begin
        lp_s2_wait = WAIT_DATA;
      end
    end else if (lp_s2_sb_hit) begin
      if (lp_s2_sb_covers) begin
        lp_s2_forward = 1'b1;
        lp_s2_fwd_from_sb = 1'b1;
      end else begin
        lp_s2_wait = WAIT_DRAIN;
        lp_s2_wait_arg = lp_s2_sb_arg;
      end
    end else begin
      lp_s2_cache = 1'b1;
    end
  end

  // s2 forward source
  // the second pass records the source of the whole load, which counts as forwarded only when
  // both halves were, and then names the older of the two stores
  reg lp_s3_forward;
  reg lp_s3_fwd_sb;
  reg [ROB_POS_W-1:0] lp_s3_fwd_rob;

  wire lp_s2_both_fwd = ~lp_s2_half | lp_s3_forward;
  wire lp_s2_any_sb = lp_s2_fwd_from_sb | (lp_s2_half & lp_s3_fwd_sb);
  wire lp_s2_first_older = lp_s2_half & ~lp_s3_fwd_sb & rob_older(lp_s3_fwd_rob, sq_s2_rob);

  assign lp_s2_wr = lp_s2_valid;
  assign lp_s2_fwd_valid = lp_s2_valid & lp_s2_forward & lp_s2_both_fwd;
  assign lp_s2_fwd_sb = lp_s2_fwd_valid & lp_s2_any_sb;
  assign lp_s2_fwd_rob = lp_s2_first_older ? lp_s3_fwd_rob : sq_s2_rob;

  wire lp_s2_kill = fl_valid & ~rob_older(lp_s2_rob, fl_rob);

  // s2 to s3
  // the first pass of a split load reports no outcome of its own
  reg lp_s3_valid;
  reg lp_s3_half;
  reg lp_s3_exc;
  reg lp_s3_cache;
  reg lp_s3_accepted;
  reg [WAIT_W-1:0] lp_s3_early_wait;
  reg [WAIT_ARG_W-1:0] lp_s3_early_arg;
  reg [FILL_SET_W-1:0] lp_s3_fills;
  reg [LQ_IDX_W-1:0] lp_s3_idx;
  reg [ROB_POS_W-1:0] lp_s3_rob;
  reg [SIZE_W-1:0] lp_s3_size;
  reg lp_s3_signed;
  reg [CAUSE_W-1:0] lp_s3_cause;
  reg [DATA_W-1:0] lp_s3_fwd_data;
  reg [DW_OFF_W-1:0] lp_s3_fwd_shift;
  reg [DW_OFF_W-1:0] lp_s3_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_s3_valid <= 1'b0;
      lp_s3_half <= 1'b0;
      lp_s3_exc <= 1'b0;
      lp_s3_forward <= 1'b0;
      lp_s3_fwd_sb <= 1'b0;
      lp_s3_cache <= 1'b0;
      lp_s3_accepted <= 1'b0;
      lp_s3_early_wait <= WAIT_NONE;
      lp_s3_early_arg <= {WAIT_ARG_W{1'b0}};
      lp_s3_fills <= {FILL_SET_W{1'b0}};
    end else begin
      lp_s3_valid <= lp_s2_valid & ~lp_s2_kill & ~lp_s2_first;
      lp_s3_half <= lp_s2_half;
      lp_s3_exc <= lp_s2_exc;
      lp_s3_forward <= lp_s2_forward;
      lp_s3_fwd_sb <= lp_s2_fwd_from_sb;
      lp_s3_cache <= lp_s2_cache;
      lp_s3_accepted <= lp_s2_accepted;
      lp_s3_early_wait <= lp_s2_wait;
      lp_s3_early_arg <= lp_s2_wait_arg;
      lp_s3_fills <= lp_s2_fills | fill_decode(fill_valid, fill_tag);
    end
  end

  always @(posedge clk) begin
    lp_s3_idx <= lp_s2_idx;
    lp_s3_rob <= lp_s2_rob;
    lp_s3_size <= lp_s2_size;
    lp_s3_signed <= lp_s2_signed;
    lp_s3_cause <= lp_s2_cause;
    lp_s3_fwd_rob <= sq_s2_rob;
    lp_s3_fwd_data <= lp_s2_fwd_from_sb ? sb_s2_data : sq_s2_data;
    lp_s3_fwd_shift <= lp_s2_fwd_from_sb ? lp_s2_start[DW_OFF_W-1:0] : lp_s2_sq_shift;
    lp_s3_offset <= lp_s2_start[DW_OFF_W-1:0];
  end

  // s3 l1d response
  // fills from s1 on are matched here, because the replay unit sees only the fills that
  // arrive after the wait is written at the end of s3
  wire [FILL_SET_W-1:0] lp_s3_fills_seen = lp_s3_fills | fill_decode(fill_valid, fill_tag);
  wire lp_s3_response = lp_s3_cache & lp_s3_accepted & l1_rsp_valid;
  wire lp_s3_hit = lp_s3_response & (l1_rsp_status == L1_HIT);
  wire lp_s3_error = lp_s3_response & (l1_rsp_status == L1_ERROR);
  wire lp_s3_pass_done = lp_s3_exc | lp_s3_forward | lp_s3_hit | lp_s3_error;
  wire lp_s3_pass_miss = lp_s3_response & ~lp_s3_pass_done &
      ((l1_rsp_status == L1_MISS) | (l1_rsp_status == L1_MISS_NO_MSHR));

  reg [WAIT_W-1:0] lp_s3_pass_wait;
  reg [WAIT_ARG_W-1:0] lp_s3_pass_arg;

  // a load without a response was refused, so it is ready again at once
  always @(*) begin
    lp_s3_pass_wait = lp_s3_early_wait;
    lp_s3_pass_arg  = lp_s3_early_arg;
    if (lp_s3_cache) begin
      lp_s3_pass_wait = WAIT_NONE;
      lp_s3_pass_arg  = {WAIT_ARG_W{1'b0}};
      if (lp_s3_response && (l1_rsp_status == L1_MISS)) begin
        lp_s3_pass_arg[MSHR_TAG_W-1:0] = l1_rsp_tag;
        if (!lp_s3_fills_seen[l1_rsp_tag]) begin
          lp_s3_pass_wait = WAIT_FILL;
        end
      end
      if (lp_s3_response && (l1_rsp_status == L1_MISS_NO_MSHR) && ~|lp_s3_fills_seen) begin
        lp_s3_pass_wait = WAIT_ANY_FILL;
      end
    end
    if (lp_s3_pass_done) begin
      lp_s3_pass_wait = WAIT_NONE;
      lp_s3_pass_arg  = {WAIT_ARG_W{1'b0}};
    end
  end

  // s3 data of this pass, with byte 0 at the first byte of its half
  wire [DATA_W-1:0] lp_s3_fwd_aligned = lp_s3_fwd_data >> {lp_s3_fwd_shift, 3'b000};
  wire [DATA_W-1:0] lp_s3_pass_data = lp_s3_forward ? lp_s3_fwd_aligned : l1_rsp_data;

  // bytes of the first half, kept when it is held for the second pass
  wire [DW_OFF_W-1:0] lp_s3_count = {DW_OFF_W{1'b0}} - lp_s3_offset;
  reg [DATA_W-1:0] lp_s3_keep;
  integer keep_byte;

  always @(*) begin
    for (keep_byte = 0; keep_byte < DW_BYTES; keep_byte = keep_byte + 1) begin
      lp_s3_keep[keep_byte*BYTE_W+:BYTE_W] = {BYTE_W{keep_byte[DW_OFF_W-1:0] < lp_s3_count}};
    end
  end

  // first half held for one cycle
  reg lp_first_done;
  reg lp_first_exc;
  reg lp_first_forward;
  reg lp_first_miss;
  reg [WAIT_W-1:0] lp_first_wait;
  reg [WAIT_ARG_W-1:0] lp_first_arg;
  reg [DATA_W-1:0] lp_first_data;
  reg [DW_OFF_W-1:0] lp_first_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_first_done <= 1'b0;
      lp_first_exc <= 1'b0;
      lp_first_forward <= 1'b0;
      lp_first_miss <= 1'b0;
      lp_first_wait <= WAIT_NONE;
      lp_first_arg <= {WAIT_ARG_W{1'b0}};
    end else begin
      lp_first_done <= lp_s3_pass_done;
      lp_first_exc <= lp_s3_exc | lp_s3_error;
      lp_first_forward <= lp_s3_forward;
      lp_first_miss <= lp_s3_pass_miss;
      lp_first_wait <= lp_s3_pass_wait;
      lp_first_arg <= lp_s3_pass_arg;
    end
  end

  always @(posedge clk) begin
    lp_first_data  <= lp_s3_pass_data & lp_s3_keep;
    lp_first_count <= lp_s3_count;
  end

  // s3 outcome of the load
  // a held fill wait also takes the fill of this cycle, which the replay unit would not see
  wire lp_first_fill_now = fill_valid & ((lp_first_wait == WAIT_ANY_FILL) ||
      ((lp_first_wait == WAIT_FILL) && (fill_tag == lp_first_arg[MSHR_TAG_W-1:0])));
  wire lp_first_waits = lp_s3_half & ~lp_first_done;

  assign lp_s3_done = lp_s3_pass_done & ~lp_first_waits;
  assign lp_s3_wait = !lp_first_waits ? lp_s3_pass_wait : lp_first_fill_now ? WAIT_NONE :
      lp_first_wait;
  assign lp_s3_wait_arg = lp_first_waits ? lp_first_arg : lp_s3_pass_arg;

  wire lp_s3_load_exc = lp_s3_exc | lp_s3_error | (lp_s3_half & lp_first_exc);
  wire lp_s3_load_forward = lp_s3_forward | (lp_s3_half & lp_first_forward);

  // s3 join and extend
  wire [DATA_W-1:0] lp_s3_joined = lp_first_data | (lp_s3_pass_data << {lp_first_count, 3'b000});
  wire [DATA_W-1:0] lp_s3_raw = lp_s3_half ? lp_s3_joined : lp_s3_pass_data;
  reg [DATA_W-1:0] lp_s3_data;

  always @(*) begin
    case (lp_s3_size)
      SIZE_BYTE:
      lp_s3_data = {
        {(DATA_W - BYTE_W) {lp_s3_signed & lp_s3_raw[BYTE_W-1]}}, lp_s3_raw[BYTE_W-1:0]
      };
      SIZE_HALF:
      lp_s3_data = {
        {(DATA_W - HALF_W) {lp_s3_signed & lp_s3_raw[HALF_W-1]}}, lp_s3_raw[HALF_W-1:0]
      };
      SIZE_WORD:
      lp_s3_data = {
        {(DATA_W - WORD_W) {lp_s3_signed & lp_s3_raw[WORD_W-1]}}, lp_s3_raw[WORD_W-1:0]
      };
      default: lp_s3_data = lp_s3_raw;
    endcase
  end

  wire lp_s3_kill = fl_valid & ~rob_older(lp_s3_rob, fl_rob);
  wire lp_s3_live = lp_s3_valid & ~lp_s3_kill;

  // s3 to the lq and the counters
  assign lp_ev_forward = lp_s3_live & lp_s3_done & lp_s3_load_forward;
  assign lp_ev_replay  = lp_s3_live & ~lp_s3_done;

  // a miss whose fill came from s1 on replays ready at once and still counts as a miss
  wire lp_s3_miss_cause = lp_first_waits ? lp_first_miss : lp_s3_pass_miss;
  assign lp_ev_wait = (lp_s3_miss_cause && (lp_s3_wait == WAIT_NONE)) ? WAIT_FILL : lp_s3_wait;
  assign lp_s3_wait_known = lp_s3_valid & ((lp_s3_early_wait != WAIT_NONE) | lp_first_waits);

  // s4 writeback
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_exc   <= 1'b0;
    end else begin
      wb_valid <= lp_s3_live & lp_s3_done;
      wb_exc   <= lp_s3_load_exc;
    end
  end

  always @(posedge clk) begin
    wb_rob   <= lp_s3_rob;
    wb_idx   <= lp_s3_idx;
    wb_data  <= lp_s3_data;
    wb_cause <= lp_s3_exc ? lp_s3_cause : CAUSE_LOAD_ACCESS;
  end

  // op fields and the wrap bit that the pipe does not use
  wire unused_read_fields = &{
    1'b0, lq_rd_op[OP_W-1:OP_SIGNED_BIT+1], lq_rd_op[OP_SIZE_LSB-1:0], lq_rd_sqpos[SQ_IDX_W]
  };

endmodule
