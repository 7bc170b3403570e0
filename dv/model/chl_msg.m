const
  OPS : 4;
  BYTES : 2;
  SB_SIZE : 2;
  RANK_MAX : 12;
  PENDING_BASE : 32;

type
  pos_t : 0..OPS-1;
  ptr_t : 0..OPS;
  byte_t : 0..BYTES-1;
  mask_t : 1..3;
  kind_t : enum { LOAD, STORE, FENCE, LR, SC, AMO };
  writer_t : 0..OPS+1;
  rank_t : 0..RANK_MAX;
  order_t : 0..PENDING_BASE+OPS+1;
  value_t : array [byte_t] of writer_t;
  snapshot_t : array [byte_t] of rank_t;
  sb_index_t : 0..SB_SIZE-1;
  sb_count_t : 0..SB_SIZE;

  op_t : record
    kind : kind_t;
    mask : mask_t;
    aq : boolean;
  end;

  rob_entry_t : record
    alive : boolean;
    committed : boolean;
    addr_sent : boolean;
    data_sent : boolean;
    value : value_t;
    sc_ok : boolean;
    snapshot : snapshot_t;
    written : boolean;
  end;

  lq_state_t : enum { LQ_FREE, LQ_NO_ADDR, LQ_READY, LQ_WAIT, LQ_PIPE, LQ_DONE };
  wait_t : enum { W_DATA, W_ADDR, W_ALL_ADDR, W_DRAIN, W_FILL };
  source_t : enum { SRC_CACHE, SRC_SB, SRC_SQ };

  lq_entry_t : record
    state : lq_state_t;
    wait : wait_t;
    wait_pos : pos_t;
    value : value_t;
    source : source_t;
    source_pos : pos_t;
    marked : boolean;
    fill_seen : boolean;
    stale : boolean;
  end;

  sq_state_t : enum { SQ_FREE, SQ_OPEN, SQ_ISSUED, SQ_DONE };

  sq_entry_t : record
    state : sq_state_t;
    addr_ready : boolean;
    data_ready : boolean;
  end;

  sb_entry_t : record
    mask : mask_t;
    value : value_t;
    member : array [pos_t] of boolean;
  end;

  atomic_state_t : enum { AT_IDLE, AT_REQUEST, AT_RESPONSE };

  atomic_t : record
    state : atomic_state_t;
    pos : pos_t;
    value : value_t;
    ok : boolean;
    killed : boolean;
  end;

  flush_request_t : record
    valid : boolean;
    pos : pos_t;
  end;

var
  prog : array [pos_t] of op_t;
  rob : array [pos_t] of rob_entry_t;
  lq : array [pos_t] of lq_entry_t;
  sq : array [pos_t] of sq_entry_t;
  sb : array [sb_index_t] of sb_entry_t;
  sb_count : sb_count_t;
  atomic : atomic_t;
  flush_request : flush_request_t;
  dispatch_ptr : ptr_t;
  head : ptr_t;
  memory : value_t;
  write_rank : array [writer_t] of rank_t;
  next_rank : rank_t;
  line_present : boolean;
  mshr_busy : boolean;
  l1d_reservation : boolean;
  last_drained : 0..OPS;
  budget_flush : boolean;
  budget_remote : boolean;
  budget_evict : boolean;

-- helpers

function has_byte(m : mask_t; b : byte_t) : boolean;
begin
  return ((m >> b) & 1) = 1;
end;

function overlaps(a : mask_t; c : mask_t) : boolean;
begin
  return exists b : byte_t do has_byte(a, b) & has_byte(c, b) end;
end;

function covers(outer : mask_t; inner : mask_t) : boolean;
begin
  return forall b : byte_t do has_byte(inner, b) -> has_byte(outer, b) end;
end;

function mask_union(a : mask_t; c : mask_t) : mask_t;
var m : 0..3;
begin
  m := 0;
  for b : byte_t do
    if has_byte(a, b) | has_byte(c, b) then
      m := m + (1 << b);
    end;
  end;
  return m;
end;

function is_writer(k : kind_t) : boolean;
begin
  return k = STORE | k = SC | k = AMO;
end;

function is_reader(k : kind_t) : boolean;
begin
  return k = LOAD | k = LR | k = AMO;
end;

function is_acquire(p : pos_t) : boolean;
begin
  return prog[p].kind = FENCE | (prog[p].kind = AMO & prog[p].aq);
end;

function local_writer(w : writer_t) : boolean;
begin
  return w >= 1 & w <= OPS;
end;

-- coherence order of a value; a local store not yet written sorts after
-- every performed write, in program order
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

function passed_s1(p : pos_t) : boolean;
begin
  return lq[p].state = LQ_PIPE | lq[p].state = LQ_DONE;
end;

function in_sb(p : pos_t) : boolean;
begin
  for i : sb_index_t do
    if i < sb_count then
      if sb[i].member[p] then
        return true;
      end;
    end;
  end;
  return false;
end;

function older_unknown(p : pos_t) : boolean;
begin
  for s : pos_t do
    if s < p & sq[s].state != SQ_FREE & is_writer(prog[s].kind) & !sq[s].addr_ready then
      return true;
    end;
  end;
  return false;
end;

function wait_met(p : pos_t) : boolean;
begin
  switch lq[p].wait
  case W_DATA:
    return sq[lq[p].wait_pos].state = SQ_FREE | sq[lq[p].wait_pos].data_ready;
  case W_ADDR:
    return sq[lq[p].wait_pos].state = SQ_FREE | sq[lq[p].wait_pos].addr_ready;
  case W_ALL_ADDR:
    return !older_unknown(p);
  case W_DRAIN:
    return sq[lq[p].wait_pos].state = SQ_FREE & !in_sb(lq[p].wait_pos);
  case W_FILL:
    return false;
  end;
end;

-- flush request register: an older load replaces a younger one
procedure request_flush(p : pos_t);
begin
  if !flush_request.valid | p < flush_request.pos then
    flush_request.valid := true;
    flush_request.pos := p;
  end;
end;

function marked_younger(p : pos_t) : boolean;
begin
  return exists q : pos_t do q > p & prog[q].kind = LOAD & passed_s1(q) & lq[q].marked end;
end;

procedure flush_marked_younger(p : pos_t);
begin
  for q : pos_t do
    if q > p & prog[q].kind = LOAD & passed_s1(q) & lq[q].marked then
      request_flush(q);
      return;
    end;
  end;
end;

procedure mark_line();
begin
  for q : pos_t do
    if prog[q].kind = LOAD & passed_s1(q) then
      lq[q].marked := true;
    end;
  end;
end;

procedure free_lq(p : pos_t);
begin
  undefine lq[p];
  lq[p].state := LQ_FREE;
end;

procedure free_sq(p : pos_t);
begin
  undefine sq[p];
  sq[p].state := SQ_FREE;
end;

procedure perform_write(p : pos_t);
begin
  if rob[p].written then
    error "a store is written to memory twice";
  end;
  for b : byte_t do
    if has_byte(prog[p].mask, b) then
      memory[b] := p + 1;
    end;
  end;
  write_rank[p+1] := next_rank;
  next_rank := next_rank + 1;
  rob[p].written := true;
end;

procedure take_snapshot(p : pos_t);
begin
  for b : byte_t do
    rob[p].snapshot[b] := order_of(memory[b]);
  end;
end;

-- flush: p and every younger op are killed
procedure flush(f : pos_t);
begin
  for p : pos_t do
    if p >= f & rob[p].alive then
      rob[p].alive := false;
      rob[p].addr_sent := false;
      rob[p].data_sent := false;
      undefine rob[p].value;
      undefine rob[p].sc_ok;
      undefine rob[p].snapshot;
      if prog[p].kind = LOAD then
        free_lq(p);
      else
        free_sq(p);
      end;
    end;
  end;
  -- a started LR may be killed; its response is dropped
  if atomic.state != AT_IDLE & atomic.pos >= f then
    if prog[atomic.pos].kind != LR then
      error "flush of an SC or AMO that has started";
    end;
    atomic.killed := true;
  end;
  if flush_request.valid & flush_request.pos >= f then
    undefine flush_request;
    flush_request.valid := false;
  end;
  dispatch_ptr := f;
end;

-- architectural checks on a value read by op p
procedure check_read(p : pos_t; v : value_t);
var youngest : ptr_t;
begin
  for b : byte_t do
    if has_byte(prog[p].mask, b) then
      if local_writer(v[b]) then
        if v[b] - 1 >= p then
          error "a load returned a younger store";
        end;
      end;
      youngest := OPS;
      for q : pos_t do
        if q < p & has_byte(prog[q].mask, b) then
          if prog[q].kind = STORE | prog[q].kind = AMO | (prog[q].kind = SC & rob[q].sc_ok) then
            youngest := q;
          end;
        end;
      end;
      if youngest != OPS then
        if order_of(v[b]) < order_of(youngest + 1) then
          error "a load returned data older than the youngest older store";
        end;
      end;
      for q : pos_t do
        if q < p & is_reader(prog[q].kind) & has_byte(prog[q].mask, b) then
          if order_of(v[b]) < order_of(rob[q].value[b]) then
            error "same-address loads out of order";
          end;
        end;
        if q < p & is_acquire(q) then
          if order_of(v[b]) < rob[q].snapshot[b] then
            error "a load after a fence or acquire returned stale data";
          end;
        end;
      end;
    end;
  end;
end;

-- program choice

procedure clear_state();
begin
  undefine rob;
  undefine lq;
  undefine sq;
  undefine sb;
  undefine atomic;
  undefine flush_request;
  undefine write_rank;
  for p : pos_t do
    rob[p].alive := false;
    rob[p].committed := false;
    rob[p].addr_sent := false;
    rob[p].data_sent := false;
    rob[p].written := false;
    lq[p].state := LQ_FREE;
    sq[p].state := SQ_FREE;
  end;
  sb_count := 0;
  atomic.state := AT_IDLE;
  flush_request.valid := false;
  dispatch_ptr := 0;
  head := 0;
  for b : byte_t do
    memory[b] := 0;
  end;
  write_rank[0] := 0;
  next_rank := 1;
  line_present := false;
  mshr_busy := false;
  l1d_reservation := false;
  last_drained := 0;
end;

-- bytes of two plain stores: same byte, one byte each, one covering the other
function store_mask(choice : 0..4; n : 0..1) : mask_t;
begin
  switch choice
  case 0: return 1;
  case 1: return n = 0 ? 1 : 2;
  case 2: return n = 0 ? 2 : 1;
  case 3: return n = 0 ? 1 : 3;
  case 4: return n = 0 ? 3 : 1;
  end;
end;

-- slots of the two loads; both loads ahead of both SQ ops is left out
function load_slot(arrangement : 1..5; p : pos_t) : boolean;
begin
  switch arrangement
  case 1: return p = 0 | p = 2;
  case 2: return p = 0 | p = 3;
  case 3: return p = 1 | p = 2;
  case 4: return p = 1 | p = 3;
  case 5: return p = 2 | p = 3;
  end;
end;

-- pairs of SQ ops in program order
function pair_first(pair : 0..5) : kind_t;
begin
  switch pair
  case 0: return STORE;
  case 1: return STORE;
  case 2: return FENCE;
  case 3: return LR;
  case 4: return AMO;
  case 5: return STORE;
  end;
end;

function pair_second(pair : 0..5) : kind_t;
begin
  switch pair
  case 0: return STORE;
  case 1: return FENCE;
  case 2: return STORE;
  case 3: return SC;
  case 4: return STORE;
  case 5: return AMO;
  end;
end;

ruleset arrangement : 1..5; pair : 0..5; load_wide_0 : boolean; load_wide_1 : boolean;
        store_masks : 0..4; events : 0..1 do
startstate "program"
var loads : 0..2; stores : 0..2; k : kind_t;
begin
  clear_state();
  loads := 0;
  stores := 0;
  for p : pos_t do
    if load_slot(arrangement, p) then
      prog[p].kind := LOAD;
      prog[p].mask := ((loads = 0) ? load_wide_0 : load_wide_1) ? 3 : 1;
      prog[p].aq := false;
      loads := loads + 1;
    else
      k := (stores = 0) ? pair_first(pair) : pair_second(pair);
      prog[p].kind := k;
      prog[p].aq := k = AMO & pair = 4;
      if pair = 0 then
        prog[p].mask := store_mask(store_masks, stores);
      else
        prog[p].mask := 3;
      end;
      stores := stores + 1;
    end;
  end;
  -- programs of plain stores run with the remote write and eviction only
  budget_flush := events = 0 & pair != 0;
  budget_remote := events = 1 | pair = 0;
  budget_evict := events = 1 | pair = 0;
end;
end;

-- dispatch

rule "dispatch"
  dispatch_ptr < OPS
==>
begin
  for p : pos_t do
    if p >= dispatch_ptr then
      rob[p].alive := true;
      rob[p].addr_sent := false;
      rob[p].data_sent := false;
      if prog[p].kind = LOAD then
        if lq[p].state != LQ_FREE then
          error "dispatch into a busy LQ entry";
        end;
        lq[p].state := LQ_NO_ADDR;
      else
        if sq[p].state != SQ_FREE then
          error "dispatch into a busy SQ entry";
        end;
        sq[p].state := SQ_OPEN;
        sq[p].addr_ready := prog[p].kind = FENCE;
        sq[p].data_ready := prog[p].kind = FENCE | prog[p].kind = LR;
      end;
    end;
  end;
  dispatch_ptr := OPS;
end;

-- address generation

ruleset p : pos_t do
rule "store address"
  prog[p].kind != LOAD & prog[p].kind != FENCE & rob[p].alive & !rob[p].addr_sent
==>
begin
  rob[p].addr_sent := true;
  if sq[p].state != SQ_OPEN | sq[p].addr_ready then
    error "store address for an entry that expects none";
  end;
  sq[p].addr_ready := true;
  if is_writer(prog[p].kind) then
    -- ordering ghost: a younger load holding data not from this or a younger store
    for q : pos_t do
      if q > p & prog[q].kind = LOAD & overlaps(prog[p].mask, prog[q].mask) then
        if lq[q].state = LQ_DONE then
          for b : byte_t do
            if has_byte(prog[p].mask, b) & has_byte(prog[q].mask, b) then
              if !local_writer(lq[q].value[b]) then
                lq[q].stale := true;
              elsif lq[q].value[b] - 1 < p then
                lq[q].stale := true;
              end;
            end;
          end;
        end;
      end;
    end;
    -- reverse search
    for q : pos_t do
      if q > p & prog[q].kind = LOAD & passed_s1(q) & overlaps(prog[p].mask, prog[q].mask) then
        if !(lq[q].source = SRC_SQ & lq[q].source_pos > p) then
          cover "a resolving store flushes a younger performed load" true;
          request_flush(q);
          return;
        end;
      end;
    end;
  end;
end;
end;

ruleset p : pos_t do
rule "store data"
  is_writer(prog[p].kind) & rob[p].alive & !rob[p].data_sent
==>
begin
  rob[p].data_sent := true;
  if sq[p].state != SQ_OPEN | sq[p].data_ready then
    error "store data for an entry that expects none";
  end;
  sq[p].data_ready := true;
end;
end;

-- load issue and search; choice names the speculation outcome when an
-- older store address is unknown: OPS proceeds, OPS+1 waits for all, s waits for s
ruleset p : pos_t; choice : 0..OPS+1 do
rule "load issue"
  prog[p].kind = LOAD
  & ((rob[p].alive & !rob[p].addr_sent)
     | lq[p].state = LQ_READY | (lq[p].state = LQ_WAIT & wait_met(p)))
  & (choice = OPS
     | (choice = OPS+1 & older_unknown(p))
     | (choice < p & choice < OPS
        & sq[choice].state != SQ_FREE & is_writer(prog[choice].kind) & !sq[choice].addr_ready))
==>
var m : ptr_t; e : 0..SB_SIZE; y : pos_t;
begin
  -- address transfer, issued at once
  if !rob[p].addr_sent then
    rob[p].addr_sent := true;
    if lq[p].state != LQ_NO_ADDR then
      error "load address for an entry that expects none";
    end;
  end;

  undefine lq[p];
  lq[p].state := LQ_WAIT;
  lq[p].marked := false;
  lq[p].stale := false;

  -- load-load check
  if marked_younger(p) then
    cover "a load flushes a younger marked load" true;
  end;
  flush_marked_younger(p);

  if choice = OPS+1 then
    lq[p].wait := W_ALL_ADDR;
    return;
  end;
  if choice < OPS then
    lq[p].wait := W_ADDR;
    lq[p].wait_pos := choice;
    return;
  end;

  -- youngest older store match in the SQ
  m := OPS;
  for s : pos_t do
    if s < p & sq[s].state != SQ_FREE & is_writer(prog[s].kind) & sq[s].addr_ready
       & overlaps(prog[s].mask, prog[p].mask) then
      m := s;
    end;
  end;
  if m != OPS then
    if prog[m].kind != STORE | !covers(prog[m].mask, prog[p].mask) then
      cover "a load waits for a partial or atomic overlap to drain" true;
      lq[p].wait := W_DRAIN;
      lq[p].wait_pos := m;
    elsif sq[m].data_ready then
      lq[p].state := LQ_DONE;
      lq[p].source := SRC_SQ;
      lq[p].source_pos := m;
      for b : byte_t do
        if has_byte(prog[p].mask, b) then
          lq[p].value[b] := m + 1;
        end;
      end;
    else
      lq[p].wait := W_DATA;
      cover "a load waits for store data" true;
      lq[p].wait_pos := m;
    end;
    return;
  end;

  -- youngest store buffer match
  e := SB_SIZE;
  for i : sb_index_t do
    if i < sb_count & overlaps(sb[i].mask, prog[p].mask) then
      e := i;
    end;
  end;
  if e != SB_SIZE then
    if covers(sb[e].mask, prog[p].mask) then
      lq[p].state := LQ_DONE;
      lq[p].source := SRC_SB;
      cover "a load forwards from the store buffer" true;
      for b : byte_t do
        if has_byte(prog[p].mask, b) then
          lq[p].value[b] := sb[e].value[b];
        end;
      end;
    else
      for s : pos_t do
        if sb[e].member[s] then
          y := s;
        end;
      end;
      lq[p].wait := W_DRAIN;
      lq[p].wait_pos := y;
    end;
    return;
  end;

  -- L1D access
  lq[p].source := SRC_CACHE;
  if line_present then
    lq[p].state := LQ_DONE;
    for b : byte_t do
      if has_byte(prog[p].mask, b) then
        lq[p].value[b] := memory[b];
      end;
    end;
  else
    lq[p].state := LQ_PIPE;
    lq[p].fill_seen := false;
    mshr_busy := true;
  end;
end;
end;

-- L1D miss response
ruleset p : pos_t do
rule "l1d miss response"
  lq[p].state = LQ_PIPE
==>
var seen : boolean;
begin
  seen := lq[p].fill_seen;
  undefine lq[p];
  if seen then
    lq[p].state := LQ_READY;
  else
    lq[p].state := LQ_WAIT;
    lq[p].wait := W_FILL;
  end;
end;
end;

rule "l1d fill"
  mshr_busy
==>
begin
  mshr_busy := false;
  line_present := true;
  for p : pos_t do
    if lq[p].state = LQ_WAIT then
      if lq[p].wait = W_FILL then
        undefine lq[p];
        lq[p].state := LQ_READY;
      end;
    elsif lq[p].state = LQ_PIPE then
      cover "a fill arrives before the miss response" true;
      lq[p].fill_seen := true;
    end;
  end;
end;

-- coherence

rule "remote write"
  budget_remote
==>
begin
  budget_remote := false;
  for b : byte_t do
    memory[b] := OPS + 1;
  end;
  write_rank[OPS+1] := next_rank;
  next_rank := next_rank + 1;
  if line_present then
    line_present := false;
    l1d_reservation := false;
    mark_line();
  end;
end;

rule "eviction"
  budget_evict & budget_remote & line_present & !mshr_busy
==>
begin
  budget_evict := false;
  line_present := false;
  l1d_reservation := false;
  mark_line();
end;

-- SQ ops at the head

ruleset p : pos_t do
rule "execute at head"
  head = p & rob[p].alive & prog[p].kind != LOAD & prog[p].kind != STORE
  & sq[p].state = SQ_OPEN & sq[p].addr_ready & sq[p].data_ready & sb_count = 0
  & atomic.state = AT_IDLE
==>
begin
  if prog[p].kind = FENCE then
    sq[p].state := SQ_DONE;
    if marked_younger(p) then
      cover "a fence flushes a younger marked load" true;
    end;
    flush_marked_younger(p);
    take_snapshot(p);
    return;
  end;
  atomic.state := AT_REQUEST;
  atomic.pos := p;
  atomic.killed := false;
  sq[p].state := SQ_ISSUED;
end;
end;

rule "l1d atomic"
  atomic.state = AT_REQUEST & !mshr_busy
==>
var p : pos_t;
begin
  p := atomic.pos;
  line_present := true;
  switch prog[p].kind
  case LR:
    atomic.value := memory;
    l1d_reservation := true;
  case SC:
    atomic.ok := l1d_reservation;
    if !l1d_reservation & exists q : pos_t do prog[q].kind = LR & rob[q].committed end then
      cover "an SC fails after its reservation was lost" true;
    end;
    l1d_reservation := false;
    if atomic.ok then
      for q : pos_t do
        if q < p & prog[q].kind = LR & rob[q].committed then
          if memory != rob[q].value then
            error "store-conditional succeeded across another write";
          end;
        end;
      end;
      perform_write(p);
    end;
  case AMO:
    atomic.value := memory;
    perform_write(p);
  else
    error "atomic request of a plain op";
  end;
  atomic.state := AT_RESPONSE;
end;

rule "atomic response"
  atomic.state = AT_RESPONSE
==>
var p : pos_t;
begin
  p := atomic.pos;
  if atomic.killed then
    undefine atomic;
    atomic.state := AT_IDLE;
    return;
  end;
  if sq[p].state != SQ_ISSUED | !rob[p].alive then
    error "atomic response for an op that expects none";
  end;
  sq[p].state := SQ_DONE;
  switch prog[p].kind
  case LR:
    rob[p].value := atomic.value;
    if marked_younger(p) then
      cover "an LR flushes a younger marked load" true;
    end;
    flush_marked_younger(p);
  case SC:
    rob[p].sc_ok := atomic.ok;
  case AMO:
    rob[p].value := atomic.value;
    if prog[p].aq then
      if marked_younger(p) then
        cover "an acquire AMO flushes a younger marked load" true;
      end;
      flush_marked_younger(p);
      take_snapshot(p);
    end;
  end;
  undefine atomic;
  atomic.state := AT_IDLE;
end;

-- ROB

function commit_ready(p : pos_t; merge : boolean) : boolean;
begin
  if !rob[p].alive | (flush_request.valid & flush_request.pos <= p) then
    return false;
  end;
  switch prog[p].kind
  case LOAD:
    return !merge & lq[p].state = LQ_DONE;
  case STORE:
    if !sq[p].addr_ready | !sq[p].data_ready then
      return false;
    end;
    return merge ? sb_count > 0 : sb_count < SB_SIZE;
  else
    return !merge & sq[p].state = SQ_DONE;
  end;
end;

ruleset merge : boolean do
rule "commit"
  head < OPS & commit_ready(head, merge)
==>
var p : pos_t;
begin
  p := head;
  switch prog[p].kind
  case LOAD:
    if lq[p].stale then
      error "a load retired after an older store resolved past it";
    end;
    check_read(p, lq[p].value);
    rob[p].value := lq[p].value;
    free_lq(p);
  case STORE:
    if merge then
      cover "a store coalesces in the store buffer" true;
      sb[sb_count-1].mask := mask_union(sb[sb_count-1].mask, prog[p].mask);
      sb[sb_count-1].member[p] := true;
      for b : byte_t do
        if has_byte(prog[p].mask, b) then
          sb[sb_count-1].value[b] := p + 1;
        end;
      end;
    else
      sb[sb_count].mask := prog[p].mask;
      for q : pos_t do
        sb[sb_count].member[q] := q = p;
      end;
      for b : byte_t do
        if has_byte(prog[p].mask, b) then
          sb[sb_count].value[b] := p + 1;
        end;
      end;
      sb_count := sb_count + 1;
    end;
    free_sq(p);
  else
    if is_reader(prog[p].kind) then
      check_read(p, rob[p].value);
    end;
    if prog[p].kind = SC & rob[p].sc_ok != rob[p].written then
      error "an SC result disagrees with memory";
    end;
    free_sq(p);
  end;
  rob[p].alive := false;
  rob[p].committed := true;
  head := head + 1;
end;
end;

rule "drain"
  sb_count > 0 & !mshr_busy
==>
begin
  line_present := true;
  for p : pos_t do
    if sb[0].member[p] then
      if p + 1 <= last_drained then
        error "store buffer drained out of order";
      end;
      if !rob[p].committed then
        error "store buffer holds an uncommitted store";
      end;
      perform_write(p);
      last_drained := p + 1;
    end;
  end;
  for b : byte_t do
    if has_byte(sb[0].mask, b) then
      memory[b] := sb[0].value[b];
    end;
  end;
  for i : sb_index_t do
    if i + 1 < sb_count then
      sb[i] := sb[i+1];
    end;
  end;
  sb_count := sb_count - 1;
  undefine sb[sb_count];
end;

rule "rob flush"
  flush_request.valid
==>
begin
  flush(flush_request.pos);
end;

ruleset p : pos_t do
rule "external flush"
  budget_flush & rob[p].alive
  & !(p = head & (prog[p].kind = SC | prog[p].kind = AMO))
==>
begin
  budget_flush := false;
  flush(p);
end;
end;

-- properties

invariant "flush request names a live performed load"
  flush_request.valid ->
    (prog[flush_request.pos].kind = LOAD & rob[flush_request.pos].alive);

invariant "store buffer holds only committed stores"
  forall i : sb_index_t do
    i < sb_count -> forall p : pos_t do sb[i].member[p] -> rob[p].committed end
  end;

invariant "every committed store written exactly once at the end"
  (head = OPS & sb_count = 0) ->
    forall p : pos_t do
      (prog[p].kind = STORE | prog[p].kind = AMO) -> rob[p].written
    end;

-- a finished program idles, so only a hang leaves no rule enabled
rule "finished"
  head = OPS & sb_count = 0
==>
begin
end;

cover "an executed SC or AMO waits at the head while the ROB could flush"
  budget_flush & head < OPS
  & exists p : pos_t do
      p = head & (prog[p].kind = SC | prog[p].kind = AMO) & sq[p].state = SQ_DONE
    end;
