const
  WINDOW: 2;
  SEQ_MOD: 4;
  CREDITS: 2;
  FLITS: 6;
  FAULTS: 3;
  REPEAT_LIMIT: 3;
  ACK_SLOTS: 2;
  -- set to false to let a lost flit take its credit with it
  CREDIT_ON_LOSS: true;

type
  seq_t: 0..SEQ_MOD-1;
  index_t: 0..FLITS;
  data_t: 0..FLITS-1;
  credit_t: 0..CREDITS;
  fault_t: 0..FAULTS;
  window_t: 0..WINDOW;
  slot_t: 0..WINDOW-1;

  flit_t: record
    bad: boolean;
    stomp: boolean;
    seq: seq_t;
    data: data_t;
  end;

  ack_t: record
    damaged: boolean;
    nak: boolean;
    seq: seq_t;
  end;

var
  -- sender
  send_next: seq_t;
  send_oldest: seq_t;
  send_total: index_t;
  send_credit: credit_t;
  send_buffer: array [slot_t] of data_t;
  replaying: boolean;
  replay_seq: seq_t;
  repeat_seq: seq_t;
  repeat_count: 0..REPEAT_LIMIT+1;
  fatal: boolean;
  stuck_copy: boolean;
  stuck_seq: seq_t;
  copy_broken: boolean;

  -- link
  flit_count: credit_t;
  flits: array [0..CREDITS-1] of flit_t;
  ack_count: 0..ACK_SLOTS;
  acks: array [0..ACK_SLOTS-1] of ack_t;
  returning: credit_t;
  faults: fault_t;

  -- receiver
  expected_seq: seq_t;
  accepted: index_t;
  stomped: index_t;
  held: credit_t;
  nak_pending: boolean;
  ack_due: boolean;

function distance(low: seq_t; high: seq_t): 0..SEQ_MOD-1;
begin
  return (high + SEQ_MOD - low) % SEQ_MOD;
end;

function outstanding(): window_t;
begin
  return distance(send_oldest, send_next);
end;

-- drop replay copies below a new oldest flit
procedure release_to(new_oldest: seq_t);
begin
  while send_oldest != new_oldest do
    undefine send_buffer[send_oldest % WINDOW];
    if stuck_copy then
      if stuck_seq = send_oldest then
        stuck_copy := false;
        undefine stuck_seq;
      end;
    end;
    send_oldest := (send_oldest + 1) % SEQ_MOD;
  end;
end;

procedure push_flit(seq: seq_t; data: data_t);
begin
  assert flit_count < CREDITS "flit without a credit";
  flits[flit_count].bad := false;
  flits[flit_count].stomp := false;
  flits[flit_count].seq := seq;
  flits[flit_count].data := data;
  flit_count := flit_count + 1;
end;

procedure remove_flit(position: 0..CREDITS-1);
begin
  for i: 0..CREDITS-2 do
    if i >= position then
      flits[i] := flits[i+1];
    end;
  end;
  undefine flits[CREDITS-1];
  flit_count := flit_count - 1;
end;

procedure push_ack(nak: boolean; seq: seq_t);
begin
  acks[ack_count].damaged := false;
  acks[ack_count].nak := nak;
  acks[ack_count].seq := seq;
  ack_count := ack_count + 1;
end;

procedure remove_ack(position: 0..ACK_SLOTS-1);
begin
  for i: 0..ACK_SLOTS-2 do
    if i >= position then
      acks[i] := acks[i+1];
    end;
  end;
  undefine acks[ACK_SLOTS-1];
  ack_count := ack_count - 1;
end;

-- a replay from the sequence number of the previous one, with no ACK between, is a repeat
procedure start_replay(first: seq_t);
begin
  if first != send_next then
    if repeat_count > 0 & repeat_seq = first then
      repeat_count := repeat_count + 1;
    else
      repeat_count := 1;
      repeat_seq := first;
    end;
    if repeat_count > REPEAT_LIMIT then
      fatal := true;
      replaying := false;
      undefine replay_seq;
    else
      replaying := true;
      replay_seq := first;
    end;
  else
    replaying := false;
    undefine replay_seq;
  end;
end;

startstate
begin
  send_next := 0;
  send_oldest := 0;
  send_total := 0;
  send_credit := CREDITS;
  undefine send_buffer;
  replaying := false;
  undefine replay_seq;
  undefine repeat_seq;
  repeat_count := 0;
  fatal := false;
  stuck_copy := false;
  undefine stuck_seq;
  copy_broken := false;
  flit_count := 0;
  undefine flits;
  ack_count := 0;
  undefine acks;
  returning := 0;
  faults := 0;
  expected_seq := 0;
  accepted := 0;
  stomped := 0;
  held := 0;
  nak_pending := false;
  ack_due := false;
end;

-- sender

rule "send new flit"
  !fatal & !replaying & send_total < FLITS & send_credit > 0 & outstanding() < WINDOW
==>
begin
  send_buffer[send_next % WINDOW] := send_total;
  push_flit(send_next, send_total);
  send_next := (send_next + 1) % SEQ_MOD;
  send_total := send_total + 1;
  send_credit := send_credit - 1;
end;

rule "resend flit"
  !fatal & replaying & send_credit > 0
==>
begin
  push_flit(replay_seq, send_buffer[replay_seq % WINDOW]);
  -- an uncorrectable copy leaves as a stomped flit with a good crc and no data
  if stuck_copy then
    if stuck_seq = replay_seq then
      flits[flit_count-1].stomp := true;
      undefine flits[flit_count-1].data;
    end;
  end;
  replay_seq := (replay_seq + 1) % SEQ_MOD;
  send_credit := send_credit - 1;
  if replay_seq = send_next then
    replaying := false;
    undefine replay_seq;
  end;
end;

-- the timer expires once nothing is in flight, as with a timeout longer than the round trip
rule "replay timeout"
  !fatal & !replaying & outstanding() > 0 & flit_count = 0 & ack_count = 0 & !ack_due
==>
begin
  start_replay(send_oldest);
end;

rule "take acknowledge"
  ack_count > 0
==>
var
  head: ack_t;
begin
  head := acks[0];
  remove_ack(0);
  if !head.damaged & !fatal then
    if head.nak then
      assert distance(send_oldest, head.seq) <= outstanding() "NAK outside the window";
      release_to(head.seq);
      start_replay(head.seq);
    else
      -- a repeated acknowledge of the last accepted flit is expected, anything older is not
      assert distance(send_oldest, head.seq) < outstanding()
        | head.seq = (send_oldest + SEQ_MOD - 1) % SEQ_MOD "ACK outside the window";
      if distance(send_oldest, head.seq) < outstanding() then
        if replaying then
          if distance(send_oldest, head.seq) >= distance(send_oldest, replay_seq) then
            replay_seq := (head.seq + 1) % SEQ_MOD;
            if replay_seq = send_next then
              replaying := false;
              undefine replay_seq;
            end;
          end;
        end;
        release_to((head.seq + 1) % SEQ_MOD);
        repeat_count := 0;
        undefine repeat_seq;
      end;
    end;
  end;
end;

rule "credit returns"
  returning > 0
==>
begin
  returning := returning - 1;
  send_credit := send_credit + 1;
end;

-- receiver

rule "receive flit"
  flit_count > 0 & ack_count < ACK_SLOTS
==>
var
  head: flit_t;
  ahead: 0..SEQ_MOD-1;
begin
  head := flits[0];
  remove_flit(0);
  if head.bad then
    returning := returning + 1;
    if !nak_pending then
      push_ack(true, expected_seq);
      nak_pending := true;
    end;
  else
    ahead := distance(expected_seq, head.seq);
    if ahead = 0 then
      if head.stomp then
        stomped := stomped + 1;
      else
        assert head.data = accepted "data out of order";
      end;
      accepted := accepted + 1;
      expected_seq := (expected_seq + 1) % SEQ_MOD;
      held := held + 1;
      nak_pending := false;
      ack_due := true;
    elsif ahead < WINDOW then
      returning := returning + 1;
      if !nak_pending then
        push_ack(true, expected_seq);
        nak_pending := true;
      end;
    else
      -- a copy of an accepted flit, acknowledged again in case the first ACK was lost
      returning := returning + 1;
      ack_due := true;
    end;
  end;
end;

rule "send ACK"
  ack_due & ack_count < ACK_SLOTS
==>
begin
  push_ack(false, (expected_seq + SEQ_MOD - 1) % SEQ_MOD);
  ack_due := false;
end;

rule "forward accepted flit"
  held > 0
==>
begin
  held := held - 1;
  returning := returning + 1;
end;

-- faults

ruleset position: 0..CREDITS-1 do
  rule "damage flit"
    faults < FAULTS & position < flit_count & !flits[position].bad
  ==>
  begin
    flits[position].bad := true;
    undefine flits[position].stomp;
    undefine flits[position].seq;
    undefine flits[position].data;
    faults := faults + 1;
  end;

  rule "lose flit"
    faults < FAULTS & position < flit_count
  ==>
  begin
    remove_flit(position);
    if CREDIT_ON_LOSS then
      returning := returning + 1;
    end;
    faults := faults + 1;
  end;
end;

-- a timeout shorter than the round trip
rule "early replay timeout"
  faults < FAULTS & !fatal & !replaying & outstanding() > 0
==>
begin
  start_replay(send_oldest);
  faults := faults + 1;
end;

-- an uncorrectable error in a replay copy, so that every resend of it is stomped
ruleset seq: seq_t do
  rule "break replay copy"
    !copy_broken & distance(send_oldest, seq) < outstanding()
  ==>
  begin
    copy_broken := true;
    stuck_copy := true;
    stuck_seq := seq;
  end;
end;

ruleset position: 0..ACK_SLOTS-1 do
  rule "damage acknowledge"
    faults < FAULTS & position < ack_count & !acks[position].damaged
  ==>
  begin
    acks[position].damaged := true;
    undefine acks[position].nak;
    undefine acks[position].seq;
    faults := faults + 1;
  end;

  rule "lose acknowledge"
    faults < FAULTS & position < ack_count
  ==>
  begin
    remove_ack(position);
    faults := faults + 1;
  end;
end;

-- properties

invariant "credits conserved"
  send_credit + flit_count + held + returning = CREDITS;

invariant "window bound"
  outstanding() <= WINDOW;

invariant "receiver never ahead of the sender"
  accepted <= send_total;

invariant "link never declared broken"
  !fatal;

invariant "stomped only in place of a broken copy"
  stomped <= (copy_broken ? 1 : 0);

liveness "every flit delivered and acknowledged"
  accepted = FLITS & send_total = FLITS & send_oldest = send_next;
