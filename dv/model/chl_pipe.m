const
  OPS : 4;
  LQ_SIZE : 2;
  SQ_SIZE : 2;
  SB_SIZE : 2;
  ROB_SIZE : 4;
  ROB_BASE : 2;
  LINES : 2;
  RANK_MAX : 8;
  PENDING_BASE : 16;

type
  op_t : 0..OPS-1;
  op_ptr_t : 0..OPS;
  lq_t : 0..LQ_SIZE-1;
  lq_count_t : 0..LQ_SIZE;
  sq_t : 0..SQ_SIZE-1;
  sq_count_t : 0..SQ_SIZE;
  sq_opt_t : 0..SQ_SIZE;
  sb_t : 0..SB_SIZE-1;
  sb_count_t : 0..SB_SIZE;
  pipe_t : 0..1;
  line_t : 0..LINES-1;
  rob_t : 0..2*ROB_SIZE-1;
  writer_t : 0..OPS+1;
  rank_t : 0..RANK_MAX;
  order_t : 0..PENDING_BASE+OPS+1;
  delay_t : 0..2;

  kind_t : enum { LOAD, STORE, FENCE };

  prog_op_t : record
    kind : kind_t;
    line : line_t;
    group_end : boolean;
    dep : boolean;
    pred : sq_opt_t;
  end;

  rob_entry_t : record
    alive : boolean;
    committed : boolean;
    addr_sent : boolean;
    data_sent : boolean;
    lq : lq_t;
    sq : sq_t;
    value : writer_t;
    snapshot : array [line_t] of order_t;
    written : boolean;
  end;

  lq_state_t : enum { LQ_FREE, LQ_NO_ADDR, LQ_PIPE, LQ_WAIT, LQ_DONE };
  select_t : enum { SEL_NONE, SEL_SQ, SEL_SB };
  miss_t : enum { L1_HIT, L1_MSHR, L1_NO_MSHR };
  outcome_t : enum { OUT_CACHE, OUT_FORWARD, OUT_LINK, OUT_PREDICT };
  source_t : enum { SRC_CACHE, SRC_SB, SRC_SQ };
  wait_t : enum { W_DATA, W_ADDR, W_FILL, W_ANY_FILL, W_READY };

  lq_entry_t : record
    state : lq_state_t;
    op : op_t;
    rob : rob_t;
    line : line_t;
    mask : array [sq_t] of boolean;
    split : sq_t;
    pred : sq_opt_t;
    stage : 0..4;
    pipe : pipe_t;
    recorded : boolean;
    select : select_t;
    select_index : sq_t;
    l1 : miss_t;
    fill_seen : boolean;
    outcome : outcome_t;
    source : source_t;
    source_rob : rob_t;
    wait : wait_t;
    wait_index : sq_t;
    marked : boolean;
    value : writer_t;
    stale : boolean;
  end;

  sq_entry_t : record
    valid : boolean;
    op : op_t;
    rob : rob_t;
    line : line_t;
    addr_ready : boolean;
    data_ready : boolean;
    complete : boolean;
    reuse_delay : delay_t;
  end;

  sb_entry_t : record
    valid : boolean;
    op : op_t;
    line : line_t;
    reuse_delay : delay_t;
  end;

  store_stage_t : record
    valid : boolean;
    sq : sq_t;
    candidate : array [lq_t] of boolean;
  end;

  flush_request_t : record
    valid : boolean;
    rob : rob_t;
    op : op_t;
  end;

  port_event_t : enum { PE_NONE, PE_DISPATCH, PE_LOAD_0, PE_LOAD_1,
                        PE_ADDR_0, PE_ADDR_1, PE_DATA_0, PE_DATA_1 };
  memory_event_t : enum { ME_NONE, ME_FILL, ME_INV, ME_EVICT };
  flush_event_t : enum { FE_NONE, FE_REQUEST, FE_SQ_0, FE_SQ_1 };

var
  prog : array [op_t] of prog_op_t;
  op_count : op_ptr_t;
  rob : array [op_t] of rob_entry_t;
  dispatch_ptr : op_ptr_t;
  head : op_ptr_t;

  lq : array [lq_t] of lq_entry_t;
  lq_head : lq_t;
  lq_count : lq_count_t;
  sq : array [sq_t] of sq_entry_t;
  sq_head : sq_t;
  sq_count : sq_count_t;
  sb : array [sb_t] of sb_entry_t;
  sb_head : sb_t;
  sb_count : sb_count_t;

  a1 : store_stage_t;
  a2 : store_stage_t;
  flush_request : flush_request_t;

  present : array [line_t] of boolean;
  memory : array [line_t] of writer_t;
  mshr_busy : boolean;
  mshr_line : line_t;
  mark_pending : boolean;
  mark_line : line_t;
  write_rank : array [writer_t] of rank_t;
  next_rank : rank_t;
  last_drained : op_ptr_t;

  port_ok : array [port_event_t] of boolean;
  memory_ok : array [memory_event_t] of boolean;
  flush_ok : array [flush_event_t] of boolean;
  budget_flush : boolean;
  budget_inv : boolean;
  budget_evict : boolean;
  finished : boolean;

-- ages

function rob_of(i : op_t) : rob_t;
begin
  return (i + ROB_BASE) % (2 * ROB_SIZE);
end;

function older(a : rob_t; b : rob_t) : boolean;
var wa : boolean; wb : boolean;
begin
  wa := a >= ROB_SIZE;
  wb := b >= ROB_SIZE;
  if wa = wb then
    return (a % ROB_SIZE) < (b % ROB_SIZE);
  else
    return (a % ROB_SIZE) > (b % ROB_SIZE);
  end;
end;

function local_writer(w : writer_t) : boolean;
begin
  return w >= 1 & w <= OPS;
end;

function order_of(w : writer_t) : order_t;
begin
  if w = 0 then
    return 0;
  elsif local_writer(w) & !rob[w-1].written then
    return PENDING_BASE + w;
  else
    return write_rank[w];
  end;
end;

-- program

procedure set_op(i : op_t; k : kind_t; l : line_t; last : boolean);
begin
  prog[i].kind := k;
  prog[i].line := l;
  prog[i].group_end := last;
  prog[i].dep := false;
  prog[i].pred := SQ_SIZE;
end;

procedure reset_machine();
begin
  undefine rob;
  undefine lq;
  undefine sq;
  undefine sb;
  undefine a1;
  undefine a2;
  undefine flush_request;
  undefine write_rank;
  undefine mshr_line;
  undefine mark_line;
  for i : op_t do
    rob[i].alive := false;
    rob[i].committed := false;
    rob[i].written := false;
  end;
  for e : lq_t do
    lq[e].state := LQ_FREE;
  end;
  for j : sq_t do
    sq[j].valid := false;
    sq[j].reuse_delay := 0;
  end;
  for j : sb_t do
    sb[j].valid := false;
    sb[j].reuse_delay := 0;
  end;
  dispatch_ptr := 0;
  head := 0;
  lq_head := 0;
  lq_count := 0;
  sq_head := 0;
  sq_count := 0;
  sb_head := 0;
  sb_count := 0;
  a1.valid := false;
  a2.valid := false;
  flush_request.valid := false;
  for l : line_t do
    present[l] := false;
    memory[l] := 0;
  end;
  mshr_busy := false;
  mark_pending := false;
  write_rank[0] := 0;
  next_rank := 1;
  last_drained := 0;
  finished := false;
end;

-- queue helpers

function lq_index(k : lq_count_t) : lq_t;
begin
  return (lq_head + k) % LQ_SIZE;
end;

function sq_index(k : sq_count_t) : sq_t;
begin
  return (sq_head + k) % SQ_SIZE;
end;

function sq_allocatable() : sq_count_t;
var n : sq_count_t;
begin
  n := 0;
  for j : sq_t do
    if !sq[j].valid & sq[j].reuse_delay = 0 then
      n := n + 1;
    end;
  end;
  return n;
end;

function sb_allocatable() : sb_count_t;
var n : sb_count_t;
begin
  n := 0;
  for j : sb_t do
    if !sb[j].valid & sb[j].reuse_delay = 0 then
      n := n + 1;
    end;
  end;
  return n;
end;

function group_size(k : kind_t) : 0..OPS;
var n : 0..OPS; stop : boolean;
begin
  n := 0;
  stop := false;
  for i : op_t do
    if i >= dispatch_ptr & !stop then
      if (k = LOAD & prog[i].kind = LOAD) | (k != LOAD & prog[i].kind != LOAD) then
        n := n + 1;
      end;
      stop := prog[i].group_end;
    end;
  end;
  return n;
end;

function group_last() : op_t;
var last : op_t; stop : boolean;
begin
  stop := false;
  for i : op_t do
    if i >= dispatch_ptr & !stop then
      last := i;
      stop := prog[i].group_end;
    end;
  end;
  return last;
end;

function loads_written_back(i : op_t) : boolean;
begin
  for q : op_t do
    if q < i & prog[q].kind = LOAD & !rob[q].committed then
      if !rob[q].alive then
        return false;
      end;
      if !(lq[rob[q].lq].state = LQ_DONE | (lq[rob[q].lq].state = LQ_PIPE & lq[rob[q].lq].stage = 4)) then
        return false;
      end;
    end;
  end;
  return true;
end;

function load_written_back(e : lq_t) : boolean;
begin
  return lq[e].state = LQ_DONE | (lq[e].state = LQ_PIPE & lq[e].stage = 4);
end;

function s0_busy(p : pipe_t) : boolean;
begin
  for e : lq_t do
    if lq[e].state = LQ_PIPE then
      if lq[e].stage = 0 & lq[e].pipe = p then
        return true;
      end;
    end;
  end;
  return false;
end;

-- commit: the ops the ROB retires this cycle
function commit_ok(i : op_t) : boolean;
begin
  if !rob[i].alive then
    return false;
  end;
  if flush_request.valid then
    if !older(rob_of(i), flush_request.rob) then
      return false;
    end;
  end;
  switch prog[i].kind
  case LOAD:
    return load_written_back(rob[i].lq);
  case STORE:
    return sq[rob[i].sq].complete & sq[rob[i].sq].data_ready;
  case FENCE:
    return sq[rob[i].sq].complete;
  end;
end;

function commit_count(limit : 1..2) : op_ptr_t;
var n : op_ptr_t; loads : 0..2; stores : 0..2; stop : boolean; sb_free : sb_count_t;
begin
  n := 0;
  loads := 0;
  stores := 0;
  stop := false;
  sb_free := sb_allocatable();
  for i : op_t do
    if i >= head & !stop & n < limit then
      if !commit_ok(i) then
        stop := true;
      elsif prog[i].kind = LOAD then
        if loads = 2 then
          stop := true;
        else
          loads := loads + 1;
          n := n + 1;
        end;
      else
        if stores = 2 | (prog[i].kind = STORE & sb_free = 0) then
          stop := true;
        else
          if prog[i].kind = STORE then
            sb_free := sb_free - 1;
          end;
          stores := stores + 1;
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

-- event legality

function port_legal(pe : port_event_t) : boolean;
var j : sq_t; e : lq_t; i : op_t;
begin
  switch pe
  case PE_NONE:
    return true;
  case PE_DISPATCH:
    if dispatch_ptr = op_count then
      return false;
    end;
    if group_last() - head >= ROB_SIZE then
      return false;
    end;
    return group_size(LOAD) <= LQ_SIZE - lq_count & group_size(STORE) <= sq_allocatable();
  case PE_LOAD_0, PE_LOAD_1:
    for p : pipe_t do
      if (pe = PE_LOAD_0 & p = 0) | (pe = PE_LOAD_1 & p = 1) then
        if s0_busy(p) then
          return false;
        end;
        e := p;
        if !exists q : op_t do prog[q].kind = LOAD & rob[q].alive & !rob[q].addr_sent & rob[q].lq = e end then
          return false;
        end;
      end;
    end;
    return true;
  case PE_ADDR_0, PE_ADDR_1, PE_DATA_0, PE_DATA_1:
    j := (pe = PE_ADDR_0 | pe = PE_DATA_0) ? 0 : 1;
    for q : op_t do
      if prog[q].kind = STORE & rob[q].alive & rob[q].sq = j then
        if (pe = PE_ADDR_0 | pe = PE_ADDR_1) & rob[q].addr_sent then
          return false;
        end;
        if (pe = PE_DATA_0 | pe = PE_DATA_1) & rob[q].data_sent then
          return false;
        end;
        return !prog[q].dep | loads_written_back(q);
      end;
    end;
    return false;
  end;
end;

function memory_legal(me : memory_event_t) : boolean;
var l : line_t; j : sq_t;
begin
  switch me
  case ME_NONE:
    return true;
  case ME_FILL:
    return mshr_busy;
  case ME_INV:
    return budget_inv;
  case ME_EVICT:
    return budget_evict & present[0] & !(mshr_busy & mshr_line = 0);
  end;
end;

function flush_legal(fe : flush_event_t) : boolean;
var j : sq_t;
begin
  switch fe
  case FE_NONE:
    return true;
  case FE_REQUEST:
    return flush_request.valid;
  case FE_SQ_0, FE_SQ_1:
    j := (fe = FE_SQ_0) ? 0 : 1;
    return budget_flush & exists q : op_t do prog[q].kind != LOAD & rob[q].alive & rob[q].sq = j end;
  end;
end;

-- checks on a committed load

procedure check_load(i : op_t; v : writer_t);
var youngest : op_ptr_t;
begin
  if local_writer(v) then
    if v - 1 >= i then
      error "a load returned a younger store";
    end;
    if prog[v-1].line != prog[i].line then
      error "a load returned a store to another line";
    end;
  end;
  youngest := OPS;
  for q : op_t do
    if q < i & prog[q].kind = STORE & prog[q].line = prog[i].line then
      youngest := q;
    end;
  end;
  if youngest != OPS then
    if order_of(v) < order_of(youngest + 1) then
      error "a load returned data older than the youngest older store";
    end;
  end;
  for q : op_t do
    if q < i & prog[q].kind = LOAD & prog[q].line = prog[i].line then
      if order_of(v) < order_of(rob[q].value) then
        error "same-address loads out of order";
      end;
    end;
    if q < i & prog[q].kind = FENCE then
      if order_of(v) < rob[q].snapshot[prog[i].line] then
        error "a load after a fence returned stale data";
      end;
    end;
  end;
end;

-- flush request register: the oldest load wins
procedure propose_flush(e : lq_t);
begin
  if !flush_request.valid | older(lq[e].rob, flush_request.rob) then
    flush_request.valid := true;
    flush_request.rob := lq[e].rob;
    flush_request.op := lq[e].op;
  end;
end;

-- youngest older SQ match: two leading-one detectors split at the load's split point
function select_sq(e : lq_t; hit : array [sq_t] of boolean) : sq_opt_t;
var pick : sq_opt_t;
begin
  pick := SQ_SIZE;
  for j : sq_t do
    if j < lq[e].split & hit[j] then
      pick := j;
    end;
  end;
  if pick != SQ_SIZE then
    return pick;
  end;
  for j : sq_t do
    if j >= lq[e].split & hit[j] then
      pick := j;
    end;
  end;
  return pick;
end;

-- event legality is kept in the state, computed once a cycle
procedure update_legal();
begin
  for pe : port_event_t do
    port_ok[pe] := port_legal(pe);
  end;
  for me : memory_event_t do
    memory_ok[me] := memory_legal(me);
  end;
  for fe : flush_event_t do
    flush_ok[fe] := flush_legal(fe);
  end;
end;

-- shape 0: S0 | S1 L0 | L1
-- shape 1: S0 | L0 S1 | S2, S1 takes its address and data from L0
-- shape 2: S0 | F | L0 L1
-- L1, and S0 of shape 2, use line A or B; every other op uses line A
ruleset shape : 0..2; line_1 : line_t; line_2 : line_t; predict : sq_opt_t; events : 0..1 do
startstate "program"
begin
  undefine prog;
  reset_machine();
  op_count := OPS;
  switch shape
  case 0:
    set_op(0, STORE, 0, true);
    set_op(1, STORE, 0, false);
    set_op(2, LOAD, 0, true);
    set_op(3, LOAD, line_2, true);
  case 1:
    set_op(0, STORE, 0, true);
    set_op(1, LOAD, 0, false);
    set_op(2, STORE, 0, true);
    set_op(3, STORE, 0, true);
    prog[2].dep := true;
    prog[1].pred := predict;
  case 2:
    set_op(0, STORE, line_1, true);
    set_op(1, FENCE, 0, true);
    set_op(2, LOAD, 0, false);
    set_op(3, LOAD, line_2, true);
  end;
  budget_flush := events = 0;
  budget_inv := events = 1;
  budget_evict := events = 1;
  update_legal();
end;
end;

-- one clock cycle

procedure cycle(pe : port_event_t; me : memory_event_t; fe : flush_event_t);
var
  old_lq : array [lq_t] of lq_entry_t;
  old_sq : array [sq_t] of sq_entry_t;
  old_sb : array [sb_t] of sb_entry_t;
  old_present : array [line_t] of boolean;
  old_memory : array [line_t] of writer_t;
  old_mshr_busy : boolean;
  old_mshr_line : line_t;
  old_a1 : store_stage_t;
  old_a2 : store_stage_t;
  old_head : op_ptr_t;
  old_flush_request : flush_request_t;
  old_mark_pending : boolean;
  old_mark_line : line_t;
  fill : boolean;
  data_event : sq_opt_t;
  addr_event : sq_opt_t;
  flushing : boolean;
  flush_op : op_t;
  flush_rob : rob_t;
  commits : op_ptr_t;
  committing : array [sq_t] of boolean;
  hit : array [sq_t] of boolean;
  pick : sq_opt_t;
  sb_pick : 0..SB_SIZE;
  age : sb_count_t;
  ready : array [lq_t] of boolean;
  picked : 0..2;
  best : 0..LQ_SIZE;
  e : lq_t;
  j : sq_t;
  i : op_t;
  tail : sq_t;
  own : sq_t;
  stores_before : 0..OPS;
  n : 0..OPS;
  stop : boolean;
  in_pipe : boolean;
  l : line_t;
begin
  old_lq := lq;
  old_sq := sq;
  old_sb := sb;
  old_present := present;
  old_memory := memory;
  old_mshr_busy := mshr_busy;
  if mshr_busy then
    old_mshr_line := mshr_line;
  else
    undefine old_mshr_line;
  end;
  old_a1 := a1;
  old_a2 := a2;
  old_head := head;
  old_flush_request := flush_request;
  old_mark_pending := mark_pending;
  if mark_pending then
    old_mark_line := mark_line;
  else
    undefine old_mark_line;
  end;

  fill := me = ME_FILL;
  data_event := SQ_SIZE;
  addr_event := SQ_SIZE;
  if pe = PE_DATA_0 then data_event := 0; end;
  if pe = PE_DATA_1 then data_event := 1; end;
  if pe = PE_ADDR_0 then addr_event := 0; end;
  if pe = PE_ADDR_1 then addr_event := 1; end;

  flushing := false;
  if fe = FE_REQUEST then
    flushing := true;
    flush_op := old_flush_request.op;
    flush_rob := old_flush_request.rob;
  elsif fe = FE_SQ_0 | fe = FE_SQ_1 then
    flushing := true;
    budget_flush := false;
    for q : op_t do
      if prog[q].kind != LOAD & rob[q].alive & rob[q].sq = ((fe = FE_SQ_0) ? 0 : 1) then
        flush_op := q;
      end;
    end;
    flush_rob := rob_of(flush_op);
  end;

  for jj : sq_t do
    committing[jj] := false;
  end;
  -- the ROB retires every op it can, never one it flushes
  commits := 0;
  if head < op_count then
    commits := commit_count(2);
    if flushing then
      if head + commits > flush_op then
        commits := flush_op - head;
      end;
    end;
  end;
  for q : op_t do
    if q >= old_head & q < old_head + commits & prog[q].kind != LOAD then
      committing[rob[q].sq] := true;
    end;
  end;

  -- invalidation marks, one cycle after the transfer
  if mark_pending then
    for ee : lq_t do
      if old_lq[ee].state != LQ_FREE & old_lq[ee].state != LQ_NO_ADDR then
        if old_lq[ee].recorded & old_lq[ee].line = mark_line then
          lq[ee].marked := true;
          if !isundefined(old_lq[ee].source) then
            if old_lq[ee].source != SRC_CACHE then
              cover "an invalidation marks a forwarded load" true;
            end;
          end;
        end;
      end;
    end;
    mark_pending := false;
    undefine mark_line;
  end;

  -- load pipes, pipe 0 first for the MSHR; past S1 the pipe is not kept
  for p : pipe_t do
    for ee : lq_t do
      in_pipe := false;
      if old_lq[ee].state = LQ_PIPE then
        if old_lq[ee].stage >= 2 then
          in_pipe := p = 0;
        else
          in_pipe := old_lq[ee].pipe = p;
        end;
      end;
      if in_pipe then
        switch old_lq[ee].stage
        case 0:
          lq[ee].stage := 1;

        case 1:
          -- SQ and store buffer search
          for jj : sq_t do
            hit[jj] := old_lq[ee].mask[jj] & old_sq[jj].valid;
            if hit[jj] then
              if prog[old_sq[jj].op].kind = STORE then
                hit[jj] := old_sq[jj].addr_ready;
                if hit[jj] then
                  hit[jj] := old_sq[jj].line = old_lq[ee].line;
                end;
              else
                hit[jj] := false;
              end;
            end;
          end;
          pick := select_sq(ee, hit);
          if hit[0] & hit[1] then
            cover "two older stores match one load" true;
          end;
          sb_pick := SB_SIZE;
          for k : sb_count_t do
            if k < sb_count then
              if old_sb[(sb_head + k) % SB_SIZE].valid then
                if old_sb[(sb_head + k) % SB_SIZE].line = old_lq[ee].line then
                  sb_pick := (sb_head + k) % SB_SIZE;
                end;
              end;
            end;
          end;
          if pick != SQ_SIZE then
            lq[ee].select := SEL_SQ;
            lq[ee].select_index := pick;
            lq[ee].value := old_sq[pick].op + 1;
          elsif sb_pick != SB_SIZE then
            lq[ee].select := SEL_SB;
            lq[ee].select_index := sb_pick;
            lq[ee].value := old_sb[sb_pick].op + 1;
          else
            lq[ee].select := SEL_NONE;
            undefine lq[ee].select_index;
            if old_present[old_lq[ee].line] then
              lq[ee].value := old_memory[old_lq[ee].line];
            else
              undefine lq[ee].value;
            end;
          end;

          -- L1D access
          if old_present[old_lq[ee].line] then
            lq[ee].l1 := L1_HIT;
          elsif !mshr_busy then
            mshr_busy := true;
            mshr_line := old_lq[ee].line;
            lq[ee].l1 := L1_MSHR;
          elsif mshr_line = old_lq[ee].line then
            lq[ee].l1 := L1_MSHR;
          else
            lq[ee].l1 := L1_NO_MSHR;
          end;
          lq[ee].fill_seen := fill;
          lq[ee].recorded := true;
          lq[ee].stale := false;
          lq[ee].stage := 2;
          undefine lq[ee].pipe;

        case 2:
          -- read the selected entry, predictor and load-load checks
          lq[ee].outcome := OUT_CACHE;
          lq[ee].source := SRC_CACHE;
          undefine lq[ee].source_rob;
          if old_lq[ee].select = SEL_SQ then
            if old_sq[old_lq[ee].select_index].data_ready then
              lq[ee].outcome := OUT_FORWARD;
              lq[ee].source := SRC_SQ;
              lq[ee].source_rob := old_sq[old_lq[ee].select_index].rob;
            else
              lq[ee].outcome := OUT_LINK;
            end;
          elsif old_lq[ee].select = SEL_SB then
            lq[ee].outcome := OUT_FORWARD;
            lq[ee].source := SRC_SB;
          end;
          if old_lq[ee].pred != SQ_SIZE & lq[ee].outcome != OUT_FORWARD then
            j := old_lq[ee].pred;
            if old_lq[ee].mask[j] then
              if !old_sq[j].addr_ready then
                lq[ee].outcome := OUT_PREDICT;
              end;
            else
              cover "the predictor names an SQ entry outside the snapshot" true;
            end;
          end;
          best := LQ_SIZE;
          for y : lq_t do
            if y != ee & old_lq[y].state != LQ_FREE & old_lq[y].state != LQ_NO_ADDR then
              if older(old_lq[ee].rob, old_lq[y].rob) & old_lq[y].recorded & old_lq[y].marked
                 & old_lq[y].line = old_lq[ee].line then
                if best = LQ_SIZE then
                  best := y;
                elsif older(old_lq[y].rob, old_lq[best].rob) then
                  best := y;
                end;
              end;
            end;
          end;
          if best != LQ_SIZE then
            cover "load-load check flushes a younger marked load" true;
            propose_flush(best);
          end;
          lq[ee].fill_seen := old_lq[ee].fill_seen | fill;
          lq[ee].stage := 3;
          if lq[ee].outcome != OUT_LINK then
            undefine lq[ee].select;
            undefine lq[ee].select_index;
          end;
          if lq[ee].outcome != OUT_CACHE | old_lq[ee].l1 = L1_HIT then
            undefine lq[ee].l1;
            undefine lq[ee].fill_seen;
          end;

        case 3:
          -- outcome
          switch old_lq[ee].outcome
          case OUT_FORWARD:
            lq[ee].stage := 4;
          case OUT_CACHE:
            if isundefined(old_lq[ee].l1) then
              lq[ee].stage := 4;
            else
              lq[ee].state := LQ_WAIT;
              if old_lq[ee].fill_seen | fill then
                lq[ee].wait := W_READY;
              elsif old_lq[ee].l1 = L1_MSHR then
                lq[ee].wait := W_FILL;
              else
                lq[ee].wait := W_ANY_FILL;
              end;
            end;
          case OUT_LINK:
            lq[ee].state := LQ_WAIT;
            lq[ee].wait := W_DATA;
            lq[ee].wait_index := old_lq[ee].select_index;
          case OUT_PREDICT:
            lq[ee].state := LQ_WAIT;
            lq[ee].wait := W_ADDR;
            lq[ee].wait_index := old_lq[ee].pred;
          end;
          undefine lq[ee].outcome;
          undefine lq[ee].select;
          undefine lq[ee].select_index;
          undefine lq[ee].l1;
          undefine lq[ee].fill_seen;
          if lq[ee].state = LQ_WAIT then
            lq[ee].recorded := false;
            lq[ee].marked := false;
            undefine lq[ee].stage;
            undefine lq[ee].source;
            undefine lq[ee].source_rob;
            undefine lq[ee].value;
            undefine lq[ee].stale;
          end;

        case 4:
          -- writeback
          lq[ee].state := LQ_DONE;
          undefine lq[ee].stage;
        end;
      end;
    end;
  end;

  -- wake-up levels and events, then oldest-first pick of up to two
  for ee : lq_t do
    ready[ee] := false;
    if old_lq[ee].state = LQ_WAIT then
      if old_lq[ee].wait = W_DATA | old_lq[ee].wait = W_ADDR then
        j := old_lq[ee].wait_index;
      end;
      switch old_lq[ee].wait
      case W_READY:
        ready[ee] := true;
      case W_FILL:
        ready[ee] := fill;
      case W_ANY_FILL:
        ready[ee] := fill;
      case W_DATA:
        ready[ee] := !old_lq[ee].mask[j] | old_sq[j].data_ready | data_event = j;
      case W_ADDR:
        ready[ee] := !old_lq[ee].mask[j] | old_sq[j].addr_ready | addr_event = j;
      end;
    end;
  end;
  picked := 0;
  for k : 0..1 do
    best := LQ_SIZE;
    for ee : lq_t do
      if ready[ee] then
        if best = LQ_SIZE then
          best := ee;
        elsif older(old_lq[ee].rob, old_lq[best].rob) then
          best := ee;
        end;
      end;
    end;
    if best != LQ_SIZE then
      ready[best] := false;
      lq[best].state := LQ_PIPE;
      lq[best].stage := 0;
      lq[best].pipe := picked;
      undefine lq[best].wait;
      undefine lq[best].wait_index;
      picked := picked + 1;
    end;
  end;

  -- store-address pipe, A2: filter on forward source, oldest candidate
  if old_a2.valid then
    best := LQ_SIZE;
    for ee : lq_t do
      if old_a2.candidate[ee] & old_lq[ee].state != LQ_FREE then
        stop := false;
        if !isundefined(old_lq[ee].source) then
          if old_lq[ee].source = SRC_SQ then
            stop := older(old_sq[old_a2.sq].rob, old_lq[ee].source_rob);
            if !stop & !exists jj : sq_t do old_sq[jj].valid & old_sq[jj].rob = old_lq[ee].source_rob end then
              cover "reverse search flushes a load whose forward source has committed" true;
            end;
          end;
        end;
        if !stop then
          if best = LQ_SIZE then
            best := ee;
          elsif older(old_lq[ee].rob, old_lq[best].rob) then
            best := ee;
          end;
        end;
      end;
    end;
    if best != LQ_SIZE then
      propose_flush(best);
    end;
    sq[old_a2.sq].complete := true;
  end;

  -- A1: reverse search
  if old_a1.valid then
    a2.valid := true;
    a2.sq := old_a1.sq;
    for ee : lq_t do
      a2.candidate[ee] := false;
      if old_lq[ee].state != LQ_FREE & old_lq[ee].state != LQ_NO_ADDR then
        if old_lq[ee].mask[old_a1.sq] & old_lq[ee].recorded
           & old_lq[ee].line = old_sq[old_a1.sq].line then
          a2.candidate[ee] := true;
        end;
      end;
    end;
  else
    undefine a2;
    a2.valid := false;
  end;

  -- A0: store address transfer
  undefine a1;
  a1.valid := false;
  if addr_event != SQ_SIZE then
    j := addr_event;
    i := 0;
    for q : op_t do
      if prog[q].kind = STORE & rob[q].alive & rob[q].sq = j then
        i := q;
      end;
    end;
    rob[i].addr_sent := true;
    if !(flushing & i >= flush_op) then
      if !old_sq[j].valid | old_sq[j].addr_ready | old_sq[j].op != i then
        error "store address for an entry that expects none";
      end;
      sq[j].addr_ready := true;
      sq[j].line := prog[i].line;
      if exists ee : lq_t do
           old_lq[ee].state = LQ_PIPE & old_lq[ee].op > i & old_lq[ee].line = prog[i].line
           & old_lq[ee].stage = 1 end then
        cover "a store resolves while a younger same-line load is in S1" true;
      end;
      a1.valid := true;
      a1.sq := j;
      -- ordering ghost: younger loads already past their search
      for ee : lq_t do
        if lq[ee].state = LQ_PIPE | lq[ee].state = LQ_DONE then
          if lq[ee].op > i & prog[lq[ee].op].line = prog[i].line & !isundefined(lq[ee].stale) then
            if isundefined(lq[ee].value) then
            elsif !local_writer(lq[ee].value) then
              lq[ee].stale := true;
            elsif lq[ee].value - 1 < i then
              lq[ee].stale := true;
            end;
          end;
        end;
      end;
    end;
  end;

  -- store data transfer
  if data_event != SQ_SIZE then
    j := data_event;
    i := 0;
    for q : op_t do
      if prog[q].kind = STORE & rob[q].alive & rob[q].sq = j then
        i := q;
      end;
    end;
    rob[i].data_sent := true;
    if !(flushing & i >= flush_op) then
      if !old_sq[j].valid | old_sq[j].data_ready | old_sq[j].op != i then
        error "store data for an entry that expects none";
      end;
      sq[j].data_ready := true;
      for ee : lq_t do
        if lq[ee].state = LQ_PIPE & old_lq[ee].state = LQ_PIPE then
          if old_lq[ee].stage = 1 & lq[ee].stage = 2 then
            if lq[ee].select = SEL_SQ then
              if lq[ee].select_index = j then
                cover "store data arrives while its load is in S1" true;
              end;
            end;
          elsif old_lq[ee].stage = 2 then
            if old_lq[ee].select = SEL_SQ then
              if old_lq[ee].select_index = j then
                cover "store data arrives while its load is in S2" true;
              end;
            end;
          end;
        end;
        if old_lq[ee].state = LQ_PIPE & lq[ee].state = LQ_WAIT then
          if old_lq[ee].outcome = OUT_LINK then
            if old_lq[ee].select_index = j then
              cover "store data arrives while its load is in S3" true;
            end;
          end;
        end;
      end;
    end;
  end;

  -- load address transfers
  for p : pipe_t do
    if (pe = PE_LOAD_0 & p = 0) | (pe = PE_LOAD_1 & p = 1) then
      e := p;
      i := 0;
      for q : op_t do
        if prog[q].kind = LOAD & rob[q].alive & !rob[q].addr_sent & rob[q].lq = e then
          i := q;
        end;
      end;
      rob[i].addr_sent := true;
      if !(flushing & i >= flush_op) then
        if old_lq[e].state != LQ_NO_ADDR | old_lq[e].op != i then
          error "load address for an entry that expects none";
        end;
        lq[e].state := LQ_PIPE;
        lq[e].stage := 1;
        lq[e].pipe := p;
        lq[e].line := prog[i].line;
      end;
    end;
  end;

  -- fence at the heads of the ROB and SQ with an empty store buffer
  if sq_count > 0 & old_head < op_count then
    j := sq_head;
    if old_sq[j].valid then
      if prog[old_sq[j].op].kind = FENCE & old_sq[j].op = old_head & !old_sq[j].complete & sb_count = 0 then
        best := LQ_SIZE;
        for ee : lq_t do
          if old_lq[ee].state != LQ_FREE & old_lq[ee].state != LQ_NO_ADDR then
            if old_lq[ee].recorded
               & (old_lq[ee].marked
                  | (old_mark_pending & old_lq[ee].line = old_mark_line)) then
              if best = LQ_SIZE then
                best := ee;
              elsif older(old_lq[ee].rob, old_lq[best].rob) then
                best := ee;
              end;
            end;
          end;
        end;
        if best != LQ_SIZE then
          if !old_lq[best].marked then
            cover "a fence flushes a load marked in its own cycle" true;
          end;
          propose_flush(best);
        end;
        sq[j].complete := true;
        for ll : line_t do
          rob[old_sq[j].op].snapshot[ll] := order_of(old_memory[ll]);
        end;
      end;
    end;
  end;

  -- commit
  for q : op_t do
    if q >= old_head & q < old_head + commits then
      switch prog[q].kind
      case LOAD:
        e := rob[q].lq;
        if lq[e].stale then
          error "a load retired after an older store resolved past it";
        end;
        check_load(q, lq[e].value);
        rob[q].value := lq[e].value;
        undefine lq[e];
        lq[e].state := LQ_FREE;
        lq_head := (lq_head + 1) % LQ_SIZE;
        lq_count := lq_count - 1;
      case STORE, FENCE:
        j := rob[q].sq;
        if prog[q].kind = STORE then
          l := (sb_head + sb_count) % SB_SIZE;
          if sb[l].valid | sb[l].reuse_delay != 0 then
            error "store buffer entry reused early";
          end;
          sb[l].valid := true;
          sb[l].op := q;
          sb[l].line := prog[q].line;
          sb_count := sb_count + 1;
        end;
        -- the entry keeps its contents until reuse, for an S2 read in flight
        sq[j].valid := false;
        sq[j].reuse_delay := 2;
        undefine sq[j].complete;
        sq_head := (sq_head + 1) % SQ_SIZE;
        sq_count := sq_count - 1;
      end;
      rob[q].alive := false;
      rob[q].committed := true;
    end;
  end;
  head := old_head + commits;

  -- store buffer drain, up to two lanes whenever the store port is ready;
  -- the port is not ready for a line with a fill outstanding
  stop := false;
  for lane : 0..1 do
    if !stop & sb_count > 0 then
      l := sb[sb_head].line;
      if old_sb[sb_head].valid & !(old_mshr_busy & old_mshr_line = l) then
        i := sb[sb_head].op;
        if rob[i].written then
          error "a store is written to memory twice";
        end;
        if i + 1 <= last_drained then
          error "store buffer drained out of order";
        end;
        last_drained := i + 1;
        memory[l] := i + 1;
        present[l] := true;
        write_rank[i + 1] := next_rank;
        next_rank := next_rank + 1;
        rob[i].written := true;
        undefine sb[sb_head];
        sb[sb_head].valid := false;
        sb[sb_head].reuse_delay := 2;
        sb_head := (sb_head + 1) % SB_SIZE;
        sb_count := sb_count - 1;
      else
        stop := true;
      end;
    end;
  end;

  -- L1D fill and coherence
  if fill then
    for ee : lq_t do
      if old_lq[ee].state = LQ_PIPE then
        if old_lq[ee].stage = 1 then
          if lq[ee].l1 != L1_HIT then
            cover "a fill lands while a missing load is in S1" true;
          end;
        elsif old_lq[ee].stage = 2 then
          if old_lq[ee].l1 != L1_HIT then
            cover "a fill lands while a missing load is in S2" true;
          end;
        elsif old_lq[ee].stage = 3 then
          if !isundefined(old_lq[ee].l1) then
            cover "a fill lands while a missing load is in S3" true;
          end;
        end;
      end;
      if old_lq[ee].state = LQ_WAIT then
        if old_lq[ee].wait = W_ANY_FILL then
          cover "a fill wakes a load that found no free MSHR" true;
        end;
      end;
    end;
    present[mshr_line] := true;
    mshr_busy := false;
    undefine mshr_line;
  end;
  if me = ME_INV then
    l := 0;
    budget_inv := false;
    memory[l] := OPS + 1;
    write_rank[OPS + 1] := next_rank;
    next_rank := next_rank + 1;
    -- the L1D orders a store-port write of this cycle before the remote write
    if present[l] then
      present[l] := false;
      mark_pending := true;
      mark_line := l;
    end;
  end;
  if me = ME_EVICT then
    l := 0;
    budget_evict := false;
    present[l] := false;
    mark_pending := true;
    mark_line := l;
  end;

  -- dispatch of one group
  if pe = PE_DISPATCH then
    tail := sq_index(sq_count);
    stores_before := 0;
    stop := false;
    for q : op_t do
      if q >= dispatch_ptr & !stop then
        rob[q].alive := true;
        rob[q].addr_sent := false;
        rob[q].data_sent := false;
        if prog[q].kind = LOAD then
          e := lq_index(lq_count);
          if lq[e].state != LQ_FREE then
            error "dispatch into a busy LQ entry";
          end;
          rob[q].lq := e;
          undefine lq[e];
          lq[e].state := LQ_NO_ADDR;
          lq[e].op := q;
          lq[e].rob := rob_of(q);
          own := (tail + stores_before) % SQ_SIZE;
          if exists jj : sq_t do committing[jj] end then
            cover "a store commits in the cycle a load is allocated" true;
          end;
          for jj : sq_t do
            lq[e].mask[jj] := old_sq[jj].valid & !committing[jj];
          end;
          for k : 0..OPS do
            if k < stores_before then
              lq[e].mask[(tail + k) % SQ_SIZE] := true;
            end;
          end;
          lq[e].split := own;
          lq[e].pred := prog[q].pred;
          lq[e].recorded := false;
          lq[e].marked := false;
          lq_count := lq_count + 1;
        else
          j := sq_index(sq_count);
          if sq[j].valid | sq[j].reuse_delay != 0 then
            error "dispatch into a busy SQ entry";
          end;
          rob[q].sq := j;
          undefine sq[j];
          sq[j].valid := true;
          sq[j].op := q;
          sq[j].rob := rob_of(q);
          sq[j].addr_ready := prog[q].kind = FENCE;
          sq[j].data_ready := prog[q].kind = FENCE;
          sq[j].complete := false;
          sq[j].reuse_delay := 0;
          sq_count := sq_count + 1;
          stores_before := stores_before + 1;
        end;
        stop := prog[q].group_end;
        dispatch_ptr := q + 1;
      end;
    end;
  end;

  -- a committed store leaves every snapshot mask; the clear wins
  for jj : sq_t do
    if committing[jj] then
      for ee : lq_t do
        if lq[ee].state != LQ_FREE then
          lq[ee].mask[jj] := false;
        end;
      end;
    end;
  end;

  -- reuse timers
  for jj : sq_t do
    if !sq[jj].valid & old_sq[jj].reuse_delay > 0 & !committing[jj] then
      sq[jj].reuse_delay := old_sq[jj].reuse_delay - 1;
      if sq[jj].reuse_delay = 0 then
        undefine sq[jj].op;
        undefine sq[jj].rob;
        undefine sq[jj].line;
        undefine sq[jj].addr_ready;
        undefine sq[jj].data_ready;
      end;
    end;
  end;
  for jj : sb_t do
    if !sb[jj].valid & old_sb[jj].reuse_delay > 0 then
      sb[jj].reuse_delay := old_sb[jj].reuse_delay - 1;
    end;
  end;

  -- flush: kill, drop in-flight work of killed entries, roll the tails back
  if flushing then
    for ee : lq_t do
      if old_lq[ee].state = LQ_WAIT then
        if old_lq[ee].wait = W_DATA then
          if old_sq[old_lq[ee].wait_index].valid then
            if old_sq[old_lq[ee].wait_index].op >= flush_op then
              cover "a flush kills a store whose data a load waits on" true;
            end;
          end;
        end;
      end;
    end;
    for ee : lq_t do
      if lq[ee].state != LQ_FREE then
        if lq[ee].op >= flush_op then
          if older(lq[ee].rob, flush_rob) then
            error "ROB age compare disagrees with program order";
          end;
          undefine lq[ee];
          lq[ee].state := LQ_FREE;
          lq_count := lq_count - 1;
        end;
      end;
    end;
    for jj : sq_t do
      if sq[jj].valid then
        if sq[jj].op >= flush_op then
          undefine sq[jj];
          sq[jj].valid := false;
          sq[jj].reuse_delay := 0;
          sq_count := sq_count - 1;
        end;
      end;
    end;
    if a1.valid then
      if !sq[a1.sq].valid then
        undefine a1;
        a1.valid := false;
      end;
    end;
    if a2.valid then
      if !sq[a2.sq].valid then
        undefine a2;
        a2.valid := false;
      else
        for ee : lq_t do
          if lq[ee].state = LQ_FREE then
            a2.candidate[ee] := false;
          end;
        end;
      end;
    end;
    if flush_request.valid then
      if flush_request.op >= flush_op then
        undefine flush_request;
        flush_request.valid := false;
      end;
    end;
    for q : op_t do
      if q >= flush_op & rob[q].alive then
        rob[q].alive := false;
        rob[q].addr_sent := false;
        rob[q].data_sent := false;
        undefine rob[q].lq;
        undefine rob[q].sq;
      end;
    end;
    dispatch_ptr := flush_op;
  end;

  update_legal();
end;

-- a cycle takes at most one core-port transfer, one L1D or coherence event
-- and one ROB flush
ruleset pe : port_event_t; me : memory_event_t; fe : flush_event_t do
rule "cycle"
  !finished & port_ok[pe] & memory_ok[me] & flush_ok[fe] & !(pe = PE_DISPATCH & fe != FE_NONE)
==>
begin
  cycle(pe, me, fe);
end;
end;

-- a finished program toggles a flag, so that only a hang is a state
-- that every rule leaves unchanged
rule "finished"
  head = op_count & sb_count = 0
==>
begin
  finished := !finished;
end;

-- properties

invariant "snapshot mask names valid older SQ ops"
  forall e : lq_t do
    lq[e].state != LQ_FREE ->
      forall j : sq_t do
        lq[e].mask[j] -> (sq[j].valid & sq[j].op < lq[e].op)
      end
  end;

invariant "flush request names a live load"
  flush_request.valid ->
    (prog[flush_request.op].kind = LOAD & rob[flush_request.op].alive
     & flush_request.rob = rob_of(flush_request.op));

invariant "queue entries hold exactly the live ops"
  forall i : op_t do
    (rob[i].alive & prog[i].kind = LOAD) -> (lq[rob[i].lq].state != LQ_FREE & lq[rob[i].lq].op = i)
  end
  & forall i : op_t do
    (rob[i].alive & prog[i].kind != LOAD) -> (sq[rob[i].sq].valid & sq[rob[i].sq].op = i)
  end
  & forall e : lq_t do
    lq[e].state != LQ_FREE -> rob[lq[e].op].alive
  end
  & forall j : sq_t do
    sq[j].valid -> rob[sq[j].op].alive
  end;

invariant "tails follow the live entries"
  (forall k : lq_count_t do k < lq_count -> lq[(lq_head + k) % LQ_SIZE].state != LQ_FREE end)
  & (forall k : sq_count_t do k < sq_count -> sq[(sq_head + k) % SQ_SIZE].valid end)
  & (forall e : lq_t do lq[e].state != LQ_FREE -> exists k : lq_count_t do k < lq_count & (lq_head + k) % LQ_SIZE = e end end)
  & (forall j : sq_t do sq[j].valid -> exists k : sq_count_t do k < sq_count & (sq_head + k) % SQ_SIZE = j end end);

invariant "every committed store drained exactly once at the end"
  (head = op_count & sb_count = 0) ->
    forall i : op_t do prog[i].kind = STORE -> rob[i].written end;
