-- Receive decision pipeline of the link, one clock cycle per rule

const
  SEQ_MOD: 16;
  TX_FLITS: 2;
  RX_FLITS: 2;
  FLIT_BEATS: 2;
  ROWS: (FLIT_BEATS + 1) / 2;
  FLIGHT: 4;
  CORRUPT: SEQ_MOD;

type
  Seq: 0..SEQ_MOD - 1;
  Slot: 0..RX_FLITS - 1;
  BeatIndex: 0..FLIT_BEATS - 1;
  BeatCount: 0..FLIT_BEATS;
  Row: 0..ROWS - 1;
  Tag: 0..SEQ_MOD;
  FlitId: 0..FLIGHT - 1;

  FlitKind: enum { PAYLOAD, NOP };
  InputKind: enum { GAP, FIRST, NEXT };

  -- beat held in the stage 1 register
  LineBeat: record
    present: boolean;
    first: boolean;
    good: boolean;
    kind: FlitKind;
    seq: Seq;
  end;

  -- flit being framed, and its result on the way to the order unit
  FlitState: record
    present: boolean;
    id: FlitId;
    kind: FlitKind;
    seq: Seq;
    good: boolean;
    written: boolean;
    slot: Slot;
    count: BeatCount;
  end;

  -- beat write at stage 2
  RowWrite: record
    present: boolean;
    id: FlitId;
    slot: Slot;
    beat: BeatIndex;
    tag: Tag;
  end;

  Reader: record
    busy: boolean;
    slot: Slot;
    seq: Seq;
    row: Row;
  end;

var
  stage1: LineBeat;
  framing: FlitState;
  stage2: RowWrite;
  verdict: FlitState;
  result: FlitState;

  next_deliver: Seq;
  highest: Seq;
  valid: array [Slot] of boolean;
  claimed: array [Slot] of boolean;
  owner: array [Slot] of FlitId;
  rows: array [Slot] of array [BeatIndex] of Tag;
  reader: Reader;

  -- lowest possible next unsent number of the peer, from headers seen
  sent_floor: Seq;

function offset(a: Seq; b: Seq): Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function wrap(x: 0..255): Seq;
begin
  return x % SEQ_MOD;
end;

function slot_of(s: Seq): Slot;
begin
  return s % RX_FLITS;
end;

function id_in_use(i: FlitId): boolean;
begin
  return (framing.present & framing.id = i)
    | (verdict.present & verdict.id = i)
    | (result.present & result.id = i)
    | (stage2.present & stage2.id = i)
    | exists w: Slot do claimed[w] & owner[w] = i endexists;
end;

-- Good headers are those a correct peer can send, by the sequence range rule.
-- A corrupt header only matters through the slot it claims, so it either
-- names a payload flit inside the window or a NOP at D.
function header_possible(kind: FlitKind; s: Seq; good: boolean): boolean;
var
  k: Seq;
  floor: Seq;
begin
  k := offset(s, next_deliver);
  floor := offset(sent_floor, next_deliver);
  if !good then
    return (kind = PAYLOAD & k < RX_FLITS) | (kind = NOP & k = 0);
  endif;
  if kind = PAYLOAD then
    if k >= SEQ_MOD - TX_FLITS then
      return floor + SEQ_MOD - k <= TX_FLITS;
    endif;
    return k < RX_FLITS + TX_FLITS & k + TX_FLITS >= floor;
  endif;
  return k <= RX_FLITS + TX_FLITS & k >= floor;
end;

function rotate(s: Seq; r: Seq): Seq;
begin
  return offset(s, r);
end;

-- Shift every sequence number down by a multiple of RX_FLITS so that D is
-- below RX_FLITS. Slot indices do not change, and the states fold by
-- SEQ_MOD / RX_FLITS.
procedure canonical();
var
  r: Seq;
begin
  r := next_deliver - next_deliver % RX_FLITS;
  next_deliver := rotate(next_deliver, r);
  highest := rotate(highest, r);
  sent_floor := rotate(sent_floor, r);
  if stage1.present & stage1.first then
    stage1.seq := rotate(stage1.seq, r);
  endif;
  if framing.present then
    framing.seq := rotate(framing.seq, r);
  endif;
  if verdict.present then
    verdict.seq := rotate(verdict.seq, r);
  endif;
  if result.present then
    result.seq := rotate(result.seq, r);
  endif;
  if reader.busy then
    reader.seq := rotate(reader.seq, r);
  endif;
  if stage2.present then
    if stage2.tag != CORRUPT then
      stage2.tag := rotate(stage2.tag, r);
    endif;
  endif;
  for j: Slot do
    for b: BeatIndex do
      if !isundefined(rows[j][b]) then
        if rows[j][b] != CORRUPT then
          rows[j][b] := rotate(rows[j][b], r);
        endif;
      endif;
    endfor;
  endfor;
end;

ruleset input: InputKind; kind: FlitKind; s: Seq; good: boolean do
  rule "clock"
    (input = FIRST | (kind = PAYLOAD & s = 0))
    & (input != GAP | good)
    & (input != FIRST | header_possible(kind, s, good))
  ==>
  var
    d: Seq;
    h: Seq;
    k: Seq;
    gate: boolean;
    new_id: FlitId;
    cut: FlitState;
    next_framing: FlitState;
    next_verdict: FlitState;
    next_result: FlitState;
    next_stage2: RowWrite;
    next_valid: array [Slot] of boolean;
    next_claimed: array [Slot] of boolean;
    next_highest: Seq;
    next_deliver_value: Seq;
    w: Slot;
  begin
    d := next_deliver;
    h := offset(highest, d);
    next_valid := valid;
    next_claimed := claimed;
    next_highest := highest;
    next_deliver_value := d;
    undefine cut;
    cut.present := false;

    -- order unit decision, from the registers at the start of the cycle
    if result.present then
      k := offset(result.seq, d);
      if !result.good then
        if result.written then
          assert claimed[result.slot] & owner[result.slot] = result.id "bad flit lost its claim";
          next_claimed[result.slot] := false;
        endif;
      elsif result.kind = PAYLOAD then
        if result.written then
          assert claimed[result.slot] & owner[result.slot] = result.id "written flit lost its claim";
          assert k < RX_FLITS & slot_of(result.seq) = result.slot "written flit left the window";
          for b: BeatIndex do
            assert !isundefined(rows[result.slot][b]) & rows[result.slot][b] = result.seq
              "decision on a slot that holds another flit";
          endfor;
          next_claimed[result.slot] := false;
          next_valid[result.slot] := true;
          if k >= h then
            next_highest := wrap(result.seq + 1);
          endif;
        elsif k >= SEQ_MOD - TX_FLITS then
          -- duplicate behind the window
        elsif k < RX_FLITS then
          if k >= h then
            next_highest := wrap(result.seq + 1);
          endif;
        elsif k < RX_FLITS + TX_FLITS then
          next_highest := wrap(d + RX_FLITS);
        else
          error "payload sequence outside the reachable range";
        endif;
      else
        if k <= RX_FLITS then
          if k > h then
            next_highest := result.seq;
          endif;
        elsif k <= RX_FLITS + TX_FLITS then
          next_highest := wrap(d + RX_FLITS);
        else
          error "NOP sequence behind the window";
        endif;
      endif;
    endif;

    -- write gate for beat 0 in stage 1
    gate := false;
    if stage1.present & stage1.first & stage1.kind = PAYLOAD then
      w := slot_of(stage1.seq);
      gate := offset(stage1.seq, d) < RX_FLITS & !valid[w] & !claimed[w];
    endif;

    -- delivery reads, row 0 in the cycle valid[D] is seen
    if reader.busy then
      for b: BeatIndex do
        if b / 2 = reader.row then
          assert !isundefined(rows[reader.slot][b]) & rows[reader.slot][b] = reader.seq
            "delivered flit is not the flit with its sequence number";
        endif;
      endfor;
      if reader.row = ROWS - 1 then
        for b: BeatIndex do
          undefine rows[reader.slot][b];
        endfor;
        undefine reader;
        reader.busy := false;
      else
        reader.row := reader.row + 1;
      endif;
    elsif valid[slot_of(d)] then
      w := slot_of(d);
      for b: BeatIndex do
        if b / 2 = 0 then
          assert !isundefined(rows[w][b]) & rows[w][b] = d
            "delivered flit is not the flit with its sequence number";
        endif;
      endfor;
      next_valid[w] := false;
      next_deliver_value := wrap(d + 1);
      if ROWS = 1 then
        for b: BeatIndex do
          undefine rows[w][b];
        endfor;
      else
        reader.busy := true;
        reader.slot := w;
        reader.seq := d;
        reader.row := 1;
      endif;
    endif;

    -- stage 2 row write, after the reads of this cycle
    if stage2.present then
      assert claimed[stage2.slot] & owner[stage2.slot] = stage2.id & !valid[stage2.slot]
        "write into a slot that is valid or claimed by another flit";
      rows[stage2.slot][stage2.beat] := stage2.tag;
    endif;

    -- framing of the beat in stage 1
    next_framing := framing;
    undefine next_stage2;
    next_stage2.present := false;
    undefine next_verdict;
    next_verdict.present := false;

    if stage1.present & stage1.first then
      if framing.present then
        -- cut by this SOF, result two cycles after the cutting beat
        cut := framing;
        cut.good := false;
      endif;
      new_id := 0;
      while id_in_use(new_id) & new_id < FLIGHT - 1 do
        new_id := new_id + 1;
      endwhile;
      assert !id_in_use(new_id) "more flits in flight than ids";
      undefine next_framing;
      next_framing.present := true;
      next_framing.id := new_id;
      next_framing.kind := stage1.kind;
      next_framing.seq := stage1.seq;
      next_framing.good := stage1.good;
      next_framing.written := gate;
      if gate then
        next_framing.slot := slot_of(stage1.seq);
        next_claimed[next_framing.slot] := true;
        owner[next_framing.slot] := new_id;
      endif;
      next_framing.count := 1;
    elsif stage1.present & framing.present then
      next_framing.count := framing.count + 1;
      next_framing.good := framing.good & stage1.good;
    endif;

    if stage1.present & next_framing.present & (stage1.first | framing.present) then
      if next_framing.written then
        next_stage2.present := true;
        next_stage2.id := next_framing.id;
        next_stage2.slot := next_framing.slot;
        next_stage2.beat := next_framing.count - 1;
        if stage1.good then
          next_stage2.tag := next_framing.seq;
        else
          next_stage2.tag := CORRUPT;
        endif;
      endif;
      if next_framing.count = FLIT_BEATS then
        next_verdict := next_framing;
        undefine next_framing;
        next_framing.present := false;
      endif;
    endif;

    if next_framing.present & !next_framing.written then
      undefine next_framing.slot;
    endif;

    -- verdict register, then the order unit
    next_result := verdict;
    if cut.present then
      assert !verdict.present "two results for the order unit in one cycle";
      next_result := cut;
    endif;
    if next_result.present & !next_result.written then
      undefine next_result.slot;
    endif;

    -- a released claim leaves nothing worth keeping in the slot
    for j: Slot do
      if !next_valid[j] & !next_claimed[j] & !(reader.busy & reader.slot = j) then
        for b: BeatIndex do
          undefine rows[j][b];
        endfor;
      endif;
      if !next_claimed[j] then
        undefine owner[j];
      endif;
    endfor;

    -- register updates
    framing := next_framing;
    verdict := next_verdict;
    result := next_result;
    stage2 := next_stage2;
    valid := next_valid;
    claimed := next_claimed;
    highest := next_highest;
    next_deliver := next_deliver_value;

    undefine stage1;
    stage1.present := input != GAP;
    if input != GAP then
      stage1.first := input = FIRST;
      stage1.good := good;
      if input = FIRST then
        stage1.kind := kind;
        stage1.seq := s;
        if good & kind = PAYLOAD & offset(wrap(s + 1), next_deliver) > offset(sent_floor, next_deliver)
           & offset(s, next_deliver) < SEQ_MOD - TX_FLITS then
          sent_floor := wrap(s + 1);
        elsif good & kind = NOP then
          sent_floor := s;
        endif;
      endif;
    endif;

    canonical();
  end;
end;

startstate "reset"
begin
  undefine stage1;
  stage1.present := false;
  undefine framing;
  framing.present := false;
  undefine stage2;
  stage2.present := false;
  undefine verdict;
  verdict.present := false;
  undefine result;
  result.present := false;
  next_deliver := 0;
  highest := 0;
  sent_floor := 0;
  for j: Slot do
    valid[j] := false;
    claimed[j] := false;
    undefine owner[j];
    undefine rows[j];
  endfor;
  undefine reader;
  reader.busy := false;
end;

invariant "window never past RX_FLITS"
  offset(highest, next_deliver) <= RX_FLITS;

invariant "valid slots lie inside the window"
  forall k: 0..RX_FLITS - 1 do
    valid[slot_of(wrap(next_deliver + k))] -> k < offset(highest, next_deliver)
  endforall;

invariant "a slot is never valid and claimed"
  forall j: Slot do
    !(valid[j] & claimed[j])
  endforall;
