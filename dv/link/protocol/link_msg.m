-- Flit link replay protocol, both ends and both lines, message level

const
  SEQ_MOD: 16;
  TX_FLITS: 2;
  RX_FLITS: 2;
  FLIT_COUNT: 3;
  REVERSE_FLITS: 0;
  START_SEQ: 15;
  LINE_DEPTH: 1;
  RX_PENDING: 2;
  NOP_IN_FLIGHT: 1;
  STRAY_CLAIMS: true;
  CHECK_PROGRESS: false;
  REPLAY_MODES: 2;
  OLD_FLITS: 1;
  OLD_INIT_KINDS: 0;
  LONE_RESETS: false;
  LONE_RESET_OF_FIRST_UP: true;
  ROUND_TRIP_HOLD_OFF: true;
  SKEWED_RESETS: false;
  CHECK_DETECTION: false;
  CORRUPT_DATA: FLIT_COUNT;

type
  EndId: 0..1;
  Seq: 0..SEQ_MOD - 1;
  Count: 0..FLIT_COUNT;
  Payload: 0..FLIT_COUNT - 1;
  SlotData: 0..FLIT_COUNT;
  Slot: 0..RX_FLITS - 1;
  SlotChoice: 0..RX_FLITS;
  LineIndex: 0..LINE_DEPTH - 1;
  LineCount: 0..LINE_DEPTH;
  PendIndex: 0..RX_PENDING - 1;
  PendCount: 0..RX_PENDING;
  Life: 0..1;

  FlitKind: enum { PAYLOAD, NOP, INIT, OLD };
  ReqKind: enum { REQ_NONE, REQ_SELECTIVE, REQ_GO_BACK };
  LinkState: enum { WAIT_INIT, INIT_SEEN, RUNNING };
  SendChoice: enum { SEND_NEW, SEND_NOP };
  ResetState: enum { SETTLED, LONE, SKEWED };

  -- A bad flit keeps only its bad bit, the rest is undefined. The life of a
  -- payload flit counts the sender's resets of one end alone, so that a flit
  -- from before such a reset is never taken for a new one.
  Flit: record
    bad: boolean;
    kind: FlitKind;
    seq: Seq;
    data: Payload;
    life: Life;
    ack: Seq;
    req_kind: ReqKind;
    req_seq: Seq;
    init_seen: boolean;
  end;

  Line: record
    count: LineCount;
    entry: array [LineIndex] of Flit;
  end;

  Pending: record
    flit: Flit;
    written: boolean;
    slot: Slot;
  end;

  Endpoint: record
    link: LinkState;
    init_sent: boolean;

    -- transmit half, flit numbers counted from START_SEQ
    oldest: Count;
    next_unsent: Count;
    queued: array [Payload] of boolean;
    replay_on: boolean;
    replay_start: Count;
    replay_next: Count;

    -- receive half
    next_deliver: Seq;
    highest: Seq;
    valid: array [Slot] of boolean;
    claimed: array [Slot] of boolean;
    requested: array [Slot] of boolean;
    data: array [Slot] of SlotData;
    data_life: array [Slot] of Life;
    ask_high: boolean;
    ask_high_seq: Seq;
    go_back_pending: boolean;
    go_back_allowed: boolean;
    pend_count: PendCount;
    pend: array [PendIndex] of Pending;

    -- protocol layer view, kept over a reset of this end alone
    life: Life;
    delivered: Count;
    delivered_life: Life;
  end;

var
  node: array [EndId] of Endpoint;
  line: array [EndId] of Line;
  selective: boolean;
  clean: boolean;

  -- the reset of one end alone, or the first end of a skewed pair, that the
  -- integrator has not yet followed with a reset of both
  reset_state: ResetState;
  reset_end: EndId;
  peer_up: boolean;
  reset_end_up: boolean;

  -- round-trip hold-off of an end reset alone
  old_to_peer: 0..LINE_DEPTH + RX_PENDING;
  peer_heard: boolean;

-- sequence arithmetic

function wrap(x: 0..255): Seq;
begin
  return x % SEQ_MOD;
end;

function offset(a: Seq; b: Seq): Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_of(i: Count): Seq;
begin
  return wrap(START_SEQ + i);
end;

function slot_of(s: Seq): Slot;
begin
  return s % RX_FLITS;
end;

-- receive window state

function high_offset(e: EndId): Seq;
begin
  return offset(node[e].highest, node[e].next_deliver);
end;

function hole_at(e: EndId; k: Seq): boolean;
begin
  return k < high_offset(e) & !node[e].valid[slot_of(wrap(node[e].next_deliver + k))];
end;

function first_hole(e: EndId): Seq;
begin
  for k: 0..RX_FLITS - 1 do
    if hole_at(e, k) then
      return k;
    endif;
  endfor;
  return high_offset(e);
end;

function hole_open(e: EndId): boolean;
begin
  return first_hole(e) < high_offset(e);
end;

function flit_limit(e: EndId): Count;
begin
  if e = 0 then
    return FLIT_COUNT;
  endif;
  return REVERSE_FLITS;
end;

-- The end that receives no payload needs no overlap and no stray claims.
function pend_limit(e: EndId): PendCount;
begin
  if flit_limit(1 - e) = 0 then
    return 1;
  endif;
  return RX_PENDING;
end;

function stray_claims(e: EndId): boolean;
begin
  return STRAY_CLAIMS & flit_limit(1 - e) > 0;
end;

function rx_active(e: EndId): boolean;
begin
  return node[e].link != WAIT_INIT;
end;

-- The first end of a skewed reset of both holds off until the peer's pre-reset
-- flits have passed, which at message level is until the peer's reset.
function held_off(e: EndId): boolean;
begin
  return reset_state = SKEWED & reset_end = e;
end;

-- an end restarted alone whose old window no longer matches its delivery count
function restarted_alone(e: EndId): boolean;
begin
  return reset_state != SETTLED & reset_end = e & (reset_state = SKEWED | peer_up);
end;

-- After a reset of the end that came up first, the two ends can come up from
-- different starts, so flits outside the ranges of one start are handled as
-- the specification says instead of being errors.
function one_start(): boolean;
begin
  return !(reset_state = LONE & !peer_up & reset_end_up);
end;

-- The peer's flits are dropped by the reset end's hold-off until the peer has
-- decided the first flit that the reset end sent after its reset.
function stale_to_reset_end(e: EndId): boolean;
begin
  return ROUND_TRIP_HOLD_OFF & reset_state = LONE & reset_end != e & !peer_heard;
end;

function cause_allowed(e: EndId): boolean;
begin
  return reset_state = LONE | (reset_state = SKEWED & reset_end != e);
end;

procedure note_new_holes(e: EndId);
begin
  if !selective & node[e].go_back_allowed then
    node[e].go_back_pending := true;
    node[e].go_back_allowed := false;
  endif;
end;

procedure overflow(e: EndId);
begin
  node[e].highest := wrap(node[e].next_deliver + RX_FLITS);
  if node[e].go_back_allowed then
    node[e].go_back_pending := true;
    node[e].go_back_allowed := false;
  endif;
end;

-- header for the next flit out of end e

procedure build_header(e: EndId; var f: Flit);
var
  found: boolean;
  k: Seq;
begin
  f.ack := wrap(node[e].next_deliver + first_hole(e) + SEQ_MOD - 1);
  f.req_kind := REQ_NONE;
  undefine f.req_seq;

  if node[e].go_back_pending then
    f.req_kind := REQ_GO_BACK;
    f.req_seq := wrap(node[e].next_deliver + first_hole(e));
    node[e].go_back_pending := false;
    return;
  endif;

  if selective then
    found := false;
    k := 0;
    while !found & k < RX_FLITS do
      if hole_at(e, k) & !node[e].requested[slot_of(wrap(node[e].next_deliver + k))] then
        found := true;
      else
        k := k + 1;
      endif;
    endwhile;
    if found then
      f.req_kind := REQ_SELECTIVE;
      f.req_seq := wrap(node[e].next_deliver + k);
      node[e].requested[slot_of(f.req_seq)] := true;
      return;
    endif;
  endif;

  if node[e].ask_high then
    f.req_kind := REQ_SELECTIVE;
    f.req_seq := node[e].ask_high_seq;
    node[e].ask_high := false;
    undefine node[e].ask_high_seq;
  endif;
end;

-- acknowledgement and requests from the peer

procedure take_ack(e: EndId; ack: Seq);
var
  released: Seq;
  p: EndId;
begin
  p := 1 - e;
  released := offset(wrap(ack + 1), seq_of(node[e].oldest));
  if released > node[e].next_unsent - node[e].oldest then
    if one_start() then
      error "ack outside the sent window";
    endif;
    return;
  endif;

  for i: Payload do
    if i >= node[e].oldest & i < node[e].oldest + released then
      assert restarted_alone(p) | !one_start()
        | (node[p].delivered > i & node[p].delivered_life = node[e].life)
        | (node[p].valid[slot_of(seq_of(i))] & node[p].data[slot_of(seq_of(i))] = i
           & node[p].data_life[slot_of(seq_of(i))] = node[e].life)
        "flit released before the peer accepted it";
      node[e].queued[i] := false;
    endif;
  endfor;
  node[e].oldest := node[e].oldest + released;

  if node[e].replay_on & node[e].replay_next < node[e].oldest then
    node[e].replay_next := node[e].oldest;
  endif;
  if node[e].replay_on & node[e].replay_next = node[e].next_unsent then
    node[e].replay_on := false;
    undefine node[e].replay_start;
    undefine node[e].replay_next;
  endif;
end;

procedure take_request(e: EndId; kind: ReqKind; r: Seq);
var
  d: Seq;
begin
  d := offset(r, seq_of(node[e].oldest));
  if d >= node[e].next_unsent - node[e].oldest then
    return;
  endif;

  if kind = REQ_SELECTIVE then
    node[e].queued[node[e].oldest + d] := true;
  elsif !(node[e].replay_on & node[e].replay_start = node[e].oldest + d) then
    for i: Payload do
      node[e].queued[i] := false;
    endfor;
    node[e].replay_on := true;
    node[e].replay_start := node[e].oldest + d;
    node[e].replay_next := node[e].oldest + d;
  endif;
end;

-- resets

procedure reset_endpoint(e: EndId);
begin
  node[e].link := WAIT_INIT;
  node[e].init_sent := false;
  node[e].oldest := 0;
  node[e].next_unsent := 0;
  for i: Payload do
    node[e].queued[i] := false;
  endfor;
  node[e].replay_on := false;
  undefine node[e].replay_start;
  undefine node[e].replay_next;

  node[e].next_deliver := START_SEQ;
  node[e].highest := START_SEQ;
  for j: Slot do
    node[e].valid[j] := false;
    node[e].claimed[j] := false;
    node[e].requested[j] := false;
    undefine node[e].data[j];
    undefine node[e].data_life[j];
  endfor;
  node[e].ask_high := false;
  undefine node[e].ask_high_seq;
  node[e].go_back_pending := false;
  node[e].go_back_allowed := true;
  node[e].pend_count := 0;
  undefine node[e].pend;
end;

-- Flits in the line toward end e when it is reset are dropped by its hold-off,
-- and so are those it is still receiving when it holds off for a skewed pair.
procedure hold_off_line(e: EndId);
begin
  for i: LineIndex do
    if i < line[1 - e].count then
      undefine line[1 - e].entry[i];
      line[1 - e].entry[i].bad := false;
      line[1 - e].entry[i].kind := OLD;
    endif;
  endfor;
  for i: PendIndex do
    if i < node[e].pend_count then
      assert !node[e].pend[i].written "held-off end wrote a flit";
      undefine node[e].pend[i].flit;
      node[e].pend[i].flit.bad := false;
      node[e].pend[i].flit.kind := OLD;
    endif;
  endfor;
end;

procedure start_lives();
begin
  for e: EndId do
    node[e].life := 0;
    node[e].delivered := 0;
    node[e].delivered_life := 0;
  endfor;
  reset_state := SETTLED;
  undefine reset_end;
  undefine peer_up;
  undefine reset_end_up;
  undefine old_to_peer;
  undefine peer_heard;
end;

-- Either cause raises the sticky retrain request, and the integrator then
-- resets both ends, which the model does at once.
procedure retrain(e: EndId; peer_restart: boolean);
begin
  if peer_restart then
    assert cause_allowed(e) "PEER_RESTART without a reset of one end";
  else
    assert cause_allowed(e) "NO_INIT without a reset of one end";
  endif;
  for x: EndId do
    reset_endpoint(x);
    hold_off_line(x);
  endfor;
  start_lives();
end;

-- decision for a flit whose CRC verdict is known

procedure decide_payload(e: EndId; s: Seq; written: boolean; w: Slot);
var
  k: Seq;
  h: Seq;
begin
  k := offset(s, node[e].next_deliver);
  h := high_offset(e);

  if written then
    assert k < RX_FLITS & slot_of(s) = w "written flit left the window";
    assert node[e].claimed[w] & !node[e].valid[w] "written slot lost its claim";
    node[e].claimed[w] := false;
    node[e].valid[w] := true;
    node[e].requested[w] := false;
    if k >= h then
      if k > h then
        note_new_holes(e);
      endif;
      node[e].highest := wrap(s + 1);
    endif;
  elsif k >= SEQ_MOD - TX_FLITS then
    -- behind the window, a duplicate
  elsif k < RX_FLITS then
    if k >= h then
      node[e].highest := wrap(s + 1);
      note_new_holes(e);
    endif;
  elsif k < RX_FLITS + TX_FLITS | !one_start() then
    overflow(e);
  else
    error "payload sequence outside the reachable range";
  endif;
end;

procedure decide_nop(e: EndId; s: Seq);
var
  k: Seq;
begin
  k := offset(s, node[e].next_deliver);
  if k <= RX_FLITS then
    if k > high_offset(e) then
      node[e].highest := s;
      note_new_holes(e);
    endif;
  elsif k <= RX_FLITS + TX_FLITS | (!one_start() & k < SEQ_MOD - TX_FLITS) then
    overflow(e);
  elsif one_start() then
    error "NOP sequence behind the window";
  endif;
end;

procedure decide_bad(e: EndId);
var
  h: Seq;
begin
  if hole_open(e) then
    return;
  endif;
  h := node[e].highest;
  if selective then
    if high_offset(e) < RX_FLITS & !node[e].requested[slot_of(h)] then
      node[e].requested[slot_of(h)] := true;
      node[e].ask_high := true;
      node[e].ask_high_seq := h;
    endif;
  elsif node[e].go_back_allowed then
    node[e].go_back_pending := true;
    node[e].go_back_allowed := false;
  endif;
end;

procedure decide(e: EndId; p: Pending);
var
  f: Flit;
begin
  f := p.flit;

  if f.bad then
    if p.written then
      assert node[e].claimed[p.slot] "bad flit lost its claim";
      node[e].claimed[p.slot] := false;
      if !node[e].valid[p.slot] then
        undefine node[e].data[p.slot];
        undefine node[e].data_life[p.slot];
      endif;
    endif;
    -- requests to a peer that sends no payload would all be dropped
    if rx_active(e) & flit_limit(1 - e) > 0 then
      decide_bad(e);
    endif;
    return;
  endif;

  if f.kind = OLD then
    if rx_active(e) then
      error "flit from before the reset reached an active receiver";
    endif;
    return;
  endif;

  -- still in the hold-off, which lasts past the first INIT sent
  if !node[e].init_sent | held_off(e) then
    return;
  endif;

  if !rx_active(e) then
    if f.kind = INIT then
      if f.init_seen then
        node[e].link := RUNNING;
      else
        node[e].link := INIT_SEEN;
      endif;
    else
      retrain(e, false);
    endif;
    return;
  endif;

  switch f.kind
  case INIT:
    if node[e].link = RUNNING & !f.init_seen then
      retrain(e, true);
    elsif node[e].link = INIT_SEEN & f.init_seen then
      node[e].link := RUNNING;
    endif;
  case PAYLOAD, NOP:
    node[e].link := RUNNING;
    if f.kind = PAYLOAD then
      decide_payload(e, f.seq, p.written, p.slot);
    else
      decide_nop(e, f.seq);
    endif;
    take_ack(e, f.ack);
    if f.req_kind != REQ_NONE then
      take_request(e, f.req_kind, f.req_seq);
    endif;
  endswitch;
end;

function in_flight(e: EndId; kind: FlitKind): 0..LINE_DEPTH + RX_PENDING;
var
  n: 0..LINE_DEPTH + RX_PENDING;
begin
  n := 0;
  for i: LineIndex do
    if i < line[e].count & !line[e].entry[i].bad then
      if line[e].entry[i].kind = kind then
        n := n + 1;
      endif;
    endif;
  endfor;
  for i: PendIndex do
    if i < node[1 - e].pend_count & !node[1 - e].pend[i].flit.bad then
      if node[1 - e].pend[i].flit.kind = kind then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

procedure push_flit(e: EndId; f: Flit);
begin
  line[e].entry[line[e].count] := f;
  if stale_to_reset_end(e) then
    undefine line[e].entry[line[e].count];
    line[e].entry[line[e].count].bad := false;
    line[e].entry[line[e].count].kind := OLD;
  endif;
  line[e].count := line[e].count + 1;
end;

-- reset of both ends with old flits still in the lines

ruleset old_a: 0..OLD_FLITS; old_b: 0..OLD_FLITS; init_a: 0..OLD_INIT_KINDS; init_b: 0..OLD_INIT_KINDS; mode: 0..1 do
  startstate "reset"
    var
      f: Flit;
    begin
      -- REPLAY_MODES: 0 go-back-N only, 1 selective only, 2 both
      selective := REPLAY_MODES = 1 | (REPLAY_MODES = 2 & mode = 1);
      clean := false;
      for e: EndId do
        reset_endpoint(e);
        line[e].count := 0;
        undefine line[e].entry;
      endfor;
      start_lives();

      undefine f;
      f.bad := false;
      for e: EndId do
        for i: LineIndex do
          if (e = 0 & i < old_a) | (e = 1 & i < old_b) then
            f.kind := OLD;
            if i = 0 & e = 0 & init_a != 0 then
              f.kind := INIT;
              f.init_seen := init_a = 2;
            elsif i = 0 & e = 1 & init_b != 0 then
              f.kind := INIT;
              f.init_seen := init_b = 2;
            endif;
            push_flit(e, f);
            undefine f.init_seen;
          endif;
        endfor;
      endfor;
    end;
end;

-- transmit

ruleset e: EndId do
  rule "send INIT"
    node[e].link != RUNNING & line[e].count < LINE_DEPTH
    & in_flight(e, INIT) < NOP_IN_FLIGHT
  ==>
  var
    f: Flit;
  begin
    undefine f;
    f.bad := false;
    f.kind := INIT;
    f.init_seen := node[e].link = INIT_SEEN;
    push_flit(e, f);
    node[e].init_sent := true;
  end;

  rule "send selective replay"
    node[e].link = RUNNING & line[e].count < LINE_DEPTH
    & exists i: Payload do node[e].queued[i] endexists
  ==>
  var
    f: Flit;
    done: boolean;
  begin
    undefine f;
    f.bad := false;
    f.kind := PAYLOAD;
    done := false;
    for i: Payload do
      if !done & node[e].queued[i] then
        f.seq := seq_of(i);
        f.data := i;
        f.life := node[e].life;
        node[e].queued[i] := false;
        done := true;
      endif;
    endfor;
    build_header(e, f);
    push_flit(e, f);
  end;

  rule "send go-back replay"
    node[e].link = RUNNING & line[e].count < LINE_DEPTH
    & !(exists i: Payload do node[e].queued[i] endexists)
    & node[e].replay_on
  ==>
  var
    f: Flit;
  begin
    undefine f;
    f.bad := false;
    f.kind := PAYLOAD;
    f.seq := seq_of(node[e].replay_next);
    f.data := node[e].replay_next;
    f.life := node[e].life;
    node[e].replay_next := node[e].replay_next + 1;
    if node[e].replay_next = node[e].next_unsent then
      node[e].replay_on := false;
      undefine node[e].replay_start;
      undefine node[e].replay_next;
    endif;
    build_header(e, f);
    push_flit(e, f);
  end;

  ruleset choice: SendChoice do
    rule "send new flit or NOP"
      node[e].link = RUNNING & line[e].count < LINE_DEPTH
      & !(exists i: Payload do node[e].queued[i] endexists)
      & !node[e].replay_on
      & ((choice = SEND_NOP & in_flight(e, NOP) < NOP_IN_FLIGHT)
         | (choice = SEND_NEW & node[e].next_unsent < flit_limit(e)
            & node[e].next_unsent - node[e].oldest < TX_FLITS))
    ==>
    var
      f: Flit;
    begin
      undefine f;
      f.bad := false;
      f.seq := seq_of(node[e].next_unsent);
      if choice = SEND_NEW then
        f.kind := PAYLOAD;
        f.data := node[e].next_unsent;
        f.life := node[e].life;
        node[e].next_unsent := node[e].next_unsent + 1;
      else
        f.kind := NOP;
      endif;
      build_header(e, f);
      push_flit(e, f);
    end;
  end;

  -- timers

  rule "replay timer expires"
    node[e].link = RUNNING & node[e].oldest < node[e].next_unsent
  ==>
  begin
    for i: Payload do
      node[e].queued[i] := false;
    endfor;
    node[e].replay_on := true;
    node[e].replay_start := node[e].oldest;
    node[e].replay_next := node[e].oldest;
  end;

  rule "request timer expires"
    rx_active(e) & flit_limit(1 - e) > 0 & (hole_open(e) | !node[e].go_back_allowed)
  ==>
  begin
    node[e].go_back_allowed := true;
    if selective then
      for k: 0..RX_FLITS - 1 do
        if hole_at(e, k) then
          node[e].requested[slot_of(wrap(node[e].next_deliver + k))] := false;
        endif;
      endfor;
    elsif hole_open(e) then
      node[e].go_back_pending := true;
      node[e].go_back_allowed := false;
    endif;
  end;

  -- receive, beat 0 of the flit at the head of the peer line

  ruleset j: SlotChoice do
    rule "receive beat 0"
      line[1 - e].count > 0 & node[e].pend_count < pend_limit(e)
      & (j = RX_FLITS
         | (line[1 - e].entry[0].bad & rx_active(e) & stray_claims(e)
            & !node[e].valid[j] & !node[e].claimed[j]))
    ==>
    var
      f: Flit;
      p: Pending;
      k: Seq;
    begin
      f := line[1 - e].entry[0];
      for i: LineIndex do
        if i + 1 < line[1 - e].count then
          line[1 - e].entry[i] := line[1 - e].entry[i + 1];
        endif;
      endfor;
      line[1 - e].count := line[1 - e].count - 1;
      undefine line[1 - e].entry[line[1 - e].count];

      undefine p;
      p.flit := f;
      p.written := false;
      if j < RX_FLITS then
        -- a corrupt header can point at any free slot in the window
        p.written := true;
        p.slot := j;
      elsif !f.bad & f.kind = PAYLOAD & rx_active(e) then
        k := offset(f.seq, node[e].next_deliver);
        if k < RX_FLITS & !node[e].valid[slot_of(f.seq)] & !node[e].claimed[slot_of(f.seq)] then
          p.written := true;
          p.slot := slot_of(f.seq);
        endif;
      endif;
      if p.written then
        assert !node[e].valid[p.slot] & !node[e].claimed[p.slot] "write into a valid or claimed slot";
        node[e].claimed[p.slot] := true;
        if f.bad then
          node[e].data[p.slot] := CORRUPT_DATA;
          undefine node[e].data_life[p.slot];
        else
          node[e].data[p.slot] := f.data;
          node[e].data_life[p.slot] := f.life;
        endif;
      endif;

      node[e].pend[node[e].pend_count] := p;
      node[e].pend_count := node[e].pend_count + 1;
    end;
  end;

  rule "receive decision"
    node[e].pend_count > 0
  ==>
  var
    p: Pending;
  begin
    p := node[e].pend[0];
    for i: PendIndex do
      if i + 1 < node[e].pend_count then
        node[e].pend[i] := node[e].pend[i + 1];
      endif;
    endfor;
    node[e].pend_count := node[e].pend_count - 1;
    undefine node[e].pend[node[e].pend_count];

    -- good or bad, the flit is now known to the peer of the reset end
    if stale_to_reset_end(e) then
      if old_to_peer > 0 then
        old_to_peer := old_to_peer - 1;
      else
        peer_heard := true;
        undefine old_to_peer;
      endif;
    endif;

    decide(e, p);
  end;

  rule "deliver"
    node[e].valid[slot_of(node[e].next_deliver)]
  ==>
  var
    w: Slot;
  begin
    w := slot_of(node[e].next_deliver);
    assert node[e].delivered < flit_limit(1 - e) & node[e].data[w] = node[e].delivered
      "protocol layer got a flit out of order or twice";
    assert node[e].data_life[w] = node[e].delivered_life | node[e].delivered = 0
      "protocol layer got flits from two lives of the peer";
    node[e].delivered := node[e].delivered + 1;
    node[e].delivered_life := node[e].data_life[w];
    node[e].valid[w] := false;
    node[e].requested[w] := false;
    undefine node[e].data[w];
    undefine node[e].data_life[w];
    node[e].next_deliver := wrap(node[e].next_deliver + 1);
  end;

  -- resets after the start

  -- Resetting the end that came up first while its peer is not yet up gives a
  -- counterexample under a one-way hold-off, so it has its own switch.
  rule "reset of one end alone"
    LONE_RESETS & reset_state = SETTLED
    & (LONE_RESET_OF_FIRST_UP | node[e].link != RUNNING | node[1 - e].link = RUNNING)
  ==>
  begin
    reset_state := LONE;
    reset_end := e;
    peer_up := node[1 - e].link = RUNNING;
    reset_end_up := node[e].link = RUNNING;
    if ROUND_TRIP_HOLD_OFF then
      old_to_peer := line[e].count + node[1 - e].pend_count;
      peer_heard := false;
    endif;
    reset_endpoint(e);
    hold_off_line(e);
    if flit_limit(e) > 0 then
      node[e].life := 1 - node[e].life;
    endif;
  end;

  rule "first end of a skewed reset of both"
    SKEWED_RESETS & reset_state = SETTLED
  ==>
  begin
    reset_state := SKEWED;
    reset_end := e;
    reset_endpoint(e);
    hold_off_line(e);
  end;

  rule "second end of a skewed reset of both"
    reset_state = SKEWED & reset_end != e
  ==>
  begin
    reset_endpoint(e);
    hold_off_line(0);
    hold_off_line(1);
    start_lives();
  end;

  -- line errors

  ruleset i: LineIndex do
    rule "flit turns bad on the line"
      !clean & i < line[e].count & !line[e].entry[i].bad
    ==>
    begin
      undefine line[e].entry[i];
      line[e].entry[i].bad := true;
    end;
  end;

  ruleset i: PendIndex do
    rule "flit turns bad after beat 0"
      !clean & i < node[e].pend_count & !node[e].pend[i].flit.bad
    ==>
    begin
      undefine node[e].pend[i].flit;
      node[e].pend[i].flit.bad := true;
      if node[e].pend[i].written then
        node[e].data[node[e].pend[i].slot] := CORRUPT_DATA;
        undefine node[e].data_life[node[e].pend[i].slot];
      endif;
    end;
  end;
end;

rule "lines stay clean from now on"
  CHECK_PROGRESS & !clean
==>
begin
  clean := true;
end;

-- checks

invariant "window never past RX_FLITS"
  forall e: EndId do
    high_offset(e) <= RX_FLITS
  endforall;

invariant "valid slots lie inside the window"
  forall e: EndId do
    forall k: 0..RX_FLITS - 1 do
      node[e].valid[slot_of(wrap(node[e].next_deliver + k))] -> k < high_offset(e)
    endforall
  endforall;

invariant "requested only for holes and the highest"
  forall e: EndId do
    forall k: 0..RX_FLITS - 1 do
      node[e].requested[slot_of(wrap(node[e].next_deliver + k))]
        -> (hole_at(e, k) | k = high_offset(e))
    endforall
  endforall;

invariant "receive pointer follows delivery"
  forall e: EndId do
    restarted_alone(e) | node[e].next_deliver = seq_of(node[e].delivered)
  endforall;

invariant "an end reset alone stays down"
  reset_state = LONE & peer_up -> node[reset_end].link = WAIT_INIT;

liveness "every reset of one end alone detected"
  !CHECK_DETECTION | !(reset_state = LONE & peer_up);

liveness "every flit delivered and released"
  !CHECK_PROGRESS | forall e: EndId do
    node[1 - e].delivered = flit_limit(e) & node[e].oldest = flit_limit(e)
    & node[1 - e].delivered_life = node[e].life
  endforall;
