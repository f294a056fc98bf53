const
  DEPTH: 4;
  SEQ_MOD: 8;
  CREDITS: 4;
  FLITS: 9;
  FAULTS: 3;
  TIMEOUT: 4;
  REPEAT_LIMIT: 3;
  MAX_RETURN: 2;

type
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..DEPTH-1;
  index_t: 0..FLITS;
  data_t: 0..FLITS-1;
  credit_t: 0..CREDITS;
  window_t: 0..DEPTH;
  timer_t: 0..TIMEOUT;
  fault_t: 0..FAULTS;

  stage_t: record
    valid: boolean;
    seq: seq_t;
    data: data_t;
    broken: boolean;
    stomp: boolean;
  end;

  ack_t: record
    valid: boolean;
    damaged: boolean;
    nak: boolean;
    seq: seq_t;
  end;

  ack_fault_t: enum { ACK_KEEP, ACK_LOSE, ACK_DAMAGE };

var
  -- egress registers
  credit_q: credit_t;
  window_q: window_t;
  next_seq_q: seq_t;
  oldest_seq_q: seq_t;
  issue_s4_q: boolean;
  fbuf_s5_q: stage_t;
  replay_s4_q: stage_t;
  replay_s5_q: stage_t;
  replay_active_q: boolean;
  replay_seq_q: seq_t;
  timer_q: timer_t;
  repeat_seq_q: seq_t;
  repeat_count_q: 0..REPEAT_LIMIT+1;
  fatal_q: boolean;
  link_q: stage_t;
  ram: array [slot_t] of data_t;
  ram_broken: array [slot_t] of boolean;

  -- buffer side
  fbuf_total: index_t;
  fbuf_s4_data: data_t;

  -- receiver and acknowledge path
  expected_seq: seq_t;
  accepted: index_t;
  pending_return: credit_t;
  nak_pending: boolean;
  ack_due: boolean;
  ack_q: ack_t;

  -- checks
  faults: fault_t;
  copy_broken: boolean;
  stomped: index_t;
  link_started: boolean;
  last_link_seq: seq_t;

function distance(low: seq_t; high: seq_t): 0..SEQ_MOD-1;
begin
  return (high + SEQ_MOD - low) % SEQ_MOD;
end;

function sent_count(): 0..SEQ_MOD-1;
begin
  return distance(oldest_seq_q, next_seq_q);
end;

function in_pipe(): 0..4;
var
  count: 0..4;
begin
  count := 0;
  if issue_s4_q then count := count + 1; end;
  if fbuf_s5_q.valid then count := count + 1; end;
  if replay_s4_q.valid then count := count + 1; end;
  if replay_s5_q.valid then count := count + 1; end;
  return count;
end;

procedure clear_stage(var stage: stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

startstate
begin
  credit_q := CREDITS;
  window_q := 0;
  next_seq_q := 0;
  oldest_seq_q := 0;
  issue_s4_q := false;
  clear_stage(fbuf_s5_q);
  clear_stage(replay_s4_q);
  clear_stage(replay_s5_q);
  replay_active_q := false;
  undefine replay_seq_q;
  timer_q := 0;
  undefine repeat_seq_q;
  repeat_count_q := 0;
  fatal_q := false;
  clear_stage(link_q);
  undefine ram;
  for slot: slot_t do
    ram_broken[slot] := false;
  end;
  fbuf_total := 0;
  undefine fbuf_s4_data;
  expected_seq := 0;
  accepted := 0;
  pending_return := 0;
  nak_pending := false;
  ack_due := false;
  undefine ack_q;
  ack_q.valid := false;
  faults := 0;
  copy_broken := false;
  stomped := 0;
  link_started := false;
  undefine last_link_seq;
end;

-- one clock edge; the rulesets pick the inputs of the cycle
ruleset want_issue: boolean; returned: 0..MAX_RETURN; damage_flit: boolean;
        ack_fault: ack_fault_t; break_copy: boolean do
rule "clock"
  (returned <= pending_return)
  & (!damage_flit | (link_q.valid & !link_q.broken))
  & (ack_fault = ACK_KEEP | ack_q.valid)
  & faults + (damage_flit ? 1 : 0) + (ack_fault = ACK_KEEP ? 0 : 1) <= FAULTS
  & (!break_copy | (!copy_broken & replay_s4_q.valid))
==>
var
  -- egress, combinational
  read_ok: boolean;
  fbuf_issue: boolean;
  replay_read: boolean;
  ack_good: boolean;
  ack_distance: 0..SEQ_MOD-1;
  ack_advance: boolean;
  nak_accept: boolean;
  new_oldest: seq_t;
  timer_run: boolean;
  timeout: boolean;
  start: boolean;
  start_seq: seq_t;
  repeat_count_d: 0..REPEAT_LIMIT+1;
  fatal_d: boolean;
  replay_seq_d: seq_t;
  s5: stage_t;
  -- receiver
  rx: stage_t;
  ahead: 0..SEQ_MOD-1;
  send_nak: boolean;
  ack_d: ack_t;
begin
  -- acknowledge faults on the way in
  if ack_fault = ACK_LOSE then
    undefine ack_q;
    ack_q.valid := false;
    faults := faults + 1;
  elsif ack_fault = ACK_DAMAGE then
    ack_q.damaged := true;
    undefine ack_q.nak;
    undefine ack_q.seq;
    faults := faults + 1;
  end;

  -- read permission and issue
  read_ok := credit_q > 0 & window_q < DEPTH & !replay_active_q & !fatal_q;
  fbuf_issue := want_issue & read_ok & fbuf_total < FLITS;
  replay_read := replay_active_q & !fatal_q & credit_q > 0 & !issue_s4_q & !fbuf_s5_q.valid
                 & replay_seq_q != next_seq_q;

  -- acknowledge decode
  ack_good := ack_q.valid;
  if ack_good then
    ack_good := !ack_q.damaged;
  end;
  ack_advance := false;
  nak_accept := false;
  new_oldest := oldest_seq_q;
  if ack_good then
    ack_distance := distance(oldest_seq_q, ack_q.seq);
    if ack_q.nak then
      assert ack_distance <= sent_count() "NAK outside the window";
      nak_accept := true;
      new_oldest := ack_q.seq;
    else
      assert ack_distance < sent_count()
        | ack_q.seq = (oldest_seq_q + SEQ_MOD - 1) % SEQ_MOD "ACK outside the window";
      if ack_distance < sent_count() then
        ack_advance := true;
        new_oldest := (ack_q.seq + 1) % SEQ_MOD;
      end;
    end;
  end;

  -- replay timer and replay start
  timer_run := sent_count() > 0 & !replay_active_q & !fatal_q;
  timeout := timer_run & timer_q = TIMEOUT & !ack_advance & !nak_accept;
  start := false;
  if nak_accept then
    start := ack_q.seq != next_seq_q;
    start_seq := ack_q.seq;
  elsif timeout then
    start := true;
    start_seq := oldest_seq_q;
  end;

  repeat_count_d := repeat_count_q;
  fatal_d := fatal_q;
  if ack_advance then
    repeat_count_d := 0;
  elsif start then
    if repeat_count_q > 0 & repeat_seq_q = start_seq then
      repeat_count_d := repeat_count_q + 1;
    else
      repeat_count_d := 1;
    end;
    if repeat_count_d > REPEAT_LIMIT then
      fatal_d := true;
    end;
  end;

  -- replay pointer
  undefine replay_seq_d;
  if replay_active_q then
    replay_seq_d := replay_seq_q;
  end;
  if start then
    replay_seq_d := start_seq;
  elsif replay_active_q
        & distance(oldest_seq_q, new_oldest) > distance(oldest_seq_q, replay_seq_q) then
    replay_seq_d := new_oldest;
  elsif replay_read then
    replay_seq_d := (replay_seq_q + 1) % SEQ_MOD;
  end;

  -- one source in s5, one RAM port
  assert !(replay_s5_q.valid & fbuf_s5_q.valid) "two flits in s5";
  assert !(replay_read & fbuf_s5_q.valid) "replay RAM read and write in one cycle";
  assert !(replay_read & fbuf_issue) "two reads issued";
  clear_stage(s5);
  if replay_s5_q.valid then
    s5 := replay_s5_q;
    -- an uncorrectable copy leaves as a stomped flit with a good crc and no data
    if replay_s5_q.broken then
      s5.broken := false;
      s5.stomp := true;
      undefine s5.data;
    end;
  elsif fbuf_s5_q.valid then
    s5 := fbuf_s5_q;
    s5.seq := next_seq_q;
  end;

  -- receiver sees the link register
  rx := link_q;
  if damage_flit then
    rx.broken := true;
    faults := faults + 1;
  end;
  send_nak := false;
  if rx.valid then
    if rx.broken then
      pending_return := pending_return + 1;
      send_nak := !nak_pending;
    else
      ahead := distance(expected_seq, rx.seq);
      if ahead = 0 then
        if rx.stomp then
          stomped := stomped + 1;
        else
          assert rx.data = accepted "data out of order";
        end;
        accepted := accepted + 1;
        expected_seq := (expected_seq + 1) % SEQ_MOD;
        pending_return := pending_return + 1;
        nak_pending := false;
        ack_due := true;
      elsif ahead < DEPTH then
        pending_return := pending_return + 1;
        send_nak := !nak_pending;
      else
        pending_return := pending_return + 1;
        ack_due := true;
      end;
    end;
  end;
  pending_return := pending_return - returned;
  undefine ack_d;
  ack_d.valid := false;
  if send_nak then
    ack_d.valid := true;
    ack_d.damaged := false;
    ack_d.nak := true;
    ack_d.seq := expected_seq;
    nak_pending := true;
  elsif ack_due then
    ack_d.valid := true;
    ack_d.damaged := false;
    ack_d.nak := false;
    ack_d.seq := (expected_seq + SEQ_MOD - 1) % SEQ_MOD;
    ack_due := false;
  end;

  -- order rule of the link
  if s5.valid then
    if link_started then
      assert distance(s5.seq, (last_link_seq + 1) % SEQ_MOD) <= DEPTH
        | (distance((last_link_seq + 1) % SEQ_MOD, s5.seq)
             <= distance((last_link_seq + 1) % SEQ_MOD, oldest_seq_q)
           & distance((last_link_seq + 1) % SEQ_MOD, oldest_seq_q) <= DEPTH)
        "sequence skips an unacknowledged flit";
    end;
    if !s5.stomp then
      assert s5.data % SEQ_MOD = s5.seq "flit carries another flit's data";
    end;
    link_started := true;
    last_link_seq := s5.seq;
  end;

  -- register updates
  if fbuf_s5_q.valid then
    ram[next_seq_q % DEPTH] := fbuf_s5_q.data;
    ram_broken[next_seq_q % DEPTH] := false;
    next_seq_q := (next_seq_q + 1) % SEQ_MOD;
  end;
  link_q := s5;

  clear_stage(replay_s5_q);
  if replay_s4_q.valid then
    replay_s5_q := replay_s4_q;
    if break_copy then
      copy_broken := true;
      replay_s5_q.broken := true;
      ram_broken[replay_s4_q.seq % DEPTH] := true;
    end;
  end;
  clear_stage(replay_s4_q);
  if replay_read then
    replay_s4_q.valid := true;
    replay_s4_q.seq := replay_seq_q;
    replay_s4_q.data := ram[replay_seq_q % DEPTH];
    replay_s4_q.broken := ram_broken[replay_seq_q % DEPTH];
    replay_s4_q.stomp := false;
  end;

  clear_stage(fbuf_s5_q);
  if issue_s4_q then
    fbuf_s5_q.valid := true;
    fbuf_s5_q.data := fbuf_s4_data;
    fbuf_s5_q.broken := false;
    fbuf_s5_q.stomp := false;
  end;
  undefine fbuf_s4_data;
  issue_s4_q := fbuf_issue;
  if fbuf_issue then
    fbuf_s4_data := fbuf_total;
    fbuf_total := fbuf_total + 1;
  end;

  if fbuf_issue | replay_read then
    credit_q := credit_q - 1;
  end;
  credit_q := credit_q + returned;
  window_q := window_q + (fbuf_issue ? 1 : 0) - distance(oldest_seq_q, new_oldest);
  oldest_seq_q := new_oldest;

  if !timer_run | ack_advance | nak_accept | start then
    timer_q := 0;
  else
    timer_q := timer_q + 1;
  end;

  if start & !fatal_d then
    repeat_seq_q := start_seq;
  end;
  repeat_count_q := repeat_count_d;
  fatal_q := fatal_d;
  if fatal_d then
    replay_active_q := false;
    undefine replay_seq_q;
  else
    replay_active_q := start | (replay_active_q & replay_seq_d != next_seq_q);
    if replay_active_q then
      replay_seq_q := replay_seq_d;
    else
      undefine replay_seq_q;
    end;
  end;

  ack_q := ack_d;
end;
end;

-- properties

invariant "credits conserved"
  credit_q + in_pipe() + (link_q.valid ? 1 : 0) + pending_return = CREDITS;

invariant "window holds sent and issued flits"
  window_q = sent_count() + (issue_s4_q ? 1 : 0) + (fbuf_s5_q.valid ? 1 : 0);

invariant "window bound"
  window_q <= DEPTH;

invariant "replay pointer inside the window"
  !replay_active_q | distance(oldest_seq_q, replay_seq_q) <= sent_count();

invariant "link never declared broken"
  !fatal_q;

invariant "stomped only in place of a broken copy"
  stomped <= (copy_broken ? 1 : 0);

liveness "every flit delivered and acknowledged"
  accepted = FLITS & fbuf_total = FLITS & oldest_seq_q = next_seq_q & window_q = 0;
