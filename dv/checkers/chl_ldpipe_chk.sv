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
    lp_s1_rob,
    lp_s2_valid,
    lp_s2_rob,
    lp_s3_rob,
    mdp_s2_wait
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
  input lq_rd_split;
  input [LINE_W-1:0] lq_rd_line2;
  input [LINE_OFF_W-1:0] lq_rd_end2;
  input lp_s0_bounce;
  input lp_s1_valid;
  input lp_s1_search;
  input [LQ_IDX_W-1:0] lp_s1_idx;
  input [LINE_W-1:0] lp_s1_line;
  input [LINE_OFF_W-1:0] lp_s1_start;
  input [LINE_OFF_W-1:0] lp_s1_end;
  input [SQ_ENTRIES-1:0] lp_s1_mask;
  input [SQ_ENTRIES-1:0] lp_s1_mask_lo;
  input lp_s1_split;
  input [LINE_W-1:0] lp_s1_line2;
  input [LINE_OFF_W-1:0] lp_s1_end2;
  input lp_s1_half;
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
  input [LINE_W-1:0] lp_s2_line;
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
  input mdp_s2_wait;

  localparam [LINE_OFF_W-1:0] LINE_LAST = {LINE_OFF_W{1'b1}};

  function automatic int span(logic [SIZE_W-1:0] size);
    return (1 << size) - 1;
  endfunction

  function automatic logic [DATA_W-1:0] extend(logic [DATA_W-1:0] raw, logic [SIZE_W-1:0] size,
                                               logic sign);
    case (size)
      SIZE_BYTE: return {{56{sign & raw[7]}}, raw[7:0]};
      SIZE_HALF: return {{48{sign & raw[15]}}, raw[15:0]};
      SIZE_WORD: return {{32{sign & raw[31]}}, raw[31:0]};
      default:   return raw;
    endcase
  endfunction

  // clear in reset and set by the first edge after it
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // s0 source, with the second pass of a line-crossing load due in the cycle after its first
  reg second_due;
  wire [SIZE_W-1:0] s0_size = lq_rd_op[OP_SIZE_LSB+:SIZE_W];
  wire s0_port = la_valid && la_ready;
  wire s0_from_port = !second_due && !rp_s0_valid;
  wire s0_cross = int'(la_addr[LINE_OFF_W-1:0]) + span(s0_size) > int'(LINE_LAST);
  wire s0_first = !second_due && (rp_s0_valid ? lq_rd_split : s0_cross && !la_fault);
  wire s0_take = second_due || rp_s0_valid || s0_port;

  // stage kills and transfers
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
  wire s1_first = lp_s1_valid && lp_s1_split && !lp_s1_half;
  wire s1_second = lp_s1_valid && lp_s1_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_due <= 1'b0;
    else second_due <= s0_take && !s0_kill && s0_first;
  end

  // s0 read and port fields as seen in s1
  reg [LQ_IDX_W-1:0] last_s0_idx;
  reg [ROB_POS_W-1:0] last_s0_rob;
  reg last_from_port;
  reg last_second;
  reg [PA_W-1:0] last_addr;
  reg [PPN_W-1:0] last_ppn2;
  reg last_fault;
  reg [SIZE_W-1:0] last_size;
  reg last_rd_split;
  reg [LINE_W-1:0] last_rd_line2;
  reg [LINE_OFF_W-1:0] last_rd_end2;

  always @(posedge clk) begin
    last_s0_idx <= lp_s0_idx;
    last_s0_rob <= lq_rd_rob;
    last_from_port <= s0_from_port;
    last_second <= second_due;
    last_addr <= la_addr;
    last_ppn2 <= la_ppn2;
    last_fault <= la_fault;
    last_size <= s0_size;
    last_rd_split <= lq_rd_split;
    last_rd_line2 <= lq_rd_line2;
    last_rd_end2 <= lq_rd_end2;
  end

  // halves of a load from the port
  wire [LINE_W-1:0] port_line = last_addr[PA_W-1:LINE_OFF_W];
  wire [LINE_OFF_W-1:0] port_start = last_addr[LINE_OFF_W-1:0];
  wire port_cross = int'(port_start) + span(last_size) > int'(LINE_LAST);
  wire port_page_end = &last_addr[PAGE_OFF_W-1:LINE_OFF_W];
  wire [LINE_W-1:0] port_line2 = port_page_end ? {last_ppn2, {(PAGE_OFF_W - LINE_OFF_W) {1'b0}}} :
      port_line + 1'b1;
  wire [LINE_OFF_W-1:0] port_end2 = LINE_OFF_W'(int'(port_start) + span(last_size) - 64);

  // mode of the load and search results of each pass, carried down the stages
  reg s1_conservative;
  reg s2_first;
  reg s2_half;
  reg s2_conservative;
  reg s2_unknown;
  reg s2_cache;
  reg s2_refused;
  reg [LINE_W-1:0] s2_line;
  reg [LINE_OFF_W-1:0] s2_start;
  reg [LINE_OFF_W-1:0] s2_req_offset;
  reg [SIZE_W-1:0] s2_size;
  reg s2_signed;
  reg s1_signed;
  reg [SIZE_W-1:0] s1_size;
  reg s3_first;
  reg s3_half;
  reg s3_conservative;
  reg s3_unknown;
  reg s3_cache;
  reg s3_refused;
  reg [LINE_OFF_W-1:0] s3_start;
  reg [LINE_OFF_W-1:0] s3_req_offset;
  reg [SIZE_W-1:0] s3_size;
  reg s3_signed;
  reg s3_pred;
  reg held_pred;

  // a pass goes to the l1d when nothing stops it in s2
  wire s1_unknown_waits = sq_s1_unknown && s1_conservative;
  wire s1_cache = lp_s1_search && !s1_unknown_waits && !sq_s1_hit && !sb_s1_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_conservative <= 1'b0;
      s2_first <= 1'b0;
      s2_half <= 1'b0;
      s3_first <= 1'b0;
      s3_half <= 1'b0;
    end else begin
      s1_conservative <= second_due ? s1_conservative : reg_conservative;
      s2_first <= s1_first;
      s2_half <= lp_s1_half;
      s3_first <= s3_enter && s2_first;
      s3_half <= s2_half;
    end
  end

  always @(posedge clk) begin
    s1_size <= s0_size;
    s1_signed <= lq_rd_op[OP_SIGNED_BIT];
    s2_conservative <= s1_conservative;
    s2_unknown <= sq_s1_unknown;
    s2_cache <= s1_cache;
    s2_refused <= s1_cache && l1_req_valid && !l1_req_ready;
    s2_line <= lp_s1_line;
    s2_start <= lp_s1_start;
    s2_req_offset <= l1_req_addr[LINE_OFF_W-1:0];
    s2_size <= s1_size;
    s2_signed <= s1_signed;
    s3_conservative <= s2_conservative;
    s3_unknown <= s2_unknown;
    s3_cache <= s2_cache && !mdp_s2_wait;
    s3_refused <= s2_refused && !mdp_s2_wait;
    s3_pred <= mdp_s2_wait;
    held_pred <= s3_pred;
    s3_start <= s2_start;
    s3_req_offset <= s2_req_offset;
    s3_size <= s2_size;
    s3_signed <= s2_signed;
  end

  // previous cycle
  reg last_rp_pick;
  reg last_first_take;
  reg last_s1_first;
  reg [LQ_IDX_W-1:0] last_s1_idx;
  reg [ROB_POS_W-1:0] last_s1_rob;
  reg [LINE_W-1:0] last_s1_line2;
  reg [LINE_OFF_W-1:0] last_s1_end2;
  reg last_s3_outcome;
  reg [LQ_IDX_W-1:0] last_s3_idx;
  reg last_fwd_valid;
  reg last_fwd_sb;
  reg [ROB_POS_W-1:0] last_fwd_rob;
  reg accepted_1;
  reg accepted_2;

  always @(posedge clk) begin
    last_rp_pick <= rp_pick;
    last_first_take <= s0_take && s0_first;
    last_s1_first <= s1_first;
    last_s1_idx <= lp_s1_idx;
    last_s1_rob <= lp_s1_rob;
    last_s1_line2 <= lp_s1_line2;
    last_s1_end2 <= lp_s1_end2;
    last_s3_outcome <= s3_enter && !s2_first;
    last_s3_idx <= lp_s3_idx;
    last_fwd_valid <= lp_s2_fwd_valid;
    last_fwd_sb <= lp_s2_fwd_sb;
    last_fwd_rob <= lp_s2_fwd_rob;
  end

  // the l1d model drops the responses of requests taken before a reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_1 <= 1'b0;
      accepted_2 <= 1'b0;
    end else begin
      accepted_1 <= l1_accept;
      accepted_2 <= accepted_1;
    end
  end

  // s3 data of a pass that hit in the l1d, and the first half held for its second pass
  wire s3_hit = s3_cache && l1_rsp_valid && l1_rsp_status == L1_HIT;
  wire [DATA_W-1:0] s3_pass_data = l1_rsp_data >> (8 * (s3_start - s3_req_offset));
  reg held_hit;
  reg held_refused;
  reg held_unknown;
  reg [DATA_W-1:0] held_data;
  int held_count;

  always @(posedge clk) begin
    held_hit <= s3_hit;
    held_refused <= s3_refused;
    held_unknown <= s3_unknown;
    held_data <= s3_pass_data;
    held_count <= 64 - int'(s3_start);
  end

  wire [DATA_W-1:0] held_kept = held_count >= DW_BYTES ? held_data :
      held_data & ((64'd1 << (8 * held_count)) - 64'd1);
  wire [DATA_W-1:0] joined_data = held_kept | (s3_pass_data << (8 * held_count));
  wire [DATA_W-1:0] expect_data = extend(s3_half ? joined_data : s3_pass_data, s3_size, s3_signed);
  wire expect_hit = s3_hit && (!s3_half || held_hit);
  reg wb_expect_hit;
  reg [DATA_W-1:0] wb_expect_data;

  always @(posedge clk) begin
    wb_expect_hit  <= expect_hit;
    wb_expect_data <= expect_data;
  end

  // fills seen from s1 of the pass in s3 on
  localparam FILL_TAGS = 1 << MSHR_TAG_W;
  wire [FILL_TAGS-1:0] fill_now = fill_valid ? FILL_TAGS'(1) << fill_tag : '0;
  reg  [FILL_TAGS-1:0] fills_s2;
  reg  [FILL_TAGS-1:0] fills_s3;
  wire [FILL_TAGS-1:0] fills_seen = fills_s3 | fill_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fills_s2 <= '0;
      fills_s3 <= '0;
    end else begin
      fills_s2 <= fill_now;
      fills_s3 <= fills_s2 | fill_now;
    end
  end

  // reset values
  a_reset_quiet :
  assert property (@(posedge clk) !running |-> !la_ready && !lp_s1_valid && !lp_s0_bounce &&
                   !l1_req_valid && !lp_s2_wr && !lp_s3_valid && !wb_valid &&
                   !lp_ev_forward && !lp_ev_replay)
  else $error("ldpipe: a ready or valid output is high in reset");

  // address port
  a_la_ready_register :
  assert property (@(posedge clk) disable iff (!rst_n)
                   running |-> la_ready == (!last_rp_pick && !last_first_take))
  else $error("ldpipe: la_ready does not follow the previous cycle's replay pick and first pass");

  a_la_ready_reissue :
  assert property (@(posedge clk) disable iff (!rst_n) rp_s0_valid |-> !la_ready)
  else $error("ldpipe: la_ready high in the S0 cycle of a reissue");

  a_la_ready_second :
  assert property (@(posedge clk) disable iff (!rst_n) second_due |-> !la_ready)
  else $error("ldpipe: la_ready high in the S0 cycle of a second pass");

  a_s0_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s0_idx == (second_due ? lp_s1_idx : rp_s0_valid ? rp_s0_idx : la_idx))
  else $error("ldpipe: S0 reads the wrong LQ entry");

  a_bounce :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s0_bounce == (second_due && rp_s0_valid))
  else $error("ldpipe: bounce raised without a reissue meeting a second pass, or missing");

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
  assert property (@(posedge clk) disable iff (!rst_n) running |-> lp_s3_valid == last_s3_outcome)
  else $error("ldpipe: S3 outcome does not match S2, or a first pass reports one");

  // line-crossing loads in two passes
  a_half_marks_second :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s1_valid |-> lp_s1_half == last_second)
  else $error("ldpipe: S1 half flag does not mark the second pass");

  a_second_follows_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_first && !s1_kill |=> s1_second && lp_s1_idx == last_s1_idx &&
                   lp_s1_rob == last_s1_rob)
  else $error("ldpipe: the second pass does not follow its first pass on the same pipe");

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) s1_second |-> last_s1_first)
  else $error("ldpipe: a second pass without a first pass in the cycle before");

  a_first_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_first |-> lp_s1_search && lp_s1_end == LINE_LAST)
  else $error("ldpipe: the first half does not run to the end of its line");

  a_second_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_second |-> lp_s1_split && lp_s1_search && lp_s1_line == last_s1_line2 &&
                   lp_s1_start == '0 && lp_s1_end == last_s1_end2)
  else $error("ldpipe: the second half is not [0, end2] of the second line");

  a_port_split :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s1_valid && last_from_port |-> lp_s1_split == (port_cross && !last_fault) &&
                   lp_s1_search == !last_fault && lp_s1_line == port_line &&
                   lp_s1_start == port_start)
  else $error("ldpipe: S1 range or split flag differs from the address port transfer");

  a_port_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s1_valid && last_from_port && lp_s1_split |->
                   lp_s1_line2 == port_line2 && lp_s1_end2 == port_end2)
  else $error("ldpipe: second line or end2 of a port transfer is wrong");

  a_reissue_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s1_valid && !last_from_port && !last_second |->
                   lp_s1_split == last_rd_split &&
                   (!lp_s1_split || lp_s1_line2 == last_rd_line2 && lp_s1_end2 == last_rd_end2))
  else $error("ldpipe: a reissue does not take its halves from the LQ");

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
  assert property (@(posedge clk) disable iff (!rst_n) running |-> l1_rsp_valid == accepted_2)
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

  a_s2_line :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s2_wr |-> lp_s2_line == s2_line)
  else $error("ldpipe: S2 line is not the line its pass searched");

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n) lp_s2_fwd_sb |-> lp_s2_fwd_valid && lp_s2_wr)
  else $error("ldpipe: SB forward recorded without a forward");

  // the source recorded by the second pass stands for the whole load
  wire first_fwd_older = rob_older(last_fwd_rob, sq_s2_rob);
  wire [ROB_POS_W-1:0] older_fwd_rob = first_fwd_older ? last_fwd_rob : sq_s2_rob;

  a_split_forward_both :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s2_wr && s2_half && lp_s2_fwd_valid |-> last_fwd_valid)
  else $error("ldpipe: a split load recorded as forwarded though its first half was not");

  a_split_forward_sb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s2_wr && s2_half && lp_s2_fwd_valid && last_fwd_sb |-> lp_s2_fwd_sb)
  else $error("ldpipe: a split load lost the store buffer source of its first half");

  a_split_forward_rob :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s2_wr && s2_half && lp_s2_fwd_valid && !lp_s2_fwd_sb |->
                   lp_s2_fwd_rob == older_fwd_rob)
  else $error("ldpipe: a split load does not record the older of its two forwarding stores");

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

  // a replay that is ready at once is counted as a miss when its fill has already come
  a_replay_wait_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_ev_replay |-> lp_ev_wait == lp_s3_wait ||
                   lp_s3_wait == WAIT_NONE && lp_ev_wait == WAIT_FILL)
  else $error("ldpipe: replay event with a wrong wait kind");

  a_pred_wait_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && !lp_s3_done && lp_s3_wait == WAIT_PRED |->
                   s3_pred || (s3_half && held_pred))
  else $error("ldpipe: predicted wait without a prediction in S2");

  a_first_then_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_first && !s3_kill |-> !lp_s3_valid ##1 lp_s3_valid && s3_half &&
                   lp_s3_idx == last_s3_idx)
  else $error("ldpipe: the outcome of a split load is not reported once, by its second pass");

  // a half refused by the l1d replays the whole load, with the first half's wait ahead
  a_split_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && s3_half && (held_refused || s3_refused) |-> !lp_s3_done)
  else $error("ldpipe: a split load completed though one half was refused by the L1D");

  a_split_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && s3_half && held_refused |-> lp_s3_wait == WAIT_NONE)
  else $error("ldpipe: a split load whose first half was refused waits on something else");

  a_split_hits_join :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && s3_half && expect_hit |-> lp_s3_done)
  else $error("ldpipe: a split load with two L1D hits did not complete");

  // a fill already seen would never wake the load, for either half
  a_fill_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && !lp_s3_done && lp_s3_wait == WAIT_FILL |->
                   !fills_seen[lp_s3_wait_arg[MSHR_TAG_W-1:0]])
  else $error("ldpipe: a load waits for a fill that it has already seen");

  a_any_fill_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && !lp_s3_done && lp_s3_wait == WAIT_ANY_FILL |-> fills_seen == '0)
  else $error("ldpipe: a load waits for any fill though it has seen one");

  // speculation
  a_conservative_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && s3_conservative && (s3_unknown || s3_half && held_unknown) |->
                   !lp_s3_done)
  else $error("ldpipe: a load completed past an unknown older address in conservative mode");

  a_conservative_addr_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && s3_conservative && (s3_half ? held_unknown : s3_unknown) |->
                   lp_s3_wait == WAIT_ADDR)
  else $error("ldpipe: a load that found an unknown older address does not wait for it");

  a_speculative_no_addr_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lp_s3_valid && !s3_conservative |-> lp_s3_done || lp_s3_wait != WAIT_ADDR)
  else $error("ldpipe: a load waits for older addresses out of conservative mode");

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

  a_writeback_hit_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid && wb_expect_hit |-> !wb_exc && wb_data == wb_expect_data)
  else $error("ldpipe: data of a load that hit in the L1D is not the bytes of its halves");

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
    .lq_rd_split(lq_rd_split),
    .lq_rd_line2(lq_rd_line2),
    .lq_rd_end2(lq_rd_end2),
    .lp_s0_bounce(lp_s0_bounce),
    .lp_s1_valid(lp_s1_valid),
    .lp_s1_search(lp_s1_search),
    .lp_s1_idx(lp_s1_idx),
    .lp_s1_line(lp_s1_line),
    .lp_s1_start(lp_s1_start),
    .lp_s1_end(lp_s1_end),
    .lp_s1_mask(lp_s1_mask),
    .lp_s1_mask_lo(lp_s1_mask_lo),
    .lp_s1_split(lp_s1_split),
    .lp_s1_line2(lp_s1_line2),
    .lp_s1_end2(lp_s1_end2),
    .lp_s1_half(lp_s1_half),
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
    .lp_s2_line(lp_s2_line),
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
    .lp_s3_rob(lp_s3_rob),
    .mdp_s2_wait(mdp_s2_wait)
);
