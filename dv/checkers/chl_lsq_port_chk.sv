module chl_lsq_port_chk (
    clk,
    rst_n,
    dp_valid,
    dp_ready,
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
    dp_ld0_idx,
    dp_ld1_idx,
    dp_sq0_idx,
    dp_sq1_idx,
    la0_valid,
    la0_ready,
    la0_idx,
    la0_addr,
    la0_ppn2,
    la0_fault,
    la0_cause,
    la1_valid,
    la1_ready,
    la1_idx,
    la1_addr,
    la1_ppn2,
    la1_fault,
    la1_cause,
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
    wb0_valid,
    wb0_rob,
    wb0_idx,
    wb0_data,
    wb0_exc,
    wb0_cause,
    wb1_valid,
    wb1_rob,
    wb1_idx,
    wb1_data,
    wb1_exc,
    wb1_cause,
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
    fr_valid,
    fr_rob,
    fr_cause,
    fl_valid,
    fl_rob,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    rob_head,
    l1ld0_req_valid,
    l1ld0_req_ready,
    l1ld0_req_addr,
    l1ld0_req_size,
    l1ld0_rsp_valid,
    l1ld0_rsp_status,
    l1ld0_rsp_tag,
    l1ld0_rsp_data,
    l1ld1_req_valid,
    l1ld1_req_ready,
    l1ld1_req_addr,
    l1ld1_req_size,
    l1ld1_rsp_valid,
    l1ld1_rsp_status,
    l1ld1_rsp_tag,
    l1ld1_rsp_data,
    l1fill_valid,
    l1fill_tag,
    l1st0_valid,
    l1st0_ready,
    l1st0_addr,
    l1st0_data,
    l1st0_mask,
    l1st1_valid,
    l1st1_ready,
    l1st1_addr,
    l1st1_data,
    l1st1_mask,
    l1at_req_valid,
    l1at_req_ready,
    l1at_req_kind,
    l1at_req_fn,
    l1at_req_addr,
    l1at_req_size,
    l1at_req_data,
    l1at_rsp_valid,
    l1at_rsp_data,
    l1at_rsp_err,
    l1at_rsp_sc_fail,
    coh_valid,
    coh_ready,
    coh_line,
    coh_kind,
    reg_req_valid,
    reg_req_ready,
    reg_req_addr,
    reg_req_write,
    reg_req_wdata,
    reg_rsp_valid,
    reg_rsp_rdata
);
  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter MDP_EN = 1;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"
  `include "chl_age.vh"

  input clk;
  input rst_n;

  // dispatch
  input dp_valid;
  input dp_ready;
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
  input [LQ_IDX_W-1:0] dp_ld0_idx;
  input [LQ_IDX_W-1:0] dp_ld1_idx;
  input [SQ_IDX_W-1:0] dp_sq0_idx;
  input [SQ_IDX_W-1:0] dp_sq1_idx;

  // load address
  input la0_valid;
  input la0_ready;
  input [LQ_IDX_W-1:0] la0_idx;
  input [PA_W-1:0] la0_addr;
  input [PPN_W-1:0] la0_ppn2;
  input la0_fault;
  input [CAUSE_W-1:0] la0_cause;
  input la1_valid;
  input la1_ready;
  input [LQ_IDX_W-1:0] la1_idx;
  input [PA_W-1:0] la1_addr;
  input [PPN_W-1:0] la1_ppn2;
  input la1_fault;
  input [CAUSE_W-1:0] la1_cause;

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

  // load writeback
  input wb0_valid;
  input [ROB_POS_W-1:0] wb0_rob;
  input [LQ_IDX_W-1:0] wb0_idx;
  input [DATA_W-1:0] wb0_data;
  input wb0_exc;
  input [CAUSE_W-1:0] wb0_cause;
  input wb1_valid;
  input [ROB_POS_W-1:0] wb1_rob;
  input [LQ_IDX_W-1:0] wb1_idx;
  input [DATA_W-1:0] wb1_data;
  input wb1_exc;
  input [CAUSE_W-1:0] wb1_cause;

  // sq completion
  input cpl0_valid;
  input [ROB_POS_W-1:0] cpl0_rob;
  input cpl0_exc;
  input [CAUSE_W-1:0] cpl0_cause;
  input [DATA_W-1:0] cpl0_data;
  input cpl1_valid;
  input [ROB_POS_W-1:0] cpl1_rob;
  input cpl1_exc;
  input [CAUSE_W-1:0] cpl1_cause;
  input [DATA_W-1:0] cpl1_data;

  // flush request, flush, commit
  input fr_valid;
  input [ROB_POS_W-1:0] fr_rob;
  input [FLUSH_CAUSE_W-1:0] fr_cause;
  input fl_valid;
  input [ROB_POS_W-1:0] fl_rob;
  input cm_valid;
  input cm_ready;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input [ROB_POS_W-1:0] rob_head;

  // l1d load ports
  input l1ld0_req_valid;
  input l1ld0_req_ready;
  input [PA_W-1:0] l1ld0_req_addr;
  input [SIZE_W-1:0] l1ld0_req_size;
  input l1ld0_rsp_valid;
  input [L1_STATUS_W-1:0] l1ld0_rsp_status;
  input [MSHR_TAG_W-1:0] l1ld0_rsp_tag;
  input [DATA_W-1:0] l1ld0_rsp_data;
  input l1ld1_req_valid;
  input l1ld1_req_ready;
  input [PA_W-1:0] l1ld1_req_addr;
  input [SIZE_W-1:0] l1ld1_req_size;
  input l1ld1_rsp_valid;
  input [L1_STATUS_W-1:0] l1ld1_rsp_status;
  input [MSHR_TAG_W-1:0] l1ld1_rsp_tag;
  input [DATA_W-1:0] l1ld1_rsp_data;
  input l1fill_valid;
  input [MSHR_TAG_W-1:0] l1fill_tag;

  // l1d store lanes
  input l1st0_valid;
  input l1st0_ready;
  input [DW_W-1:0] l1st0_addr;
  input [DATA_W-1:0] l1st0_data;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  input l1st1_ready;
  input [DW_W-1:0] l1st1_addr;
  input [DATA_W-1:0] l1st1_data;
  input [DW_BYTES-1:0] l1st1_mask;

  // l1d atomic port
  input l1at_req_valid;
  input l1at_req_ready;
  input [ATOM_KIND_W-1:0] l1at_req_kind;
  input [AMO_FN_W-1:0] l1at_req_fn;
  input [PA_W-1:0] l1at_req_addr;
  input [SIZE_W-1:0] l1at_req_size;
  input [DATA_W-1:0] l1at_req_data;
  input l1at_rsp_valid;
  input [DATA_W-1:0] l1at_rsp_data;
  input l1at_rsp_err;
  input l1at_rsp_sc_fail;

  // coherence
  input coh_valid;
  input coh_ready;
  input [LINE_W-1:0] coh_line;
  input coh_kind;

  // registers
  input reg_req_valid;
  input reg_req_ready;
  input [REG_ADDR_W-1:0] reg_req_addr;
  input reg_req_write;
  input [REG_DATA_W-1:0] reg_req_wdata;
  input reg_rsp_valid;
  input [REG_DATA_W-1:0] reg_rsp_rdata;

  // queue shadow, kept from the port transfers alone
  reg lq_live[LQ_ENTRIES];
  reg [ROB_POS_W-1:0] lq_rob[LQ_ENTRIES];
  reg lq_addr[LQ_ENTRIES];
  reg lq_wb[LQ_ENTRIES];
  reg [SIZE_W-1:0] lq_size[LQ_ENTRIES];
  reg lq_split[LQ_ENTRIES];
  integer lq_t_addr[LQ_ENTRIES];
  reg sq_live[SQ_ENTRIES];
  reg [ROB_POS_W-1:0] sq_rob[SQ_ENTRIES];
  reg [KIND_W-1:0] sq_kind[SQ_ENTRIES];
  reg [OP_W-1:0] sq_op[SQ_ENTRIES];
  reg sq_sent[SQ_ENTRIES];
  reg [SIZE_W-1:0] sq_size[SQ_ENTRIES];
  reg sq_addr[SQ_ENTRIES];
  reg sq_data[SQ_ENTRIES];
  reg sq_fault[SQ_ENTRIES];
  reg sq_cpl[SQ_ENTRIES];
  reg sq_exc[SQ_ENTRIES];
  reg [1:0] sq_dws[SQ_ENTRIES];
  integer sq_t_addr[SQ_ENTRIES];
  integer sq_t_data[SQ_ENTRIES];
  integer lq_head;
  integer lq_tail;
  integer lq_count;
  integer sq_head;
  integer sq_tail;
  integer sq_count;
  integer sq_hold;
  integer sb_used;
  integer now;
  reg coalesce_off;
  reg sb_exact;
  reg sb_tracked;
  reg atom_held;
  integer atom_out;

  function automatic integer lq_next(input integer i, input integer k);
    lq_next = (i + k) % LQ_ENTRIES;
  endfunction

  function automatic integer sq_next(input integer i, input integer k);
    sq_next = (i + k) % SQ_ENTRIES;
  endfunction

  function automatic integer sq_find(input [ROB_POS_W-1:0] pos);
    integer i;
    begin
      sq_find = -1;
      for (i = 0; i < SQ_ENTRIES; i = i + 1) if (sq_live[i] && sq_rob[i] == pos) sq_find = i;
    end
  endfunction

  // a live load that has its address, so a killed load that came back is not taken for its old self
  function automatic lq_holds(input [ROB_POS_W-1:0] pos);
    integer i;
    begin
      lq_holds = 1'b0;
      for (i = 0; i < LQ_ENTRIES; i = i + 1) if (lq_live[i] && lq_addr[i] && lq_rob[i] == pos) lq_holds = 1'b1;
    end
  endfunction

  function automatic lq_result_ok(input integer idx, input [ROB_POS_W-1:0] pos);
    lq_result_ok = idx < LQ_ENTRIES && lq_live[idx] && lq_rob[idx] == pos && !lq_wb[idx] && lq_addr[idx] &&
        now >= lq_t_addr[idx] + (lq_split[idx] ? 5 : 4);
  endfunction

  function automatic crosses(input [PA_W-1:0] addr, input [SIZE_W-1:0] size);
    crosses = addr[LINE_OFF_W-1:0] + (1 << size) > (1 << LINE_OFF_W);
  endfunction

  function automatic sq_result_live(input [ROB_POS_W-1:0] pos);
    integer e;
    begin
      e = sq_find(pos);
      sq_result_live = e >= 0 && !sq_cpl[e];
    end
  endfunction

  // address and data present, or the address alone for an op that takes an exception there
  function automatic sq_result_ok(input [ROB_POS_W-1:0] pos, input exc);
    integer e;
    begin
      e = sq_find(pos);
      sq_result_ok = 1'b1;
      if (e >= 0 && (sq_kind[e] == KIND_STORE || sq_kind[e] == KIND_SC || sq_kind[e] == KIND_AMO))
        sq_result_ok = sq_addr[e] && (sq_data[e] || sq_fault[e] || exc);
      if (e >= 0 && sq_kind[e] == KIND_LR) sq_result_ok = sq_addr[e];
    end
  endfunction

  function automatic sq_result_time_ok(input [ROB_POS_W-1:0] pos, input exc);
    integer e;
    begin
      e = sq_find(pos);
      sq_result_time_ok = 1'b1;
      if (e >= 0 && sq_addr[e] && now < sq_t_addr[e] + 3) sq_result_time_ok = 1'b0;
      if (e >= 0 && sq_data[e] && !exc && now < sq_t_data[e] + 2) sq_result_time_ok = 1'b0;
    end
  endfunction

  function automatic youngest_before(input [ROB_POS_W-1:0] pos);
    begin
      youngest_before = 1'b1;
      if (lq_count > 0 && !rob_older(lq_rob[lq_next(lq_tail, LQ_ENTRIES - 1)], pos))
        youngest_before = 1'b0;
      if (sq_count > 0 && !rob_older(sq_rob[sq_next(sq_tail, SQ_ENTRIES - 1)], pos))
        youngest_before = 1'b0;
    end
  endfunction

  // LR, SC, AMOs and fences execute only as the SQ head at the ROB head, some of them with the store buffer empty
  function automatic head_ready(input integer e);
    head_ready = sq_count > 0 && e == sq_head && sq_live[e] && sq_rob[e] == rob_head &&
        (!sb_tracked || sb_used == 0 || sq_kind[e] == KIND_FENCE_TSO ||
         (sq_kind[e] == KIND_FENCE && !sq_op[e][OP_PRED_W_BIT]));
  endfunction

  // a fence, or an atomic without an exception, completes on cpl0 only after it has executed
  function automatic sq_cpl_order_ok(input [ROB_POS_W-1:0] pos, input exc, input port1);
    integer e;
    begin
      e = sq_find(pos);
      sq_cpl_order_ok = 1'b1;
      if (e >= 0 && (sq_kind[e] == KIND_FENCE || sq_kind[e] == KIND_FENCE_TSO)) sq_cpl_order_ok = head_ready(e) && !port1;
      if (e >= 0 && !exc && (sq_kind[e] == KIND_LR || sq_kind[e] == KIND_SC || sq_kind[e] == KIND_AMO))
        sq_cpl_order_ok = head_ready(e) && sq_sent[e] && !port1;
    end
  endfunction

  function automatic sq_kind_ok(input [OP_W-1:0] op);
    sq_kind_ok = op[OP_KIND_LSB+:KIND_W] >= KIND_STORE && op[OP_KIND_LSB+:KIND_W] <= KIND_FENCE_TSO;
  endfunction

  reg wb0_ok;
  reg wb1_ok;
  reg cpl0_live;
  reg cpl1_live;
  reg cpl0_ok;
  reg cpl1_ok;
  reg cpl0_time_ok;
  reg cpl1_time_ok;
  reg la0_ok;
  reg la1_ok;
  reg sa_ok;
  reg sd_ok;
  reg group_ok;
  reg idx_ok;
  reg exp_dp_ready;
  reg commit_ok;
  reg commit_flush_ok;
  reg head_atomic_flush;
  reg atom_fresh;
  reg atom_req_ok;
  reg atom_req_again;
  reg cpl0_order_ok;
  reg cpl1_order_ok;
  reg fr_live;
  reg fr_cleared;
  reg flush_all;
  integer lq_left;
  integer sq_left;

  always_comb begin : checks
    integer i;
    integer e;
    e = 0;
    wb0_ok = lq_result_ok(wb0_idx, wb0_rob);
    wb1_ok = lq_result_ok(wb1_idx, wb1_rob);
    cpl0_live = sq_result_live(cpl0_rob);
    cpl1_live = sq_result_live(cpl1_rob);
    cpl0_ok = sq_result_ok(cpl0_rob, cpl0_exc);
    cpl1_ok = sq_result_ok(cpl1_rob, cpl1_exc);
    cpl0_time_ok = sq_result_time_ok(cpl0_rob, cpl0_exc);
    cpl1_time_ok = sq_result_time_ok(cpl1_rob, cpl1_exc);
    la0_ok = la0_idx < LQ_ENTRIES && lq_live[la0_idx] && !lq_addr[la0_idx];
    la1_ok = la1_idx < LQ_ENTRIES && lq_live[la1_idx] && !lq_addr[la1_idx] &&
        !(la0_valid && la0_idx == la1_idx);
    sa_ok = sa_idx < SQ_ENTRIES && sq_live[sa_idx] && !sq_addr[sa_idx] &&
        sq_kind[sa_idx] != KIND_FENCE && sq_kind[sa_idx] != KIND_FENCE_TSO;
    sd_ok = sd_idx < SQ_ENTRIES && sq_live[sd_idx] && !sq_data[sd_idx] &&
        (sq_kind[sd_idx] == KIND_STORE || sq_kind[sd_idx] == KIND_SC || sq_kind[sd_idx] == KIND_AMO);

    group_ok = 1'b1;
    if (dp_ld0_valid && !youngest_before(dp_ld0_rob)) group_ok = 1'b0;
    if (dp_sq0_valid && !youngest_before(dp_sq0_rob)) group_ok = 1'b0;
    if (dp_ld1_valid && !rob_older(dp_ld0_rob, dp_ld1_rob)) group_ok = 1'b0;
    if (dp_sq1_valid && !rob_older(dp_sq0_rob, dp_sq1_rob)) group_ok = 1'b0;
    if (dp_ld0_valid && dp_ld0_op[OP_KIND_LSB+:KIND_W] != KIND_LOAD) group_ok = 1'b0;
    if (dp_ld1_valid && dp_ld1_op[OP_KIND_LSB+:KIND_W] != KIND_LOAD) group_ok = 1'b0;
    if (dp_sq0_valid && !sq_kind_ok(dp_sq0_op)) group_ok = 1'b0;
    if (dp_sq1_valid && !sq_kind_ok(dp_sq1_op)) group_ok = 1'b0;
    if (dp_ld1_valid && !dp_ld0_valid) group_ok = 1'b0;
    if (dp_sq1_valid && !dp_sq0_valid) group_ok = 1'b0;

    idx_ok = dp_ld0_idx == lq_tail && dp_ld1_idx == lq_next(lq_tail, 1) &&
        dp_sq0_idx == sq_tail && dp_sq1_idx == sq_next(sq_tail, 1);
    exp_dp_ready = (LQ_ENTRIES - lq_count >= 2) && (SQ_ENTRIES - sq_count - sq_hold >= 2);

    commit_ok = cm_ld_cnt <= 2 && cm_sq_cnt <= 2 && cm_ld_cnt <= lq_count && cm_sq_cnt <= sq_count;
    commit_flush_ok = 1'b1;
    for (i = 0; i < 2; i = i + 1) begin
      if (i < cm_ld_cnt && i < lq_count) begin
        e = lq_next(lq_head, i);
        if (!lq_wb[e]) commit_ok = 1'b0;
        if (fl_valid && !rob_older(lq_rob[e], fl_rob)) commit_flush_ok = 1'b0;
      end
      if (i < cm_sq_cnt && i < sq_count) begin
        e = sq_next(sq_head, i);
        if (!sq_cpl[e] || (sq_kind[e] == KIND_STORE && sq_exc[e])) commit_ok = 1'b0;
        if (fl_valid && !rob_older(sq_rob[e], fl_rob)) commit_flush_ok = 1'b0;
      end
    end

    head_atomic_flush = 1'b0;
    for (i = 0; i < SQ_ENTRIES; i = i + 1)
      if (sq_live[i] && (sq_kind[i] == KIND_SC || sq_kind[i] == KIND_AMO) && sq_rob[i] == rob_head &&
          !rob_older(sq_rob[i], fl_rob) && !(sq_cpl[i] && sq_exc[i]) &&
          !(cpl0_valid && cpl0_exc && cpl0_rob == sq_rob[i]) && !(cpl1_valid && cpl1_exc && cpl1_rob == sq_rob[i]))
        head_atomic_flush = 1'b1;

    sb_tracked = (!SB_COALESCE || coalesce_off) && sb_exact;
    atom_fresh = l1at_req_valid && !atom_held;
    atom_req_ok = head_ready(sq_head) && sq_addr[sq_head] && !sq_fault[sq_head] &&
        (sq_kind[sq_head] == KIND_LR || sq_data[sq_head]) &&
        ((sq_kind[sq_head] == KIND_LR && l1at_req_kind == ATOM_LR) ||
         (sq_kind[sq_head] == KIND_SC && l1at_req_kind == ATOM_SC) ||
         (sq_kind[sq_head] == KIND_AMO && l1at_req_kind == ATOM_AMO));
    atom_req_again = sq_count > 0 && sq_sent[sq_head];
    cpl0_order_ok = sq_cpl_order_ok(cpl0_rob, cpl0_exc, 1'b0);
    cpl1_order_ok = sq_cpl_order_ok(cpl1_rob, cpl1_exc, 1'b1);

    fr_live = lq_holds(fr_rob);
    fr_cleared = fl_valid && !rob_older(fr_rob, fl_rob);
    lq_left = lq_count - ((cm_valid && cm_ready) ? cm_ld_cnt : 0);
    sq_left = sq_count - ((cm_valid && cm_ready) ? cm_sq_cnt : 0);
    flush_all = fl_valid &&
        (lq_left <= 0 || !rob_older(lq_rob[lq_next(lq_head, lq_count - lq_left)], fl_rob)) &&
        (sq_left <= 0 || !rob_older(sq_rob[sq_next(sq_head, sq_count - sq_left)], fl_rob));
  end

  // shadow update, in the order commit, flush, allocation
  always @(posedge clk or negedge rst_n) begin : shadow
    integer i;
    integer e;
    integer k;
    integer first;
    integer last;
    if (!rst_n) begin
      for (i = 0; i < LQ_ENTRIES; i = i + 1) begin
        lq_live[i] = 1'b0;
        lq_addr[i] = 1'b0;
        lq_wb[i] = 1'b0;
      end
      for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
        sq_live[i] = 1'b0;
        sq_cpl[i] = 1'b0;
      end
      lq_head = 0;
      lq_tail = 0;
      lq_count = 0;
      sq_head = 0;
      sq_tail = 0;
      sq_count = 0;
      sq_hold = 0;
      sb_used = 0;
      now = 0;
      coalesce_off = 1'b0;
      sb_exact = 1'b1;
      atom_held = 1'b0;
      atom_out = 0;
    end else begin
      if (wb0_valid && wb0_ok) lq_wb[wb0_idx] = 1'b1;
      if (wb1_valid && wb1_ok) lq_wb[wb1_idx] = 1'b1;
      e = sq_find(cpl0_rob);
      if (cpl0_valid && e >= 0) begin
        sq_cpl[e] = 1'b1;
        sq_exc[e] = cpl0_exc;
      end
      e = sq_find(cpl1_rob);
      if (cpl1_valid && e >= 0) begin
        sq_cpl[e] = 1'b1;
        sq_exc[e] = cpl1_exc;
      end

      if (la0_valid && la0_ready && la0_idx < LQ_ENTRIES) begin
        lq_addr[la0_idx] = 1'b1;
        lq_t_addr[la0_idx] = now;
        lq_split[la0_idx] = !la0_fault && crosses(la0_addr, lq_size[la0_idx]);
      end
      if (la1_valid && la1_ready && la1_idx < LQ_ENTRIES) begin
        lq_addr[la1_idx] = 1'b1;
        lq_t_addr[la1_idx] = now;
        lq_split[la1_idx] = !la1_fault && crosses(la1_addr, lq_size[la1_idx]);
      end
      if (sa_valid && sa_ready && sa_idx < SQ_ENTRIES) begin
        sq_addr[sa_idx] = 1'b1;
        sq_fault[sa_idx] = sa_fault;
        sq_t_addr[sa_idx] = now;
        first = sa_addr[DW_OFF_W+:DW_IN_LINE_W];
        last = (sa_addr[LINE_OFF_W-1:0] + (1 << sq_size[sa_idx]) - 1) >> DW_OFF_W;
        sq_dws[sa_idx] = (last > first) ? 2'd2 : 2'd1;
      end
      if (sd_valid && sd_ready && sd_idx < SQ_ENTRIES) begin
        sq_data[sd_idx] = 1'b1;
        sq_t_data[sd_idx] = now;
      end
      if (atom_fresh && sq_count > 0) sq_sent[sq_head] = 1'b1;
      atom_held = l1at_req_valid && !l1at_req_ready;
      if (l1at_req_valid && l1at_req_ready) atom_out = atom_out + 1;
      if (l1at_rsp_valid && atom_out > 0) atom_out = atom_out - 1;

      sq_hold = 0;
      if (cm_valid && cm_ready) begin
        for (k = 0; k < cm_ld_cnt && lq_count > 0; k = k + 1) begin
          lq_live[lq_head] = 1'b0;
          lq_head = lq_next(lq_head, 1);
          lq_count = lq_count - 1;
        end
        for (k = 0; k < cm_sq_cnt && sq_count > 0; k = k + 1) begin
          if (sq_kind[sq_head] == KIND_STORE) sb_used = sb_used + sq_dws[sq_head];
          if (sq_kind[sq_head] == KIND_STORE && SB_COALESCE && !coalesce_off) sb_exact = 1'b0;
          sq_live[sq_head] = 1'b0;
          sq_head = sq_next(sq_head, 1);
          sq_count = sq_count - 1;
          sq_hold = sq_hold + 1;
        end
      end
      if (l1st0_valid && l1st0_ready) sb_used = sb_used - 1;
      if (l1st1_valid && l1st1_ready) sb_used = sb_used - 1;
      if (sb_used < 0) sb_used = 0;

      // a merge leaves the count above the entries in use, until the buffer has drained
      if (sb_used == 0) sb_exact = 1'b1;

      if (fl_valid) begin
        while (lq_count > 0 && !rob_older(lq_rob[lq_next(lq_tail, LQ_ENTRIES - 1)], fl_rob)) begin
          lq_tail = lq_next(lq_tail, LQ_ENTRIES - 1);
          lq_live[lq_tail] = 1'b0;
          lq_count = lq_count - 1;
        end
        while (sq_count > 0 && !rob_older(sq_rob[sq_next(sq_tail, SQ_ENTRIES - 1)], fl_rob)) begin
          sq_tail = sq_next(sq_tail, SQ_ENTRIES - 1);
          sq_live[sq_tail] = 1'b0;
          sq_count = sq_count - 1;
        end
      end

      if (dp_valid && dp_ready && !fl_valid) begin
        if (dp_ld0_valid) begin
          lq_live[lq_tail] = 1'b1;
          lq_rob[lq_tail] = dp_ld0_rob;
          lq_size[lq_tail] = dp_ld0_op[OP_SIZE_LSB+:SIZE_W];
          lq_addr[lq_tail] = 1'b0;
          lq_wb[lq_tail] = 1'b0;
          lq_tail = lq_next(lq_tail, 1);
          lq_count = lq_count + 1;
        end
        if (dp_ld1_valid) begin
          lq_live[lq_tail] = 1'b1;
          lq_rob[lq_tail] = dp_ld1_rob;
          lq_size[lq_tail] = dp_ld1_op[OP_SIZE_LSB+:SIZE_W];
          lq_addr[lq_tail] = 1'b0;
          lq_wb[lq_tail] = 1'b0;
          lq_tail = lq_next(lq_tail, 1);
          lq_count = lq_count + 1;
        end
        for (k = 0; k < 2; k = k + 1) begin
          if (k == 0 ? dp_sq0_valid : dp_sq1_valid) begin
            sq_live[sq_tail] = 1'b1;
            sq_rob[sq_tail] = k == 0 ? dp_sq0_rob : dp_sq1_rob;
            sq_kind[sq_tail] = k == 0 ? dp_sq0_op[OP_KIND_LSB+:KIND_W] : dp_sq1_op[OP_KIND_LSB+:KIND_W];
            sq_op[sq_tail] = k == 0 ? dp_sq0_op : dp_sq1_op;
            sq_sent[sq_tail] = 1'b0;
            sq_size[sq_tail] = k == 0 ? dp_sq0_op[OP_SIZE_LSB+:SIZE_W] : dp_sq1_op[OP_SIZE_LSB+:SIZE_W];
            sq_addr[sq_tail] = 1'b0;
            sq_data[sq_tail] = 1'b0;
            sq_fault[sq_tail] = 1'b0;
            sq_cpl[sq_tail] = 1'b0;
            sq_exc[sq_tail] = 1'b0;
            sq_dws[sq_tail] = 2'd1;
            sq_tail = sq_next(sq_tail, 1);
            sq_count = sq_count + 1;
          end
        end
      end

      if (reg_req_valid && reg_req_ready && reg_req_write && reg_req_addr == REG_CTRL)
        coalesce_off = reg_req_wdata[CTRL_COALESCE_DISABLE_BIT];
      now = now + 1;
    end
  end

  // reset
  assert property (@(posedge clk) !rst_n |-> !dp_ready && !la0_ready && !la1_ready && !sa_ready &&
                   !sd_ready && !cm_ready && !coh_ready && !reg_req_ready)
  else tb_pkg::fail("a ready is high during reset");

  assert property (@(posedge clk) !rst_n |-> !wb0_valid && !wb1_valid && !cpl0_valid && !cpl1_valid &&
                   !fr_valid && !l1ld0_req_valid && !l1ld1_req_valid && !l1st0_valid && !l1st1_valid &&
                   !l1at_req_valid && !reg_rsp_valid)
  else tb_pkg::fail("a valid output is high during reset");

  assert property (@(posedge clk) $rose(rst_n) |=> dp_ready && la0_ready && la1_ready && sa_ready &&
                   sd_ready && cm_ready && coh_ready && reg_req_ready)
  else tb_pkg::fail("a ready is low in the first cycle after reset");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> sa_ready && sd_ready &&
                   coh_ready && reg_req_ready)
  else tb_pkg::fail("sa_ready, sd_ready, coh_ready or reg_req_ready low after reset");

  // dispatch
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> !dp_valid)
  else tb_pkg::fail("dp_valid high in a flush cycle");

  assert property (@(posedge clk) disable iff (!rst_n) dp_valid |-> group_ok)
  else tb_pkg::fail("dispatch group out of order, slot 1 without slot 0, or wrong op kind");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> idx_ok)
  else tb_pkg::fail("dp_ld/dp_sq index outputs differ from the queue tails");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> dp_ready == exp_dp_ready)
  else tb_pkg::fail("dp_ready differs from two free LQ and two free SQ entries");

  // addresses and store data
  assert property (@(posedge clk) disable iff (!rst_n) la0_valid && la0_ready |-> la0_ok)
  else tb_pkg::fail("load address on la0 for an LQ entry that is free or has its address");

  assert property (@(posedge clk) disable iff (!rst_n) la1_valid && la1_ready |-> la1_ok)
  else tb_pkg::fail("load address on la1 for an LQ entry that is free or has its address");

  assert property (@(posedge clk) disable iff (!rst_n) sa_valid && sa_ready |-> sa_ok)
  else tb_pkg::fail("store address for an SQ entry that does not expect one");

  assert property (@(posedge clk) disable iff (!rst_n) sd_valid && sd_ready |-> sd_ok)
  else tb_pkg::fail("store data for an SQ entry that does not expect it");

  // writeback and completion
  assert property (@(posedge clk) disable iff (!rst_n) wb0_valid |-> wb0_ok)
  else tb_pkg::fail("wb0 for a load that is not live or was written back already");

  assert property (@(posedge clk) disable iff (!rst_n) wb1_valid |-> wb1_ok)
  else tb_pkg::fail("wb1 for a load that is not live or was written back already");

  assert property (@(posedge clk) disable iff (!rst_n) wb0_valid && wb1_valid |-> wb0_idx != wb1_idx)
  else tb_pkg::fail("one load written back on both pipes");

  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid |-> cpl0_live)
  else tb_pkg::fail($sformatf("cpl0 for rob %0d, which is no live SQ op or has completed", $sampled(cpl0_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid |-> cpl0_ok)
  else tb_pkg::fail($sformatf("cpl0 for rob %0d without an exception before its address and data",
                              $sampled(cpl0_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid |-> cpl0_time_ok)
  else tb_pkg::fail($sformatf("cpl0 for rob %0d earlier than 3 cycles after its address or, without exception, 2 after its data",
                              $sampled(cpl0_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> cpl1_live)
  else tb_pkg::fail($sformatf("cpl1 for rob %0d, which is no live SQ op or has completed", $sampled(cpl1_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> cpl1_ok)
  else tb_pkg::fail($sformatf("cpl1 for rob %0d without an exception before its address and data",
                              $sampled(cpl1_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> cpl1_time_ok)
  else tb_pkg::fail($sformatf("cpl1 for rob %0d earlier than 3 cycles after its address or, without exception, 2 after its data",
                              $sampled(cpl1_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid && cpl1_valid |-> rob_older(cpl0_rob, cpl1_rob))
  else tb_pkg::fail("two completions in one cycle, cpl0 not the older");

  assert property (@(posedge clk) disable iff (!rst_n) cpl0_valid |-> cpl0_order_ok)
  else tb_pkg::fail($sformatf("cpl0 for rob %0d, a fence or atomic that is not the SQ head at the ROB head, has sent no request, or precedes the drain",
                              $sampled(cpl0_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) cpl1_valid |-> cpl1_order_ok)
  else tb_pkg::fail($sformatf("cpl1 for rob %0d, a fence or an atomic without an exception, which complete on cpl0",
                              $sampled(cpl1_rob)));

  // flush request
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> fr_live)
  else tb_pkg::fail($sformatf("fr_rob %0d names no live load with its address", $sampled(fr_rob)));

  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> fr_cause != 2'd3)
  else tb_pkg::fail("flush request with cause 3");

  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && fr_cleared |=> !fr_valid || fr_rob != $past(fr_rob))
  else tb_pkg::fail("flush request still held after a flush at or older than fr_rob");

  // nothing of a program that a flush removed whole comes out after the flush cycle
  assert property (@(posedge clk) disable iff (!rst_n) flush_all |=>
                   !wb0_valid && !wb1_valid && !cpl0_valid && !cpl1_valid && !fr_valid && dp_ready)
  else tb_pkg::fail("writeback, completion or flush request after a flush of every entry, or dp_ready low");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fr_valid && !(fl_valid && !rob_older(fr_rob, fl_rob)) |=>
                   fr_valid && (fr_rob == $past(fr_rob) || rob_older(fr_rob, $past(fr_rob))))
  else tb_pkg::fail("flush request dropped or moved to a younger load before a flush reached it");

  // commit and flush rules of the core
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid && cm_ready |-> commit_ok)
  else tb_pkg::fail("commit of an op without its writeback or clean completion");

  assert property (@(posedge clk) disable iff (!rst_n) cm_valid && cm_ready |-> commit_flush_ok)
  else tb_pkg::fail("flush at or older than an op committing in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> !head_atomic_flush)
  else tb_pkg::fail("flush of an SC or AMO at the ROB head");

  assert property (@(posedge clk) disable iff (!rst_n) sb_tracked |-> sb_used <= SB_ENTRIES)
  else tb_pkg::fail("more committed doublewords than store buffer entries");

  assert property (@(posedge clk) disable iff (!rst_n) sb_tracked && SB_ENTRIES - sb_used < 4 |-> !cm_ready)
  else tb_pkg::fail("cm_ready high with fewer than four store buffer entries free");

  // l1d load ports, an environment property
  assert property (@(posedge clk) disable iff (!rst_n) l1ld0_req_valid && l1ld0_req_ready |-> ##2 l1ld0_rsp_valid)
  else tb_pkg::fail("no L1D response on port 0 two cycles after the request");

  assert property (@(posedge clk) disable iff (!rst_n) l1ld1_req_valid && l1ld1_req_ready |-> ##2 l1ld1_rsp_valid)
  else tb_pkg::fail("no L1D response on port 1 two cycles after the request");

  assert property (@(posedge clk) disable iff (!rst_n) l1ld0_rsp_valid |-> $past(l1ld0_req_valid && l1ld0_req_ready, 2))
  else tb_pkg::fail("L1D response on port 0 without a request two cycles before");

  assert property (@(posedge clk) disable iff (!rst_n) l1ld1_rsp_valid |-> $past(l1ld1_req_valid && l1ld1_req_ready, 2))
  else tb_pkg::fail("L1D response on port 1 without a request two cycles before");

  // l1d store lanes
  assert property (@(posedge clk) disable iff (!rst_n) l1st0_valid && !l1st0_ready |=>
                   l1st0_valid && $stable(l1st0_addr) && $stable(l1st0_data) && $stable(l1st0_mask))
  else tb_pkg::fail("store lane 0 changed or dropped an entry before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   l1st1_valid && !l1st1_ready && !(l1st0_valid && l1st0_ready) |=>
                   l1st1_valid && $stable(l1st1_addr) && $stable(l1st1_data) && $stable(l1st1_mask))
  else tb_pkg::fail("store lane 1 changed or dropped an entry while lane 0 was held");

  assert property (@(posedge clk) disable iff (!rst_n)
                   l1st0_valid && l1st0_ready && l1st1_valid && !l1st1_ready |=>
                   l1st0_valid && l1st0_addr == $past(l1st1_addr) && l1st0_data == $past(l1st1_data) &&
                   l1st0_mask == $past(l1st1_mask))
  else tb_pkg::fail("entry held on lane 1 did not move to lane 0 after lane 0 was taken alone");

  assert property (@(posedge clk) disable iff (!rst_n) l1st1_valid |-> l1st0_valid)
  else tb_pkg::fail("store lane 1 valid without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) l1st1_valid && l1st1_ready |-> l1st0_valid && l1st0_ready)
  else tb_pkg::fail("store lane 1 transferred without lane 0");

  // the L1D side, a property of the L1D model
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_ready |-> l1st0_ready)
  else tb_pkg::fail("l1st1_ready high while l1st0_ready is low");

  // l1d atomic port
  assert property (@(posedge clk) disable iff (!rst_n) l1at_req_valid && !l1at_req_ready |=>
                   l1at_req_valid && $stable(l1at_req_kind) && $stable(l1at_req_fn) &&
                   $stable(l1at_req_addr) && $stable(l1at_req_size) && $stable(l1at_req_data))
  else tb_pkg::fail("atomic request changed or dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) atom_fresh |-> atom_req_ok)
  else tb_pkg::fail("atomic request for an op that is not an LR, SC or AMO at the SQ head and the ROB head with its operands, or before the store buffer drained");

  assert property (@(posedge clk) disable iff (!rst_n) atom_fresh |-> !atom_req_again)
  else tb_pkg::fail("second atomic request for one SQ entry");

  assert property (@(posedge clk) disable iff (!rst_n) atom_fresh |-> atom_out == 0)
  else tb_pkg::fail("atomic request raised while another one is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid |-> atom_out > 0)
  else tb_pkg::fail("atomic response without a request outstanding");

  // registers
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid && reg_req_ready && !reg_req_write |=> reg_rsp_valid)
  else tb_pkg::fail("no register read data in the cycle after the read");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> $past(reg_req_valid && reg_req_ready && !reg_req_write))
  else tb_pkg::fail("register read data without a read in the cycle before");

  // cover points at the ports
  cover property (@(posedge clk) disable iff (!rst_n) wb0_valid && wb1_valid);
  cover property (@(posedge clk) disable iff (!rst_n) cpl0_valid && cpl1_valid);
  cover property (@(posedge clk) disable iff (!rst_n) l1st0_valid && l1st0_ready && l1st1_valid && l1st1_ready);
  cover property (@(posedge clk) disable iff (!rst_n) l1st0_valid && l1st0_ready && l1st1_valid && !l1st1_ready);
  cover property (@(posedge clk) disable iff (!rst_n) l1st0_valid && !l1st0_ready && l1st1_valid);
  cover property (@(posedge clk) disable iff (!rst_n) l1ld0_req_valid && l1ld1_req_valid && !l1ld1_req_ready);
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid ##1 dp_valid && dp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && cm_valid && cm_ready);
  cover property (@(posedge clk) disable iff (!rst_n) cm_valid && cm_ready && cm_ld_cnt == 2 && cm_sq_cnt == 2);
  cover property (@(posedge clk) disable iff (!rst_n) dp_valid && dp_ready && dp_ld1_valid && dp_sq1_valid);
  cover property (@(posedge clk) disable iff (!rst_n) la0_valid && la0_ready && la1_valid && la1_ready);
  cover property (@(posedge clk) disable iff (!rst_n) la0_valid && !la0_ready);
  cover property (@(posedge clk) disable iff (!rst_n) dp_valid && !dp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) cm_valid && !cm_ready);
  cover property (@(posedge clk) disable iff (!rst_n) l1fill_valid && (l1ld0_rsp_valid || l1ld1_rsp_valid));
  cover property (@(posedge clk) disable iff (!rst_n) coh_valid && coh_ready);
  cover property (@(posedge clk) disable iff (!rst_n) fr_valid && fr_cause == FLUSH_STORE_LOAD);
  cover property (@(posedge clk) disable iff (!rst_n) fr_valid && fr_cause == FLUSH_LOAD_LOAD);
  cover property (@(posedge clk) disable iff (!rst_n) fr_valid && fr_cause == FLUSH_ACQUIRE);
  cover property (@(posedge clk) disable iff (!rst_n) l1at_req_valid && !l1at_req_ready);
  cover property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid && l1at_rsp_sc_fail);
  cover property (@(posedge clk) disable iff (!rst_n) l1at_rsp_valid && l1at_rsp_err);
  cover property (@(posedge clk) disable iff (!rst_n) l1at_req_valid && !l1at_req_ready && fl_valid);
  cover property (@(posedge clk) disable iff (!rst_n) fr_valid ##1 fr_valid && rob_older(fr_rob, $past(fr_rob)));
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fr_valid) && fr_cleared);
  cover property (@(posedge clk) disable iff (!rst_n) flush_all && (lq_count > 0 || sq_count > 0));

endmodule

bind chl_lsq chl_lsq_port_chk #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .SB_ENTRIES(SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES),
    .MDP_EN(MDP_EN),
    .SB_COALESCE(SB_COALESCE)
) u_port_chk (.*);
