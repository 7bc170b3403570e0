const
  CACHES : 2;
  VERSIONS : 4;
  DEPTH : 3;

type
  cache_t : 0..CACHES-1;
  version_t : 0..VERSIONS-1;
  count_t : 0..DEPTH;
  slot_t : 0..DEPTH-1;
  unacked_t : 0..DEPTH+1;

  line_state_t : enum { I, S, E, M };

  message_t : enum {
    GET_S, GET_M,
    GRANT_S, GRANT_E, GRANT_ERROR,
    GRANT_ACK,
    TO_S, TO_I,
    NOT_HELD, HELD_CLEAN, HELD_DIRTY,
    PUT_E, PUT_M,
    WB_ACK
  };

  channel_name_t : enum { ACQ, GNT, GACK, SNP, SRSP, WB, WBACK };

  entry_t : record
    kind : message_t;
    data : version_t;
  end;

  channel_t : record
    count : count_t;
    slot : array [slot_t] of entry_t;
  end;

  cache_entry_t : record
    state : line_state_t;
    data : version_t;
    acquire : boolean;
    kind : message_t;
    held : boolean;
    wb : boolean;
    wb_kind : message_t;
    wb_data : version_t;
  end;

  home_t : record
    memory : version_t;
    owned : boolean;
    owner : cache_t;
    sharer : array [cache_t] of boolean;
    busy : boolean;
    requester : cache_t;
    kind : message_t;
    to_snoop : array [cache_t] of boolean;
    snooped : array [cache_t] of boolean;
    unacked : array [cache_t] of unacked_t;
  end;

var
  cache : array [cache_t] of cache_entry_t;
  chan : array [cache_t] of array [channel_name_t] of channel_t;
  home : home_t;
  last : version_t;

-- channels

function room(c : cache_t; ch : channel_name_t) : boolean;
begin
  return chan[c][ch].count < DEPTH;
end;

function pending(c : cache_t; ch : channel_name_t) : boolean;
begin
  return chan[c][ch].count > 0;
end;

procedure send(c : cache_t; ch : channel_name_t; kind : message_t);
begin
  if chan[c][ch].count = DEPTH then
    error "channel overflow";
  end;
  chan[c][ch].slot[chan[c][ch].count].kind := kind;
  chan[c][ch].count := chan[c][ch].count + 1;
end;

procedure send_data(c : cache_t; ch : channel_name_t; kind : message_t; data : version_t);
begin
  send(c, ch, kind);
  chan[c][ch].slot[chan[c][ch].count - 1].data := data;
end;

procedure receive(c : cache_t; ch : channel_name_t);
begin
  for i : slot_t do
    if i + 1 < chan[c][ch].count then
      chan[c][ch].slot[i] := chan[c][ch].slot[i + 1];
    end;
  end;
  chan[c][ch].count := chan[c][ch].count - 1;
  undefine chan[c][ch].slot[chan[c][ch].count];
end;

function next_version(v : version_t) : version_t;
begin
  return (v + 1) % VERSIONS;
end;

-- cache

procedure clear_acquire(c : cache_t);
begin
  cache[c].acquire := false;
  undefine cache[c].kind;
  undefine cache[c].held;
end;

procedure clear_writeback(c : cache_t);
begin
  cache[c].wb := false;
  undefine cache[c].wb_kind;
  undefine cache[c].wb_data;
end;

procedure invalidate(c : cache_t);
begin
  cache[c].state := I;
  undefine cache[c].data;
end;

-- an acquire of a line in the writeback buffer waits for its WbAck
procedure request(c : cache_t; kind : message_t);
begin
  cache[c].acquire := true;
  cache[c].kind := kind;
  cache[c].held := cache[c].wb;
  if cache[c].wb then
    cover "an acquire waits for the WbAck of its line" true;
  else
    send(c, ACQ, kind);
  end;
end;

ruleset c : cache_t do

rule "load hit"
  cache[c].state != I
==>
begin
  if cache[c].data != last then
    error "a load returns stale data";
  end;
end;

rule "load miss"
  cache[c].state = I & !cache[c].acquire
==>
begin
  request(c, GET_S);
end;

rule "store hit"
  cache[c].state = E | cache[c].state = M
==>
begin
  last := next_version(last);
  cache[c].data := last;
  cache[c].state := M;
end;

-- a store waits while a GetS of its line is outstanding
rule "store miss"
  (cache[c].state = I | cache[c].state = S) & !cache[c].acquire
==>
begin
  if cache[c].state = S then
    cover "a store upgrades a shared copy" true;
  end;
  request(c, GET_M);
end;

rule "evict"
  cache[c].state != I
==>
begin
  if cache[c].wb then
    error "eviction with the writeback entry busy";
  end;
  switch cache[c].state
  case M:
    cache[c].wb := true;
    cache[c].wb_kind := PUT_M;
    cache[c].wb_data := cache[c].data;
    send_data(c, WB, PUT_M, cache[c].data);
  case E:
    cache[c].wb := true;
    cache[c].wb_kind := PUT_E;
    send(c, WB, PUT_E);
  case S:
    if cache[c].acquire then
      cover "a shared copy is evicted with its GetM outstanding" true;
    end;
  end;
  invalidate(c);
end;

rule "grant"
  pending(c, GNT) & room(c, GACK)
==>
var kind : message_t; data : version_t;
begin
  kind := chan[c][GNT].slot[0].kind;
  if kind != GRANT_ERROR then
    data := chan[c][GNT].slot[0].data;
  end;
  receive(c, GNT);

  if !cache[c].acquire | cache[c].held then
    error "grant with no acquire outstanding";
  end;
  if cache[c].state = E | cache[c].state = M
     | (cache[c].state = S & cache[c].kind = GET_S) then
    error "grant of a line already held";
  end;

  switch kind
  case GRANT_ERROR:
    cover "an error grant" true;
  case GRANT_S:
    if cache[c].kind = GET_M then
      error "GetM granted S";
    end;
    cache[c].state := S;
    cache[c].data := data;
  case GRANT_E:
    if cache[c].kind = GET_S then
      cover "a GetS is granted E" true;
    elsif cache[c].state = S then
      cover "a GetM grant replaces the shared copy" true;
    end;
    cache[c].state := E;
    cache[c].data := data;
  else
    error "unexpected message on the grant channel";
  end;

  clear_acquire(c);
  send(c, GACK, GRANT_ACK);
end;

rule "snoop"
  pending(c, SNP) & room(c, SRSP)
==>
var kind : message_t;
begin
  kind := chan[c][SNP].slot[0].kind;
  receive(c, SNP);
  if kind != TO_S & kind != TO_I then
    error "unexpected message on the snoop channel";
  end;

  switch cache[c].state
  case M:
    send_data(c, SRSP, HELD_DIRTY, cache[c].data);
  case E:
    send(c, SRSP, HELD_CLEAN);
  case S:
    if cache[c].acquire & kind = TO_I then
      cover "a snoop invalidates a shared copy with its GetM outstanding" true;
    end;
    send(c, SRSP, HELD_CLEAN);
  case I:
    -- the buffer answers as if the line were held, for every snoop until WbAck
    if cache[c].wb then
      if home.sharer[c] then
        cover "a writeback entry answers a second snoop" true;
      end;
      if cache[c].acquire then
        cover "a snoop meets an acquire held behind the writeback" true;
      end;
      if cache[c].wb_kind = PUT_M then
        cover "a snoop is answered from a PutM entry" true;
        send_data(c, SRSP, HELD_DIRTY, cache[c].wb_data);
      else
        cover "a snoop is answered from a PutE entry" true;
        send(c, SRSP, HELD_CLEAN);
      end;
    else
      if cache[c].acquire then
        cover "a snoop finds an acquire outstanding and no copy" true;
      end;
      send(c, SRSP, NOT_HELD);
    end;
  end;

  if cache[c].state != I then
    if kind = TO_S then
      cache[c].state := S;
    else
      invalidate(c);
    end;
  end;
end;

rule "writeback acknowledge"
  pending(c, WBACK)
==>
begin
  if chan[c][WBACK].slot[0].kind != WB_ACK then
    error "unexpected message on the writeback acknowledge channel";
  end;
  receive(c, WBACK);
  if !cache[c].wb then
    error "WbAck with no writeback outstanding";
  end;
  clear_writeback(c);
  if cache[c].acquire & cache[c].held then
    cache[c].held := false;
    send(c, ACQ, cache[c].kind);
  end;
end;

end;

-- home

function holds(c : cache_t) : boolean;
begin
  return home.sharer[c] | (home.owned & home.owner = c);
end;

function alone(c : cache_t) : boolean;
begin
  return forall d : cache_t do d != c -> !holds(d) end;
end;

procedure drop_holder(c : cache_t);
begin
  home.sharer[c] := false;
  if home.owned & home.owner = c then
    home.owned := false;
    undefine home.owner;
  end;
end;

ruleset c : cache_t do

rule "home acquire"
  !home.busy & pending(c, ACQ)
==>
var kind : message_t;
begin
  kind := chan[c][ACQ].slot[0].kind;
  receive(c, ACQ);
  if kind != GET_S & kind != GET_M then
    error "unexpected message on the acquire channel";
  end;
  if home.owned & home.owner = c then
    error "acquire from the owner";
  end;
  if home.sharer[c] then
    cover "an acquire from a listed sharer" true;
  end;

  home.busy := true;
  home.requester := c;
  home.kind := kind;
  for d : cache_t do
    home.snooped[d] := false;
    if d = c then
      home.to_snoop[d] := false;
    elsif kind = GET_S then
      home.to_snoop[d] := home.owned & home.owner = d;
    else
      home.to_snoop[d] := holds(d);
    end;
  end;
end;

-- no snoop between a grant to that cache and its GrantAck
rule "home snoop"
  home.busy & home.to_snoop[c] & home.unacked[c] = 0 & room(c, SNP)
==>
begin
  home.to_snoop[c] := false;
  home.snooped[c] := true;
  send(c, SNP, (home.kind = GET_S) ? TO_S : TO_I);
end;

rule "home snoop response"
  pending(c, SRSP)
==>
var kind : message_t; data : version_t;
begin
  kind := chan[c][SRSP].slot[0].kind;
  if kind = HELD_DIRTY then
    data := chan[c][SRSP].slot[0].data;
  end;
  receive(c, SRSP);

  if !home.busy | !home.snooped[c] then
    error "snoop response with no snoop outstanding";
  end;
  home.snooped[c] := false;

  switch kind
  case NOT_HELD:
    if home.owned & home.owner = c then
      error "the owner answers not held";
    end;
    drop_holder(c);
  case HELD_CLEAN, HELD_DIRTY:
    if kind = HELD_DIRTY then
      if data != last then
        error "a snoop response carries stale data";
      end;
      home.memory := data;
    end;
    -- an answer from a writeback entry to ToS leaves a stale sharer, which is harmless
    drop_holder(c);
    home.sharer[c] := home.kind = GET_S;
  else
    error "unexpected message on the snoop response channel";
  end;
end;

rule "home grant acknowledge"
  pending(c, GACK)
==>
begin
  if chan[c][GACK].slot[0].kind != GRANT_ACK then
    error "unexpected message on the grant acknowledge channel";
  end;
  receive(c, GACK);
  if home.unacked[c] = 0 then
    error "GrantAck with no grant outstanding";
  end;
  home.unacked[c] := home.unacked[c] - 1;
end;

-- a writeback from a cache that is not the owner is stale
rule "home writeback"
  pending(c, WB) & room(c, WBACK)
==>
var kind : message_t; data : version_t;
begin
  kind := chan[c][WB].slot[0].kind;
  if kind = PUT_M then
    data := chan[c][WB].slot[0].data;
  end;
  receive(c, WB);
  if kind != PUT_M & kind != PUT_E then
    error "unexpected message on the writeback channel";
  end;

  if home.owned & home.owner = c then
    if home.snooped[c] then
      cover "the owner's writeback arrives with its snoop outstanding" true;
    end;
    if kind = PUT_M then
      if data != last then
        error "a PutM from the owner carries stale data";
      end;
      home.memory := data;
    end;
    drop_holder(c);
  else
    if kind = PUT_M then
      cover "a stale PutM is dropped" true;
    else
      cover "a stale PutE is dropped" true;
    end;
  end;
  send(c, WBACK, WB_ACK);
end;

end;

-- E for a GetS only when no other cache is listed, stale sharers included
ruleset grant : message_t do
rule "home grant"
  home.busy
  & (forall d : cache_t do !home.to_snoop[d] & !home.snooped[d] end)
  & room(home.requester, GNT)
  & (grant = GRANT_ERROR
     | (grant = GRANT_S & home.kind = GET_S)
     | (grant = GRANT_E & alone(home.requester)))
==>
var c : cache_t;
begin
  c := home.requester;
  if grant = GRANT_ERROR then
    send(c, GNT, GRANT_ERROR);
  else
    if home.memory != last then
      error "a grant carries stale data";
    end;
    send_data(c, GNT, grant, home.memory);
    if grant = GRANT_E then
      for d : cache_t do
        home.sharer[d] := false;
      end;
      home.owned := true;
      home.owner := c;
    else
      if home.owned then
        error "GetS granted S with an owner";
      end;
      home.sharer[c] := true;
    end;
  end;
  home.unacked[c] := home.unacked[c] + 1;

  home.busy := false;
  undefine home.requester;
  undefine home.kind;
end;
end;

-- start

startstate "idle"
begin
  undefine cache;
  undefine chan;
  undefine home;
  for c : cache_t do
    cache[c].state := I;
    cache[c].acquire := false;
    cache[c].wb := false;
    for ch : channel_name_t do
      chan[c][ch].count := 0;
    end;
    home.sharer[c] := false;
    home.to_snoop[c] := false;
    home.snooped[c] := false;
    home.unacked[c] := 0;
  end;
  home.memory := 0;
  home.owned := false;
  home.busy := false;
  last := 0;
end;

-- properties

invariant "single writer or multiple readers"
  forall c : cache_t do
    (cache[c].state = E | cache[c].state = M) ->
      forall d : cache_t do d != c -> cache[d].state = I end
  end;

invariant "the directory lists every copy"
  forall c : cache_t do
    ((cache[c].state = E | cache[c].state = M) -> (home.owned & home.owner = c))
    & (cache[c].state = S -> holds(c))
  end;

invariant "every acquire gets exactly one grant"
  forall c : cache_t do
    chan[c][ACQ].count + chan[c][GNT].count + ((home.busy & home.requester = c) ? 1 : 0)
      = ((cache[c].acquire & !cache[c].held) ? 1 : 0)
  end;

invariant "every grant gets exactly one GrantAck"
  forall c : cache_t do
    home.unacked[c] = chan[c][GNT].count + chan[c][GACK].count
  end;

invariant "every writeback gets exactly one WbAck"
  forall c : cache_t do
    chan[c][WB].count + chan[c][WBACK].count = (cache[c].wb ? 1 : 0)
  end;

invariant "an acquire waits only behind a writeback"
  forall c : cache_t do
    (cache[c].acquire & cache[c].held) -> cache[c].wb
  end;

ruleset c : cache_t do
liveness "a cache can always complete a load"
  cache[c].state != I;

liveness "a cache can always complete a store"
  cache[c].state = E | cache[c].state = M;
end;

cover "a snoop waits for a GrantAck"
  home.busy & exists c : cache_t do home.to_snoop[c] & home.unacked[c] > 0 end;

cover "a full GrantAck channel holds back a grant"
  exists c : cache_t do chan[c][GACK].count = DEPTH & chan[c][GNT].count > 0 end;
