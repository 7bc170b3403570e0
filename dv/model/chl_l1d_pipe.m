const
  WAYS : 2;
  LINES : 3;
  MSHRS : 2;
  BANKS : 2;
  GRANT_HOLD : 4;
  LSQ_EVENTS : 22;
  L2_EVENTS : 13;
  SCENARIOS : 7;
  DRAIN : 24;

type
  way_t : 0..WAYS-1;
  line_t : 0..LINES-1;
  mshr_t : 0..MSHRS-1;
  mshr_opt_t : 0..MSHRS;
  bank_t : 0..BANKS-1;
  pipe_t : 0..1;
  lane_t : 0..1;
  hold_t : 0..GRANT_HOLD;
  lsq_event_t : 0..LSQ_EVENTS-1;
  l2_event_t : 0..L2_EVENTS-1;

  mesi_t : enum { MESI_I, MESI_S, MESI_E, MESI_M };

  tag_t : record
    state : mesi_t;
    line : line_t;
  end;

  mshr_state_t : enum { MS_FREE, MS_HELD, MS_SEND, MS_SENT, MS_GRANTED, MS_FILLED };

  mshr_entry_t : record
    state : mshr_state_t;
    line : line_t;
    getm : boolean;
  end;

  op_kind_t : enum { OP_GRANT, OP_SNOOP };

  op_t : record
    valid : boolean;
    kind : op_kind_t;
    id : mshr_t;
    getm : boolean;
    line : line_t;
    exclusive : boolean;
    fill : boolean;
    way : way_t;
    hit : boolean;
    target : tag_t;
    dirty : boolean;
    data : boolean;
  end;

  slot_state_t : enum { SLOT_FREE, SLOT_RESERVED, SLOT_VALID };

  writeback_t : record
    state : slot_state_t;
    line : line_t;
    dirty : boolean;
    data : boolean;
    answered : boolean;
  end;

  response_t : record
    state : slot_state_t;
    line : line_t;
    exclusive : boolean;
    dirty : boolean;
    data : boolean;
  end;

  ack_t : record
    state : slot_state_t;
    id : mshr_t;
  end;

  load_state_t : enum { LD_IDLE, LD_READY, LD_C2, LD_WAIT_FILL, LD_WAIT_ANY };

  load_t : record
    state : load_state_t;
    line : line_t;
    hit : boolean;
    tag : mshr_t;
    seen : array [mshr_t] of boolean;
  end;

  payload_t : record
    valid : boolean;
    line : line_t;
    bank : bank_t;
  end;

  lookup_t : record
    valid : boolean;
    way : way_t;
    state : mesi_t;
  end;

  grant_offer_t : record
    valid : boolean;
    id : mshr_t;
    exclusive : boolean;
  end;

  snoop_offer_t : record
    valid : boolean;
    line : line_t;
    exclusive : boolean;
  end;

  access_t : array [way_t] of array [bank_t] of boolean;

var
  -- cache
  tags : array [way_t] of tag_t;
  data : array [way_t] of boolean;
  mshr : array [mshr_t] of mshr_entry_t;
  m0 : op_t;
  m1 : op_t;
  m2 : op_t;
  writeback : writeback_t;
  response : response_t;
  ack : ack_t;
  hold : record count : hold_t; line : line_t; end;
  grant_turn : boolean;
  payload : array [lane_t] of payload_t;
  lookup : array [lane_t] of lookup_t;
  ready : array [lane_t] of boolean;
  head_granted : boolean;

  -- LSQ
  load : array [pipe_t] of load_t;
  load_bank : array [pipe_t] of bank_t;
  notified : array [line_t] of boolean;

  -- L2
  memory : array [line_t] of boolean;
  owner : array [line_t] of boolean;
  grant_offer : grant_offer_t;
  snoop_offer : snoop_offer_t;
  unacked : array [mshr_t] of boolean;
  unacked_line : array [mshr_t] of line_t;
  snooped : array [line_t] of boolean;

  -- scenario
  load_lines : array [pipe_t] of array [line_t] of boolean;
  store_lines : array [line_t] of boolean;
  store_banks : array [bank_t] of boolean;
  snoop_lines : array [line_t] of boolean;
  pipe1_paired : boolean;
  pipe1_once : boolean;
  stalls : boolean;

  -- events allowed in this state, kept to make the guards cheap
  lsq_ok : array [lsq_event_t] of boolean;
  l2_ok : array [l2_event_t] of boolean;
  victim_ok : boolean;

-- lookups

function way_of(l : line_t) : 0..WAYS;
begin
  for w : way_t do
    if tags[w].state != MESI_I then
      if tags[w].line = l then
        return w;
      end;
    end;
  end;
  return WAYS;
end;

function state_of(l : line_t) : mesi_t;
begin
  if way_of(l) = WAYS then
    return MESI_I;
  end;
  return tags[way_of(l)].state;
end;

function mshr_of(l : line_t) : mshr_opt_t;
begin
  for m : mshr_t do
    if mshr[m].state != MS_FREE then
      if mshr[m].line = l then
        return m;
      end;
    end;
  end;
  return MSHRS;
end;

function free_mshr() : mshr_opt_t;
begin
  for m : mshr_t do
    if mshr[m].state = MS_FREE then
      return m;
    end;
  end;
  return MSHRS;
end;

function in_writeback(l : line_t) : boolean;
begin
  return writeback.state = SLOT_VALID & writeback.line = l;
end;

function readout(op : op_t) : boolean;
begin
  if !op.valid then
    return false;
  end;
  if op.kind = OP_GRANT then
    return !op.hit & op.target.state = MESI_M;
  end;
  return op.hit & op.target.state = MESI_M;
end;

-- state written at the end of M1: none when the op changes nothing
function m1_writes(op : op_t) : boolean;
begin
  if !op.valid then
    return false;
  end;
  if op.kind = OP_GRANT then
    return !op.hit & op.target.state != MESI_I;
  end;
  if !op.hit then
    return false;
  end;
  return op.exclusive | op.target.state != MESI_S;
end;

-- the L2's view of its own transactions

function snoop_outstanding(l : line_t) : boolean;
begin
  if snoop_offer.valid then
    if snoop_offer.line = l then return true; end;
  end;
  return snooped[l];
end;

function grant_outstanding(l : line_t) : boolean;
begin
  if grant_offer.valid then
    if mshr[grant_offer.id].line = l then return true; end;
  end;
  for m : mshr_t do
    if unacked[m] then
      if unacked_line[m] = l then return true; end;
    end;
  end;
  return false;
end;

function id_open(m : mshr_t) : boolean;
begin
  if grant_offer.valid then
    if grant_offer.id = m then return true; end;
  end;
  return unacked[m];
end;

-- LSQ events: 0 none, 1-3 a load of line e-1 on pipe 0, 4-6 on pipe 1, 7-15 on
-- both pipes, 16-21 a store to line (e-16)/2 and bank (e-16)%2
-- L2 events: 0 ready, 1 stall, 2-5 a grant offer, 6-11 a snoop offer, 12 WbAck

function load_line(e : lsq_event_t; p : pipe_t) : 0..LINES;
begin
  if e >= 1 & e <= 3 & p = 0 then return e - 1; end;
  if e >= 4 & e <= 6 & p = 1 then return e - 4; end;
  if e >= 7 & e <= 15 then
    if p = 0 then return (e - 7) / 3; end;
    return (e - 7) % 3;
  end;
  return LINES;
end;

function l2_legal(g : l2_event_t) : boolean;
var m : mshr_t; l : line_t; x : boolean;
begin
  if g <= 1 then
    return g = 0 | stalls;
  end;
  if g <= 5 then
    m := (g - 2) / 2;
    x := (g - 2) % 2 = 1;
    return !grant_offer.valid & mshr[m].state = MS_SENT & (x | !mshr[m].getm)
           & !snoop_outstanding(mshr[m].line);
  end;
  if g <= 11 then
    l := (g - 6) / 2;
    return snoop_lines[l] & !snoop_offer.valid & !snoop_outstanding(l) & !grant_outstanding(l);
  end;
  return writeback.state = SLOT_VALID;
end;

-- latest versions: a write leaves every other copy of the line stale

procedure stale_copy(var op : op_t; l : line_t);
begin
  -- a grant holds its own line in fill and the victim's readout in data
  if op.valid then
    if op.line = l & !isundefined(op.fill) then
      op.fill := false;
    end;
    if !isundefined(op.data) then
      if op.kind = OP_SNOOP & op.line = l then
        op.data := false;
      elsif op.kind = OP_GRANT & op.target.line = l then
        op.data := false;
      end;
    end;
  end;
end;

procedure overwrite(l : line_t);
begin
  for w : way_t do
    if tags[w].state != MESI_I then
      if tags[w].line = l then
        data[w] := false;
      end;
    end;
  end;
  memory[l] := false;
  if in_writeback(l) then
    if writeback.dirty then writeback.data := false; end;
  end;
  if response.state = SLOT_VALID then
    if response.line = l & response.dirty then response.data := false; end;
  end;
  stale_copy(m0, l);
  stale_copy(m1, l);
  stale_copy(m2, l);
end;

procedure read_bank(var reads : access_t; w : way_t; b : bank_t);
begin
  if reads[0][b] | reads[1][b] then
    error "a bank is read twice in one cycle";
  end;
  reads[w][b] := true;
end;

procedure write_bank(var writes : access_t; w : way_t; b : bank_t);
begin
  if writes[0][b] | writes[1][b] then
    error "a bank is written twice in one cycle";
  end;
  writes[w][b] := true;
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure allocate(m : mshr_t; l : line_t; getm : boolean);
begin
  if way_of(l) != WAYS & !getm then
    error "a miss allocates an MSHR for a line the cache holds";
  end;
  mshr[m].line := l;
  mshr[m].getm := getm;
  if in_writeback(l) then
    mshr[m].state := MS_HELD;
    cover "an acquire waits for the writeback of its line" true;
  else
    mshr[m].state := MS_SEND;
  end;
end;

-- one clock cycle

procedure cycle(e : lsq_event_t; g : l2_event_t; victim : way_t);
var
  old_tags : array [way_t] of tag_t;
  old_data : array [way_t] of boolean;
  busy_m0 : boolean;
  busy_m1 : boolean;
  grant_m1 : boolean;
  getm_m2 : boolean;
  old_ready : array [lane_t] of boolean;
  old_payload : array [lane_t] of payload_t;
  old_lookup : array [lane_t] of lookup_t;
  old_hold : hold_t;
  old_hold_line : line_t;
  old_writeback : slot_state_t;
  old_response : slot_state_t;
  old_ack : slot_state_t;
  old_send : array [mshr_t] of boolean;
  next_m0 : op_t;
  next_m1 : op_t;
  stall : boolean;
  fill : boolean;
  fill_id : mshr_t;
  written : array [bank_t] of boolean;
  reads : access_t;
  writes : access_t;
  store_done : array [lane_t] of boolean;
  refused : boolean;
  tag_write : boolean;
  placed : boolean;
  l : 0..LINES;
  w : 0..WAYS;
  m : mshr_opt_t;
  grant_ok : boolean;
  snoop_ok : boolean;
  take_grant : boolean;
  take_snoop : boolean;
  remote_line : 0..LINES;
  granted_line : 0..LINES;
begin
  old_tags := tags;
  old_data := data;
  busy_m0 := m0.valid;
  busy_m1 := m1.valid;
  grant_m1 := m1.valid & m1.kind = OP_GRANT;
  getm_m2 := m2.valid & m2.kind = OP_GRANT;
  if getm_m2 then
    getm_m2 := m2.getm;
  end;
  old_ready := ready;
  old_payload := payload;
  old_lookup := lookup;
  old_hold := hold.count;
  if old_hold > 0 then
    old_hold_line := hold.line;
  else
    undefine old_hold_line;
  end;
  old_writeback := writeback.state;
  old_response := response.state;
  old_ack := ack.state;
  for t : mshr_t do
    old_send[t] := mshr[t].state = MS_SEND;
  end;
  stall := g = 1;
  remote_line := LINES;
  granted_line := LINES;
  tag_write := false;
  for v : way_t do
    for b : bank_t do
      reads[v][b] := false;
      writes[v][b] := false;
    end;
  end;

  if hold.count > 0 then
    hold.count := hold.count - 1;
    if hold.count = 0 then
      undefine hold.line;
    end;
  end;

  fill := m2.valid & m2.kind = OP_GRANT;
  if fill then
    fill_id := m2.id;
  else
    undefine fill_id;
  end;

  -- banks written this cycle, as the registered state tells the load ports
  for b : bank_t do
    written[b] := fill;
    for p : lane_t do
      if old_ready[p] & old_payload[p].valid then
        if old_payload[p].bank = b then
          written[b] := true;
        end;
      end;
    end;
  end;

  -- LSQ: waiting loads wake on fills
  if fill then
    for p : pipe_t do
      if load[p].state = LD_WAIT_ANY then
        load[p].state := LD_READY;
      elsif load[p].state = LD_WAIT_FILL then
        if load[p].tag = fill_id then
          load[p].state := LD_READY;
          undefine load[p].tag;
        end;
      end;
    end;
  end;

  -- C2: MSHR compare, merge or allocate, pipe 0 first
  -- the response of C3 is decided here, and a fill in C3 wakes the load as any
  -- later fill does
  for p : pipe_t do
    if load[p].state = LD_C2 then
      if fill then
        load[p].seen[fill_id] := true;
      end;
      if load[p].hit then
        undefine load[p];
        load[p].state := LD_IDLE;
      else
        m := mshr_of(load[p].line);
        if m != MSHRS then
          if mshr[m].state = MS_GRANTED & fill then
            cover "a miss merges in the fill cycle of its MSHR" true;
          end;
          if mshr[m].getm then
            cover "a load miss merges with a GetM" true;
          end;
        else
          m := free_mshr();
          if m != MSHRS then
            allocate(m, load[p].line, false);
          else
            cover "a load miss finds no MSHR free" true;
          end;
        end;
        if m = MSHRS then
          if load[p].seen[0] | load[p].seen[1] then
            load[p].state := LD_READY;
          else
            load[p].state := LD_WAIT_ANY;
          end;
        elsif load[p].seen[m] then
          cover "a miss is reported after the fill of its tag" true;
          load[p].state := LD_READY;
        else
          if !((mshr[m].state = MS_HELD | mshr[m].state = MS_SEND | mshr[m].state = MS_SENT
                | mshr[m].state = MS_GRANTED) & mshr[m].line = load[p].line) then
            error "a miss is reported with a tag whose fill came before the request";
          end;
          load[p].state := LD_WAIT_FILL;
          load[p].tag := m;
        end;
        undefine load[p].hit;
        undefine load[p].seen;
        if p = 1 & pipe1_once then
          undefine load[p];
          load[p].state := LD_IDLE;
        end;
      end;
    end;
  end;

  -- C1: request, refusals, tag lookup, bank read
  for p : pipe_t do
    l := load_line(e, p);
    if l != LINES then
      refused := false;
      if readout(m1) then
        refused := true;
        cover "a load is refused by a readout" true;
      elsif written[load_bank[p]] then
        refused := true;
        if fill then
          cover "a load is refused by a fill" true;
        else
          cover "a load is refused by a store lane write" true;
        end;
      elsif p = 1 & load_line(e, 0) != LINES & load_bank[0] = load_bank[1] then
        refused := true;
        cover "pipe 1 is refused on a shared bank" true;
      end;
      load[p].line := l;
      if refused & p = 1 & pipe1_once then
        undefine load[p];
        load[p].state := LD_IDLE;
      elsif refused then
        load[p].state := LD_READY;
      else
        load[p].state := LD_C2;
        for t : mshr_t do
          load[p].seen[t] := fill & fill_id = t;
        end;
        w := way_of(l);
        load[p].hit := w != WAYS;
        if w != WAYS then
          if !notified[l] then
            error "a load hits a line after its invalidation or eviction";
          end;
          read_bank(reads, w, load_bank[p]);
          if !old_data[w] then
            error "a load hit returns a stale version";
          end;
        elsif notified[l] then
          error "a load misses a line whose fill was reported";
        end;
        if p = 1 & load_line(e, 0) != LINES then
          cover "both pipes are accepted in one cycle" true;
        end;
      end;
    end;
  end;

  -- store lanes: transfer
  for p : lane_t do
    store_done[p] := old_ready[p] & old_payload[p].valid;
    if store_done[p] then
      w := old_lookup[p].way;
      if old_tags[w].state = MESI_I | old_tags[w].line != old_payload[p].line then
        error "a store lane writes a way that does not hold its line";
      end;
      if !(old_tags[w].state = MESI_E | old_tags[w].state = MESI_M) then
        error "a store is performed on a line not held exclusively";
      end;
      write_bank(writes, w, old_payload[p].bank);
      tags[w].state := MESI_M;
    end;
  end;
  if store_done[1] then
    cover "both store lanes transfer in one cycle" true;
  end;

  -- store lanes: GetM for a payload without E or M
  for p : lane_t do
    if old_payload[p].valid & old_lookup[p].valid & !store_done[p] then
      if old_lookup[p].state = MESI_I | old_lookup[p].state = MESI_S then
        m := mshr_of(old_payload[p].line);
        if m = MSHRS then
          m := free_mshr();
          if m != MSHRS then
            allocate(m, old_payload[p].line, true);
            if old_lookup[p].state = MESI_S then
              cover "a store lane asks for GetM on a line in S" true;
            end;
          end;
        elsif !mshr[m].getm then
          cover "a store lane waits for a GetS of its line" true;
        end;
      end;
    end;
  end;

  -- store lanes: lookup through the shared port when M0 leaves it free
  placed := false;
  if !busy_m0 then
    for p : lane_t do
      if !placed & old_payload[p].valid & !old_lookup[p].valid then
        placed := true;
        for q : lane_t do
          if old_payload[q].valid & !old_lookup[q].valid & old_payload[q].line = old_payload[p].line then
            lookup[q].valid := true;
            w := WAYS;
            for v : way_t do
              if old_tags[v].state != MESI_I & old_tags[v].line = old_payload[p].line then
                w := v;
              end;
            end;
            if w = WAYS then
              lookup[q].state := MESI_I;
              undefine lookup[q].way;
            else
              lookup[q].state := old_tags[w].state;
              lookup[q].way := w;
            end;
          end;
        end;
      end;
    end;
  end;

  -- acquire channel: the lowest MSHR to send whose id has no GrantAck waiting
  m := MSHRS;
  for t : mshr_t do
    if m = MSHRS & old_send[t] & !(old_ack != SLOT_FREE & ack.id = t) then
      m := t;
    end;
  end;

  -- L2: takes every acquire; GrantAck and snoop responses unless it stalls
  if m != MSHRS then
    l := mshr[m].line;
    if id_open(m) then
      error "an acquire reuses the id of a grant not yet acknowledged";
    end;
    if mshr[m].getm then
      if state_of(l) = MESI_E | state_of(l) = MESI_M then
        error "a GetM is sent for a line the cache holds exclusively";
      end;
    elsif state_of(l) != MESI_I then
      error "a GetS is sent for a line the cache holds";
    end;
    if in_writeback(l) then
      error "an acquire is sent while its line is in the writeback buffer";
    end;
    mshr[m].state := MS_SENT;
  end;
  if !stall then
    if old_ack = SLOT_VALID then
      if !unacked[ack.id] then
        error "a GrantAck arrives for no grant";
      end;
      unacked[ack.id] := false;
      undefine unacked_line[ack.id];
      undefine ack;
      ack.state := SLOT_FREE;
    end;
    if old_response = SLOT_VALID then
      l := response.line;
      if !snooped[l] then
        error "a snoop response arrives for no snoop";
      end;
      snooped[l] := false;
      if response.dirty then
        memory[l] := response.data;
      end;
      if !memory[l] then
        error "a snoop response misses a store performed before it";
      end;
      owner[l] := false;
      -- another hart writes the line as soon as a ToI gives it ownership
      if response.exclusive then
        remote_line := l;
      end;
      undefine response;
      response.state := SLOT_FREE;
    end;
  end;

  -- M0: lookup through the shared port
  next_m1 := m0;
  if m0.valid then
    w := WAYS;
    for v : way_t do
      if old_tags[v].state != MESI_I & old_tags[v].line = m0.line then
        w := v;
      end;
    end;
    next_m1.hit := w != WAYS;
    if m0.kind = OP_GRANT then
      if w != WAYS then
        if !m0.getm | old_tags[w].state != MESI_S then
          error "a grant arrives for a line the cache holds";
        end;
        next_m1.way := w;
      else
        for v : way_t do
          if w = WAYS & old_tags[v].state = MESI_I then
            w := v;
          end;
        end;
        if w = WAYS then
          w := victim;
        end;
        next_m1.way := w;
        next_m1.target := old_tags[w];
      end;
    else
      next_m1.dirty := false;
      if w != WAYS then
        next_m1.way := w;
        next_m1.target := old_tags[w];
      elsif in_writeback(m0.line) then
        if !writeback.answered then
          next_m1.dirty := writeback.dirty;
          if writeback.dirty then
            next_m1.data := writeback.data;
            cover "a snoop is answered from a PutM entry" true;
          else
            cover "a snoop is answered from a PutE entry" true;
          end;
          writeback.answered := true;
        else
          cover "a second snoop of a writeback entry is answered not held" true;
        end;
      end;
    end;
  end;

  -- M2: install and fill, latch the readout
  if m2.valid then
    if m2.kind = OP_GRANT then
      w := m2.way;
      tags[w].line := m2.line;
      tags[w].state := m2.exclusive ? MESI_E : MESI_S;
      data[w] := m2.fill;
      for b : bank_t do
        write_bank(writes, w, b);
      end;
      tag_write := true;
      notified[m2.line] := true;
      mshr[m2.id].state := MS_FILLED;
      if m2.hit then
        cover "a GetM grant installs in the way of the S copy" true;
      end;
      if writeback.state != SLOT_RESERVED then
        error "a writeback entry is taken before it is free";
      end;
      if !m2.hit & m2.target.state = MESI_M then
        writeback.state := SLOT_VALID;
        writeback.line := m2.target.line;
        writeback.dirty := true;
        writeback.data := m2.data;
        writeback.answered := false;
      elsif !m2.hit & m2.target.state = MESI_E then
        writeback.state := SLOT_VALID;
        writeback.line := m2.target.line;
        writeback.dirty := false;
        undefine writeback.data;
        writeback.answered := false;
      else
        undefine writeback;
        writeback.state := SLOT_FREE;
      end;
      if m2.getm then
        hold.count := GRANT_HOLD;
        hold.line := m2.line;
        granted_line := m2.line;
      end;
    else
      if response.state != SLOT_RESERVED then
        error "a snoop response is written before its slot is free";
      end;
      response.state := SLOT_VALID;
      response.line := m2.line;
      response.exclusive := m2.exclusive;
      response.dirty := m2.dirty;
      if m2.dirty then
        response.data := m2.data;
      else
        undefine response.data;
      end;
    end;
  end;

  -- M1: state write, coherence notice, readout of a dirty line
  m2 := m1;
  if m1.valid then
    if m1.kind = OP_GRANT then
      if ack.state != SLOT_RESERVED then
        error "a GrantAck is written before its slot is free";
      end;
      ack.state := SLOT_VALID;
    end;
    if m1.kind = OP_GRANT | m1.hit then
      w := m1.way;
      if m1_writes(m1) then
        tag_write := true;
        for p : lane_t do
          if store_done[p] & old_lookup[p].way = w then
            error "a store is performed in the cycle its line loses E or M";
          end;
        end;
        if m1.kind = OP_GRANT | m1.exclusive then
          notified[m1.target.line] := false;
          undefine tags[w];
          tags[w].state := MESI_I;
          undefine data[w];
        else
          tags[w].state := MESI_S;
        end;
      end;
      if m1.kind = OP_SNOOP then
        m2.dirty := m1.target.state = MESI_M;
      end;
      if readout(m1) then
        m2.data := old_data[w];
        for b : bank_t do
          read_bank(reads, w, b);
        end;
      end;
    end;
  end;

  m1 := next_m1;

  -- MA: one grant or snoop, in turn
  clear_op(next_m0);
  take_grant := false;
  take_snoop := false;
  -- a GetM grant keeps its set to itself in M2 and the cycle after, so that the
  -- store that asked for it gets its lookup and a ready cycle before any other op
  if !busy_m0 & !busy_m1 & !getm_m2 & old_hold != GRANT_HOLD then
    grant_ok := grant_offer.valid & old_writeback = SLOT_FREE & old_ack = SLOT_FREE;
    snoop_ok := snoop_offer.valid & old_response = SLOT_FREE;
    if grant_offer.valid & old_writeback = SLOT_FREE & old_ack = SLOT_VALID then
      cover "a grant waits for the GrantAck slot" true;
    end;
    if snoop_offer.valid & old_response = SLOT_VALID then
      cover "a snoop waits for the response slot" true;
    end;
    if snoop_ok & old_hold > 0 then
      if old_hold_line = snoop_offer.line then
        snoop_ok := false;
        cover "the grant hold delays a snoop" true;
      end;
    end;
    if grant_ok & snoop_ok then
      cover "a grant and a snoop contend" true;
      take_grant := grant_turn;
      take_snoop := !grant_turn;
    else
      take_grant := grant_ok;
      take_snoop := snoop_ok;
    end;
  end;
  if take_grant then
    grant_turn := false;
    m := grant_offer.id;
    next_m0.valid := true;
    next_m0.kind := OP_GRANT;
    next_m0.id := m;
    next_m0.getm := mshr[m].getm;
    next_m0.line := mshr[m].line;
    next_m0.exclusive := grant_offer.exclusive;
    next_m0.fill := memory[mshr[m].line];
    mshr[m].state := MS_GRANTED;
    owner[mshr[m].line] := grant_offer.exclusive;
    unacked[m] := true;
    unacked_line[m] := mshr[m].line;
    undefine grant_offer;
    grant_offer.valid := false;
    writeback.state := SLOT_RESERVED;
    ack.state := SLOT_RESERVED;
    ack.id := m;
  end;
  if take_snoop then
    grant_turn := true;
    next_m0.valid := true;
    next_m0.kind := OP_SNOOP;
    next_m0.line := snoop_offer.line;
    next_m0.exclusive := snoop_offer.exclusive;
    snooped[snoop_offer.line] := true;
    undefine snoop_offer;
    snoop_offer.valid := false;
    response.state := SLOT_RESERVED;
    for p : lane_t do
      if store_done[p] & old_payload[p].line = next_m0.line then
        cover "a store lane writes in the MA cycle of a snoop of its line" true;
      end;
    end;
    if head_granted & !store_done[0] then
      if old_payload[0].line = next_m0.line then
        error "a snoop takes the line of a GetM grant before its store is performed";
      end;
    end;
  end;
  m0 := next_m0;

  -- L2: new offers and WbAck
  if g >= 2 & g <= 5 then
    grant_offer.valid := true;
    grant_offer.id := (g - 2) / 2;
    grant_offer.exclusive := (g - 2) % 2 = 1;
  elsif g >= 6 & g <= 11 then
    snoop_offer.valid := true;
    snoop_offer.line := (g - 6) / 2;
    snoop_offer.exclusive := (g - 6) % 2 = 1;
  elsif g = 12 then
    l := writeback.line;
    if owner[l] then
      if writeback.dirty then
        memory[l] := writeback.data;
      end;
      if !memory[l] then
        error "a writeback misses a store performed before it";
      end;
      owner[l] := false;
    elsif writeback.dirty then
      cover "a stale PutM is dropped" true;
    end;
    for t : mshr_t do
      if mshr[t].state = MS_HELD & mshr[t].line = writeback.line then
        mshr[t].state := MS_SEND;
      end;
    end;
    undefine writeback;
    writeback.state := SLOT_FREE;
  end;

  -- MSHRs: matchable through the cycle after the fill
  for t : mshr_t do
    if mshr[t].state = MS_FILLED & !(fill & fill_id = t) then
      undefine mshr[t];
      mshr[t].state := MS_FREE;
    end;
  end;

  -- store lanes: results go stale on a tag write and advance with the handshakes
  for p : lane_t do
    if tag_write then
      undefine lookup[p];
      lookup[p].valid := false;
    elsif lookup[p].valid & store_done[0] then
      if old_payload[p].line = old_payload[0].line then
        lookup[p].state := MESI_M;
      end;
    end;
  end;
  if store_done[1] then
    undefine payload;
    undefine lookup;
    for p : lane_t do
      payload[p].valid := false;
      lookup[p].valid := false;
    end;
  elsif store_done[0] then
    payload[0] := payload[1];
    lookup[0] := lookup[1];
    undefine payload[1];
    undefine lookup[1];
    payload[1].valid := false;
    lookup[1].valid := false;
  end;

  if store_done[0] then
    head_granted := false;
  end;
  if granted_line != LINES & payload[0].valid then
    if payload[0].line = granted_line then
      head_granted := true;
    end;
  end;

  -- store buffer: a new entry on the first free lane
  if e >= 16 then
    placed := false;
    for p : lane_t do
      if !placed & !payload[p].valid then
        placed := true;
        payload[p].valid := true;
        payload[p].line := (e - 16) / 2;
        payload[p].bank := (e - 16) % 2;
        undefine lookup[p];
        lookup[p].valid := false;
      end;
    end;
  end;

  -- store lanes: registered readies
  ready[0] := false;
  ready[1] := false;
  if payload[0].valid & lookup[0].valid & !take_grant & !take_snoop & !busy_m0 & !grant_m1 then
    ready[0] := lookup[0].state = MESI_E | lookup[0].state = MESI_M;
    if ready[0] & payload[1].valid & lookup[1].valid then
      ready[1] := (lookup[1].state = MESI_E | lookup[1].state = MESI_M)
                  & payload[1].bank != payload[0].bank;
    end;
  end;

  -- latest versions
  for p : lane_t do
    if store_done[p] then
      overwrite(old_payload[p].line);
      data[old_lookup[p].way] := true;
    end;
  end;
  if remote_line != LINES then
    overwrite(remote_line);
    memory[remote_line] := true;
  end;

  -- one read and one write port a bank, never at one word
  for b : bank_t do
    for v : way_t do
      if reads[v][b] & writes[v][b] then
        error "a word is read and written in one cycle";
      end;
    end;
  end;
end;

-- scenarios: the lines that each pipe loads, the lines stored and snooped
procedure scenario(n : 0..SCENARIOS-1);
begin
  for l : line_t do
    for p : pipe_t do
      load_lines[p][l] := false;
    end;
    store_lines[l] := false;
    snoop_lines[l] := true;
  end;
  store_banks[0] := true;
  store_banks[1] := true;
  load_bank[0] := 0;
  load_bank[1] := 1;
  pipe1_paired := false;
  pipe1_once := false;
  stalls := false;
  switch n
  case 0:
    -- clean lines, evictions
    for l : line_t do
      load_lines[0][l] := true;
    end;
  case 1:
    -- both pipes on two banks
    for l : line_t do
      if l != 2 then
        load_lines[0][l] := true;
        load_lines[1][l] := true;
      end;
    end;
    snoop_lines[2] := false;
    pipe1_paired := true;
    pipe1_once := true;
  case 2:
    -- both pipes on one bank
    load_lines[0][0] := true;
    load_lines[1][0] := true;
    load_bank[1] := 0;
    snoop_lines[1] := false;
    snoop_lines[2] := false;
    pipe1_paired := true;
    pipe1_once := true;
  case 3:
    -- stores and loads of one line
    load_lines[0][0] := true;
    load_lines[0][1] := true;
    store_lines[0] := true;
    snoop_lines[2] := false;
  case 4:
    -- stores to two lines
    store_lines[0] := true;
    store_lines[1] := true;
    snoop_lines[2] := false;
  case 5:
    -- dirty evictions
    load_lines[0][1] := true;
    load_lines[0][2] := true;
    store_lines[0] := true;
    store_banks[1] := false;
    snoop_lines[1] := false;
    snoop_lines[2] := false;
  case 6:
    -- three misses at once, no snoops, an L2 that stalls
    for l : line_t do
      load_lines[0][l] := true;
      load_lines[1][l] := true;
      snoop_lines[l] := false;
    end;
    pipe1_once := true;
    stalls := true;
  end;
end;

-- properties

invariant "the LSQ knows exactly the lines the cache holds"
  forall l : line_t do
    notified[l] = (way_of(l) != WAYS)
  end;

invariant "a line is held in one way at most"
  tags[0].state = MESI_I | tags[1].state = MESI_I | tags[0].line != tags[1].line;

invariant "one MSHR for a line at most"
  mshr[0].state = MS_FREE | mshr[1].state = MS_FREE | mshr[0].line != mshr[1].line;

invariant "lane 1 is ready only with lane 0"
  ready[1] -> ready[0];

-- progress: from every state the loads and the store lanes finish within DRAIN
-- cycles of an L2 that answers at once and sends no snoop, while the LSQ only
-- replays its waiting loads

function quiet() : boolean;
begin
  return load[0].state = LD_IDLE & load[1].state = LD_IDLE
         & !payload[0].valid & !payload[1].valid;
end;

function drain_lsq() : lsq_event_t;
begin
  if load[0].state = LD_READY & load[1].state = LD_READY then
    return 7 + load[0].line * 3 + load[1].line;
  elsif load[0].state = LD_READY then
    return 1 + load[0].line;
  elsif load[1].state = LD_READY then
    return 4 + load[1].line;
  end;
  return 0;
end;

function drain_l2() : l2_event_t;
var g : l2_event_t;
begin
  if writeback.state = SLOT_VALID then
    return 12;
  end;
  for m : mshr_t do
    if mshr[m].state = MS_SENT then
      g := 2 + 2 * m;
      if mshr[m].getm then
        g := g + 1;
      end;
      if l2_legal(g) then
        return g;
      end;
    end;
  end;
  return 0;
end;

-- a state with a snoop in flight only has to reach one without, since that
-- state is checked in turn
function snoop_free() : boolean;
begin
  return !snoop_offer.valid & response.state = SLOT_FREE
         & !(m0.valid & m0.kind = OP_SNOOP) & !(m1.valid & m1.kind = OP_SNOOP)
         & !(m2.valid & m2.kind = OP_SNOOP);
end;

function drains() : boolean;
var
  saved_tags : array [way_t] of tag_t;
  saved_data : array [way_t] of boolean;
  saved_mshr : array [mshr_t] of mshr_entry_t;
  saved_m0 : op_t;
  saved_m1 : op_t;
  saved_m2 : op_t;
  saved_writeback : writeback_t;
  saved_response : response_t;
  saved_ack : ack_t;
  saved_hold : record count : hold_t; line : line_t; end;
  saved_grant_turn : boolean;
  saved_payload : array [lane_t] of payload_t;
  saved_lookup : array [lane_t] of lookup_t;
  saved_ready : array [lane_t] of boolean;
  saved_head_granted : boolean;
  saved_load : array [pipe_t] of load_t;
  saved_notified : array [line_t] of boolean;
  saved_memory : array [line_t] of boolean;
  saved_owner : array [line_t] of boolean;
  saved_grant_offer : grant_offer_t;
  saved_snoop_offer : snoop_offer_t;
  saved_unacked : array [mshr_t] of boolean;
  saved_unacked_line : array [mshr_t] of line_t;
  saved_snooped : array [line_t] of boolean;
  done : boolean;
  snooping : boolean;
begin
  if quiet() then
    return true;
  end;
  snooping := !snoop_free();
  saved_tags := tags;
  saved_data := data;
  saved_mshr := mshr;
  saved_m0 := m0;
  saved_m1 := m1;
  saved_m2 := m2;
  saved_writeback := writeback;
  saved_response := response;
  saved_ack := ack;
  saved_hold := hold;
  saved_grant_turn := grant_turn;
  saved_payload := payload;
  saved_lookup := lookup;
  saved_ready := ready;
  saved_head_granted := head_granted;
  saved_load := load;
  saved_notified := notified;
  saved_memory := memory;
  saved_owner := owner;
  saved_grant_offer := grant_offer;
  saved_snoop_offer := snoop_offer;
  saved_unacked := unacked;
  saved_unacked_line := unacked_line;
  saved_snooped := snooped;
  done := false;
  for i : 1..DRAIN do
    if !done then
      cycle(drain_lsq(), drain_l2(), 0);
      done := quiet() | (snooping & snoop_free());
    end;
  end;
  tags := saved_tags;
  data := saved_data;
  mshr := saved_mshr;
  m0 := saved_m0;
  m1 := saved_m1;
  m2 := saved_m2;
  writeback := saved_writeback;
  response := saved_response;
  ack := saved_ack;
  hold := saved_hold;
  grant_turn := saved_grant_turn;
  payload := saved_payload;
  lookup := saved_lookup;
  ready := saved_ready;
  head_granted := saved_head_granted;
  load := saved_load;
  notified := saved_notified;
  memory := saved_memory;
  owner := saved_owner;
  grant_offer := saved_grant_offer;
  snoop_offer := saved_snoop_offer;
  unacked := saved_unacked;
  unacked_line := saved_unacked_line;
  snooped := saved_snooped;
  return done;
end;

-- any victim when both ways are valid
function victim_choice() : boolean;
begin
  if !m0.valid then
    return false;
  end;
  return m0.kind = OP_GRANT & way_of(m0.line) = WAYS
         & tags[0].state != MESI_I & tags[1].state != MESI_I;
end;

procedure update_legal();
var can : array [pipe_t] of array [line_t] of boolean;
begin
  for p : pipe_t do
    for l : line_t do
      can[p][l] := load_lines[p][l]
                   & (load[p].state = LD_IDLE | (load[p].state = LD_READY & load[p].line = l));
    end;
  end;
  lsq_ok[0] := true;
  for l : line_t do
    lsq_ok[1 + l] := can[0][l];
    lsq_ok[4 + l] := can[1][l] & !pipe1_paired;
    for k : line_t do
      lsq_ok[7 + 3 * l + k] := can[0][l] & can[1][k];
    end;
    for b : bank_t do
      lsq_ok[16 + 2 * l + b] := store_lines[l] & store_banks[b] & !payload[1].valid;
    end;
  end;
  for g : l2_event_t do
    l2_ok[g] := l2_legal(g);
  end;
  victim_ok := victim_choice();
end;

ruleset n : 0..SCENARIOS-1 do
startstate "reset"
begin
  undefine tags;
  undefine data;
  undefine mshr;
  undefine writeback;
  undefine response;
  undefine ack;
  undefine hold;
  undefine payload;
  undefine lookup;
  undefine load;
  undefine grant_offer;
  undefine snoop_offer;
  for v : way_t do
    tags[v].state := MESI_I;
  end;
  for t : mshr_t do
    mshr[t].state := MS_FREE;
  end;
  clear_op(m0);
  clear_op(m1);
  clear_op(m2);
  writeback.state := SLOT_FREE;
  response.state := SLOT_FREE;
  ack.state := SLOT_FREE;
  hold.count := 0;
  grant_turn := true;
  for p : lane_t do
    payload[p].valid := false;
    lookup[p].valid := false;
    ready[p] := false;
  end;
  head_granted := false;
  for p : pipe_t do
    load[p].state := LD_IDLE;
  end;
  for l : line_t do
    notified[l] := false;
    memory[l] := true;
    owner[l] := false;
  end;
  grant_offer.valid := false;
  snoop_offer.valid := false;
  for t : mshr_t do
    unacked[t] := false;
  end;
  undefine unacked_line;
  for l : line_t do
    snooped[l] := false;
  end;
  scenario(n);
  update_legal();
end;
end;

-- every state is expanded once and its idle cycle is always enabled, so the
-- drain of each state is checked in that rule alone
ruleset e : lsq_event_t; g : l2_event_t; victim : way_t do
rule "cycle"
  (victim = 0 | victim_ok) & lsq_ok[e] & l2_ok[g]
==>
begin
  if e = 0 & g = 0 & victim = 0 then
    if !drains() then
      error "a load or a store lane payload does not complete with a cooperating L2";
    end;
  end;
  cycle(e, g, victim);
  update_legal();
end;
end;
