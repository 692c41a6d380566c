const
  SEQ_SPACE: 8;
  PAYLOAD_SPACE: 16;
  REPLAY_DEPTH: 3;
  NAK_IDS: 4;
  FORWARD_DEPTH: 2;
  REVERSE_DEPTH: 2;

type
  seq_t: 0..SEQ_SPACE - 1;
  payload_t: 0..PAYLOAD_SPACE - 1;
  nak_id_t: 0..NAK_IDS - 1;
  outstanding_t: 0..REPLAY_DEPTH;

  -- payload is a ghost tag counting new flits, never read by the protocol
  data_flit_t: record
    seq: seq_t;
    payload: payload_t;
  end;

  slot0_t: record
    ack: seq_t;
    nak: boolean;
    nak_id: nak_id_t;
  end;

  forward_t: record
    count: 0..FORWARD_DEPTH;
    flit: array [0..FORWARD_DEPTH - 1] of data_flit_t;
  end;

  reverse_t: record
    count: 0..REVERSE_DEPTH;
    flit: array [0..REVERSE_DEPTH - 1] of slot0_t;
  end;

var
  -- die a link tx
  next_payload: payload_t;
  oldest: payload_t;
  replaying: boolean;
  replay_next: payload_t;
  acted_nak_id: nak_id_t;

  -- die b link rx
  expected: payload_t;
  nak_pending: boolean;
  nak_id: nak_id_t;

  forward: forward_t;
  reverse: reverse_t;

function outstanding(): outstanding_t;
begin
  return (next_payload + PAYLOAD_SPACE - oldest) % PAYLOAD_SPACE;
end;

function seq_of(payload: payload_t): seq_t;
begin
  return payload % SEQ_SPACE;
end;

-- channels

procedure forward_push(payload: payload_t);
begin
  forward.flit[forward.count].seq := seq_of(payload);
  forward.flit[forward.count].payload := payload;
  forward.count := forward.count + 1;
end;

procedure forward_pop();
begin
  for i: 0..FORWARD_DEPTH - 2 do
    forward.flit[i] := forward.flit[i + 1];
  end;
  undefine forward.flit[FORWARD_DEPTH - 1];
  forward.count := forward.count - 1;
end;

procedure reverse_pop();
begin
  for i: 0..REVERSE_DEPTH - 2 do
    reverse.flit[i] := reverse.flit[i + 1];
  end;
  undefine reverse.flit[REVERSE_DEPTH - 1];
  reverse.count := reverse.count - 1;
end;

procedure flush_channels();
begin
  undefine forward.flit;
  forward.count := 0;
  undefine reverse.flit;
  reverse.count := 0;
end;

-- sender

procedure start_replay();
begin
  replaying := true;
  replay_next := oldest;
end;

procedure stop_replay();
begin
  replaying := false;
  undefine replay_next;
end;

procedure apply_ack(ack: seq_t);
var
  released: 0..SEQ_SPACE - 1;
  replay_offset: payload_t;
begin
  released := (ack + 1 + SEQ_SPACE - seq_of(oldest)) % SEQ_SPACE;
  if released > outstanding() then
    error "ack releases a flit that was never sent";
  end;
  if released = 0 then
    return;
  end;

  if replaying then
    replay_offset := (replay_next + PAYLOAD_SPACE - oldest) % PAYLOAD_SPACE;
    cover "ack during replay" true;
  end;
  oldest := (oldest + released) % PAYLOAD_SPACE;

  -- the replay pointer skips entries released under it
  if replaying & replay_offset < released then
    cover "ack releases past the replay pointer" true;
    if oldest = next_payload then
      stop_replay();
    else
      replay_next := oldest;
    end;
  end;
end;

procedure apply_nak(id: nak_id_t);
begin
  if id = acted_nak_id then
    return;
  end;
  acted_nak_id := id;
  if outstanding() = 0 then
    cover "nak with nothing outstanding" true;
    return;
  end;
  if replaying then
    cover "nak mid-replay" true;
  end;
  start_replay();
end;

-- receiver

procedure raise_nak();
begin
  if !nak_pending then
    nak_pending := true;
    if nak_id = NAK_IDS - 1 then
      cover "nak id wraps" true;
    end;
    nak_id := (nak_id + 1) % NAK_IDS;
  end;
end;

procedure receive_good(flit: data_flit_t);
var
  distance: seq_t;
  true_offset: payload_t;
begin
  distance := (flit.seq + SEQ_SPACE - seq_of(expected)) % SEQ_SPACE;
  true_offset := (flit.payload + PAYLOAD_SPACE - expected) % PAYLOAD_SPACE;
  if distance = 0 then
    if true_offset != 0 then
      error "flit delivered out of order or twice";
    end;
    expected := (expected + 1) % PAYLOAD_SPACE;
    nak_pending := false;
  elsif distance < SEQ_SPACE / 2 then
    if true_offset >= PAYLOAD_SPACE / 2 then
      error "old flit taken for a gap";
    end;
    cover "gap" true;
    raise_nak();
  else
    if true_offset < PAYLOAD_SPACE / 2 then
      error "new flit dropped as a duplicate";
    end;
    cover "duplicate dropped" true;
  end;
end;

startstate "reset"
begin
  next_payload := 0;
  oldest := 0;
  replaying := false;
  undefine replay_next;
  acted_nak_id := 0;
  expected := 0;
  nak_pending := false;
  nak_id := 0;
  flush_channels();
end;

-- die a transmit

rule "send new flit"
  !replaying & outstanding() < REPLAY_DEPTH & forward.count < FORWARD_DEPTH
==>
begin
  if outstanding() = REPLAY_DEPTH - 1 & seq_of(next_payload) < seq_of(oldest) then
    cover "sequence wraps with the replay buffer full" true;
  end;
  forward_push(next_payload);
  next_payload := (next_payload + 1) % PAYLOAD_SPACE;
end;

rule "send replayed flit"
  replaying & forward.count < FORWARD_DEPTH
==>
begin
  forward_push(replay_next);
  replay_next := (replay_next + 1) % PAYLOAD_SPACE;
  if replay_next = next_payload then
    stop_replay();
  end;
end;

rule "replay timer expires"
  outstanding() > 0
==>
begin
  if replaying then
    cover "timer mid-replay" true;
  end;
  start_replay();
end;

rule "retrain"
  true
==>
begin
  if replaying then
    cover "retrain mid-replay" true;
  end;
  flush_channels();
  if outstanding() > 0 then
    start_replay();
  end;
end;

rule "die a receives slot 0"
  reverse.count > 0
==>
var
  slot0: slot0_t;
begin
  slot0 := reverse.flit[0];
  reverse_pop();
  apply_ack(slot0.ack);
  if slot0.nak then
    apply_nak(slot0.nak_id);
  end;
end;

rule "slot 0 to die a lost"
  reverse.count > 0
==>
begin
  if reverse.flit[0].ack != (seq_of(oldest) + SEQ_SPACE - 1) % SEQ_SPACE then
    cover "ack progress lost" true;
  end;
  if reverse.flit[0].nak then
    cover "nak lost" true;
  end;
  reverse_pop();
end;

-- die b receive

rule "die b receives good flit"
  forward.count > 0
==>
var
  flit: data_flit_t;
begin
  flit := forward.flit[0];
  forward_pop();
  receive_good(flit);
end;

rule "die b receives bad crc"
  forward.count > 0
==>
begin
  forward_pop();
  if nak_pending then
    cover "bad crc with nak outstanding" true;
  end;
  raise_nak();
end;

rule "flit to die b lost"
  forward.count > 0
==>
begin
  forward_pop();
end;

rule "die b sends slot 0"
  reverse.count < REVERSE_DEPTH
==>
begin
  reverse.flit[reverse.count].ack := (seq_of(expected) + SEQ_SPACE - 1) % SEQ_SPACE;
  reverse.flit[reverse.count].nak := nak_pending;
  if nak_pending then
    reverse.flit[reverse.count].nak_id := nak_id;
  else
    undefine reverse.flit[reverse.count].nak_id;
  end;
  reverse.count := reverse.count + 1;
end;

-- properties

invariant "replay buffer within its depth"
  outstanding() <= REPLAY_DEPTH;

invariant "receiver never ahead of the sender"
  (next_payload + PAYLOAD_SPACE - expected) % PAYLOAD_SPACE <= REPLAY_DEPTH
  & (expected + PAYLOAD_SPACE - oldest) % PAYLOAD_SPACE <= REPLAY_DEPTH;

liveness "delivery always possible"
  expected = 0;

liveness "replay buffer always empties"
  outstanding() = 0;
