localparam int SlowCreditDelay = 400;
// the timer expires, the replay starts the cycle after and its first flit leaves 6 cycles later
localparam longint TimeoutSlack = 10;
localparam int LongReplayTimeout = 256;
// bits 3 and 40 of one 64-bit word, a double-bit error in the stored copy
localparam int BrokenCopyBits[2] = '{3, 40};
localparam int BrokenCopies = 2;

// link layer tests run under a load that keeps the link at full rate
bit feeding;

task automatic test_ack();
  logic [31:0] value;
  reg_write(RegIrqEnable, word(1 << IRQ_LINK));
  rx.ack_damage_percent = 30;
  rx.ack_drop_percent   = 10;
  for (int i = 0; i < 60; i++) begin
    xbar.send(random_range(0, 3), random_range(1, max_length(16)));
    if (i == 30) rx.nak_request = 1'b1;
  end
  wait_crossbar_idle();
  wait_drain();
  rx.ack_damage_percent = 0;
  rx.ack_drop_percent   = 0;
  wait_cycles(rx.ack_delay + 16);
  if (sb.expected_count[CntAckDamaged] == 0) ctx.error("no damaged acknowledge was sent");
  if (irq !== 1'b1) ctx.error("irq not raised by a damaged acknowledge");
  reg_read(RegErrlogEntry, value);
  if (value[3:0] != ERR_ACK_DAMAGED && value[3:0] != ERR_NAK)
    ctx.error($sformatf("error log type %0d after a damaged acknowledge", value[3:0]));
  check_counters();
endtask

task automatic feeder(int flows);
  int next_flow = 0;
  while (feeding) begin
    while (xbar.pending.size() < 16) begin
      xbar.send(1 + next_flow % (NUM_FLOWS - 1), random_range(1, max_length(3)));
      next_flow = (next_flow + 1) % flows;
    end
    @(posedge clk);
  end
endtask

task automatic start_load();
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  xbar.gap_percent = 0;
  feeding = 1'b1;
  fork
    feeder(8);
  join_none
  wait_cycles(300);
endtask

task automatic stop_load();
  feeding = 1'b0;
  wait_crossbar_idle();
  wait_drain();
  wait_link_settled();
endtask

task automatic wait_recovered();
  longint start = ctx.cycle;
  while (sb.recovery_event != "" && ctx.cycle < start + RecoveryWait) @(posedge clk);
  if (sb.recovery_event != "") begin
    ctx.error($sformatf("no full rate %0d cycles after the %s", RecoveryWait, sb.recovery_event));
    sb.recovery_event = "";
  end
endtask

task automatic wait_first_replay();
  longint start = ctx.cycle;
  while (!rx.tx_replay_seen && ctx.cycle < start + RecoveryWait) @(posedge clk);
  if (!rx.tx_replay_seen) ctx.error("no replayed flit on the link");
endtask

task automatic test_replay_nak();
  logic [31:0] value;
  rx.replay_counts_exact = 1'b1;
  start_load();
  for (int i = 0; i < 4; i++) begin
    rx.corrupt_hits = 0;
    rx.corrupt(rx.tx_new + 8 + longint'(i), 1, "nak");
    wait_corrupt_hits(1);
    wait_recovered();
    wait_cycles(50);
  end
  stop_load();
  reg_read(RegErrlogEntry, value);
  if (value[3:0] != ERR_NAK) ctx.error($sformatf("error log type %0d after a NAK", value[3:0]));
  check_counters();
endtask

task automatic ack_outage(bit damage, int length);
  if (damage) rx.ack_damage_all = 1'b1;
  else rx.ack_block = 1'b1;
  wait_cycles(length);
  rx.ack_damage_all = 1'b0;
  rx.ack_block = 1'b0;
  sb.mark_event(damage ? "damaged_ack" : "lost_ack");
  wait_recovered();
  wait_cycles(50);
endtask

task automatic test_replay_ack_outage(bit damage);
  int lengths[$] = '{1, 20, 60, 120};
  rx.replay_counts_exact = 1'b1;
  // the timer must outlast the longest outage, so that the repeated ACK alone recovers
  reg_write(RegReplayTimeout, LongReplayTimeout);
  start_load();
  foreach (lengths[i]) ack_outage(damage, lengths[i]);
  stop_load();
  check_counters();
endtask

// the last ACK of a transfer is lost and the replay timer resends the unacknowledged flits
task automatic test_replay_timeout();
  int timeouts[$] = '{REPLAY_TIMEOUT_RESET, 100};
  seq_t oldest[$];
  longint base;
  longint waited;
  rx.replay_counts_exact = 1'b1;
  rx.ack_repeat = 1'b0;
  foreach (timeouts[i]) begin
    if (timeouts[i] != REPLAY_TIMEOUT_RESET) reg_write(RegReplayTimeout, word(timeouts[i]));
    for (int k = 0; k < 6; k++) xbar.send(1 + k % 3, random_range(1, max_length(4)));
    wait_crossbar_idle();
    while (sb.expect_outstanding > 0 || sb.link_open) @(posedge clk);
    rx.ack_block   = 1'b1;
    rx.tx_replay_seen = 1'b0;
    wait_cycles(2);
    oldest.push_back(seq_t'(rx.acked));
    // the timer runs from the last accepted acknowledge or the oldest unacknowledged flit
    base = rx.tx_send_cycle[rx.acked-rx.tx_copy_base];
    if (rx.last_ack_taken > base) base = rx.last_ack_taken;
    while (!rx.tx_replay_seen && ctx.cycle < base + longint'(2 * timeouts[i])) @(posedge clk);
    rx.ack_block = 1'b0;
    if (!rx.tx_replay_seen) begin
      ctx.error($sformatf("no replay %0d cycles after the last acknowledge", 2 * timeouts[i]));
      continue;
    end
    waited = rx.tx_first_replay_cycle - base;
    $display("MEASURE replay_timeout %0d setting %0d", waited, timeouts[i]);
    if (waited < longint'(timeouts[i]) || waited > longint'(timeouts[i]) + TimeoutSlack)
      ctx.error($sformatf(
                "replay %0d cycles after the last acknowledge, timeout %0d", waited, timeouts[i]));
    expect_replay(1'b1);
    sb.mark_event("timeout");
    start_load();
    wait_recovered();
    stop_load();
  end
  foreach (oldest[i]) check_log_entry(ERR_REPLAY_TIMEOUT, 0, int'(oldest[i]));
  reg_write(RegReplayTimeout, REPLAY_TIMEOUT_RESET);
  check_counters();
endtask

// a long credit loop leaves the port without spare credits, so holding returns stops it at once
function automatic void slow_credits();
  rx.credit_delay = SlowCreditDelay;
endfunction

function automatic void fast_credits();
  rx.credit_delay = 1;
  foreach (rx.credit_due[k]) if (rx.credit_due[k] > ctx.cycle + 1) rx.credit_due[k] = ctx.cycle + 1;
endfunction

task automatic wait_corrupt_hits(int count);
  longint start = ctx.cycle;
  while (rx.corrupt_hits < count && ctx.cycle < start + RecoveryWait) @(posedge clk);
  if (rx.corrupt_hits < count) ctx.error("a flit chosen for corruption never came");
endtask

// the NAK of a replayed flit arrives while that replay waits for credits
task automatic test_replay_nak_during();
  rx.replay_counts_exact = 1'b1;
  start_load();
  for (int i = 0; i < 3; i++) begin
    slow_credits();
    wait_cycles(SlowCreditDelay);
    rx.corrupt_hits = 0;
    rx.corrupt(rx.tx_new + 4, 1, "");
    rx.corrupt(rx.tx_new + 5 + longint'(i), 2, "");
    wait_corrupt_hits(2);
    rx.hold = 1'b1;
    wait_cycles(AckLoopCycles + rx.ack_delay + 20);
    rx.hold = 1'b0;
    fast_credits();
    sb.mark_event("nak_during_replay");
    wait_recovered();
    wait_cycles(50);
  end
  stop_load();
  check_counters();
endtask

// acknowledges come late, so the window is full when the NAK arrives
task automatic test_replay_window_full();
  longint target;
  longint sent_before;
  longint replayed_before;
  int normal_delay = rx.ack_delay;
  rx.replay_counts_exact = 1'b1;
  // late ACKs must not start the timer
  reg_write(RegReplayTimeout, LongReplayTimeout);
  rx.ack_delay = 3 * AckLoopCycles;
  start_load();
  for (int i = 0; i < 2; i++) begin
    wait_cycles(2 * rx.ack_delay);
    target = rx.tx_new + 2;
    rx.tx_replay_seen = 1'b0;
    replayed_before = rx.tx_replayed;
    rx.corrupt(target, 1, "");
    wait_first_replay();
    rx.ack_delay = normal_delay;
    sent_before  = rx.tx_new;
    sb.mark_event("window_full");
    while (rx.tx_new == sent_before &&
           ctx.cycle < rx.tx_first_replay_cycle + RecoveryWait) @(posedge clk);
    $display("MEASURE replay_window %0d replayed of %0d sent", rx.tx_replayed - replayed_before,
             sent_before - target);
    if (rx.tx_replayed - replayed_before != sent_before - target)
      ctx.error($sformatf(
                "%0d flits replayed from seq %0d, %0d were sent",
                rx.tx_replayed - replayed_before,
                seq_t'(target),
                sent_before - target
                ));
    wait_recovered();
    rx.ack_delay = 3 * AckLoopCycles;
  end
  stop_load();
  check_counters();
endtask

// credits run out during a replay for longer than the replay timeout, which must stay stopped
// Two bits of one word of a stored copy are flipped after the flit has left, and the flit is
// damaged on the wire, so that its NAK replays the broken copy. The receiver takes the stomped
// tail in place of the copy and drops the packet's head-less rest. Nothing is logged for it.
task automatic test_replay_broken_copy();
  logic [31:0] value;
  longint target;
  reg_write(RegIrqEnable, word(1 << IRQ_ECC_UNCORRECTABLE));
  rx.replay_counts_exact = 1'b1;
  sb.model.set_replay_faults(1'b1);
  start_load();
  for (int i = 0; i < BrokenCopies; i++) begin
    target = rx.tx_new + 8 + longint'(3 * i);
    rx.corrupt_hits = 0;
    rx.broken_copy_index = target;
    rx.corrupt(target, 1, "nak");
    while (rx.tx_new <= target) @(posedge clk);
    flip_replay_bit(target, BrokenCopyBits[0]);
    flip_replay_bit(target, BrokenCopyBits[1]);
    wait_corrupt_hits(1);
    wait_recovered();
    wait_cycles(50);
    rx.broken_copy_index = -1;
  end
  stop_load();
  if (rx.broken_copies_seen != BrokenCopies)
    ctx.error($sformatf("%0d copies sent as stomped tails, expected %0d", rx.broken_copies_seen,
                        BrokenCopies));
  check_counters();
  check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");
  for (int i = 0; i < ERRLOG_DEPTH; i++) begin
    reg_read(RegErrlogEntry, value);
    if (value == 0) break;
    if (err_type_e'(value[3:0]) != ERR_NAK)
      ctx.error($sformatf("error log type %0d after broken replay copies", value[3:0]));
    reg_write(RegErrlogPop, 0);
  end
endtask

task automatic test_replay_credits();
  rx.replay_counts_exact = 1'b1;
  start_load();
  for (int i = 0; i < 2; i++) begin
    slow_credits();
    wait_cycles(SlowCreditDelay);
    rx.tx_replay_seen = 1'b0;
    rx.corrupt(rx.tx_new + 4, 1, "");
    wait_first_replay();
    wait_cycles(i);
    rx.hold = 1'b1;
    wait_cycles(REPLAY_TIMEOUT_RESET + 100);
    rx.hold = 1'b0;
    fast_credits();
    sb.mark_event("credits");
    wait_recovered();
    wait_cycles(50);
  end
  stop_load();
  check_counters();
endtask

// every copy of one flit is damaged until the repeat limit ends the link
task automatic test_nak_limit();
  int limit = 2;
  int timeout = 100;
  longint target;
  longint last_flit;
  logic [31:0] value;
  reg_write(RegNakLimit, word(limit));
  reg_write(RegReplayTimeout, word(timeout));
  reg_write(RegIrqEnable, word(1 << IRQ_FATAL));
  for (int i = 0; i < 4; i++) xbar.send(1 + i % 3, random_range(1, max_length(4)));
  wait_drain();
  target = rx.tx_new + 6;
  for (int copy = 1; copy <= limit + 4; copy++) rx.corrupt(target, copy, "");
  // one NAK replay and limit - 1 timer replays start, the refused expiry still counts
  sb.expected_count[CntReplay] += longint'(limit);
  sb.expected_count[CntReplayTimeout] += longint'(limit);
  for (int i = 0; i < 24; i++) xbar.send(1 + i % 3, random_range(1, max_length(4)));
  wait_corrupt_hits(1);

  // silent once the copies run out, however long the traffic waits
  last_flit = ctx.cycle;
  while (ctx.cycle < last_flit + longint'(4 * timeout)) begin
    @(posedge clk);
    if (link_valid) last_flit = ctx.cycle;
  end
  if (target >= rx.tx_copy_base && target < rx.tx_copy_base + longint'(rx.tx_copy.size())) begin
    int copies = rx.tx_copies_seen[target-rx.tx_copy_base];
    $display("MEASURE nak_limit copies %0d limit %0d", copies, limit);
    if (copies != limit + 1)
      ctx.error($sformatf("flit sent %0d times before the link ended, NAK_LIMIT %0d", copies, limit
                ));
  end
  if (sb.expect_outstanding == 0) ctx.error("every packet was delivered through a broken link");
  reg_read(RegStatus, value);
  if (!value[1]) ctx.error($sformatf("STATUS %08h without FATAL_LINK", value));
  check_irq_bit(IRQ_FATAL, "FATAL");
  find_log_entry(ERR_NAK_LIMIT, 0, int'(seq_t'(target)));
  check_counters();

  // a reset brings the link back, what the crossbar still holds is dropped
  xbar.flush();
  reset_port(2);
  wait_port_ready();
  reg_check(RegStatus, 0, "STATUS");
  for (int i = 0; i < 12; i++) xbar.send(1 + i % 3, random_range(1, max_length(6)));
  wait_drain();
  wait_link_settled();
  check_counters();
endtask

// each event under a load that keeps the link at full rate
task automatic test_recovery();
  int cut_length = max_length(16);
  reg_write(RegScrubInterval, 0);
  reg_write(RegStallLimit, StallLimitTest);
  rx.replay_counts_exact = 1'b1;
  start_load();

  rx.corrupt_hits = 0;
  rx.corrupt(rx.tx_new + 8, 1, "nak");
  wait_corrupt_hits(1);
  wait_recovered();
  wait_cycles(50);
  ack_outage(1'b0, 60);
  ack_outage(1'b1, 60);

  // the buffer is filled behind a held link so that the fault lands in a stored flit
  feeding = 1'b0;
  wait_crossbar_idle();
  ecc_double_hit(1, (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8, 6, "ecc_double");
  feeding = 1'b1;
  fork
    feeder(8);
  join_none
  wait_recovered();
  wait_cycles(50);

  // the source of a cut-through packet stops, the load resumes behind it
  sb.fault_event = "stall_timeout";
  stall_source(1, cut_length, cut_length / 4, 0);
  sb.fault_event = "";
  wait_recovered();
  stop_load();
  check_counters();
endtask

// The ACK of the last flit is held until the replay timer expires. The timer counts from the
// cycle after the last accepted acknowledge a, so it holds T in cycle a + T + 1.
task automatic test_ack_timer();
  int offsets[$] = '{-1, 0, 1};
  int timeout = REPLAY_TIMEOUT_RESET;
  int length = 3;
  longint first;
  longint base;
  longint timeouts_before;
  longint value;
  rx.replay_counts_exact = 1'b1;
  rx.ack_repeat = 1'b0;
  foreach (offsets[i]) begin
    rx.ack_block = 1'b1;
    first = rx.tx_new;
    xbar.send(1 + i, length);
    wait_flits_sent(first + longint'(length));
    wait_cycles(4);

    // every flit but the last acknowledged, which restarts the timer
    base = ctx.cycle + 2;
    rx.place_ack(base, 1'b0, rx.tx_new - 2);
    read_counter(CntReplayTimeout, timeouts_before);
    rx.place_ack(base + longint'(timeout) + 1 + longint'(offsets[i]), 1'b0, rx.tx_new - 1);
    wait_until(base + longint'(timeout) + MeetSettle);
    if (rx.last_ack_taken != base + longint'(timeout) + 1 + longint'(offsets[i]))
      ctx.error($sformatf("last ACK taken in cycle %0d", rx.last_ack_taken));
    wait_drain();
    read_counter(CntReplayTimeout, value);
    $display("MEASURE ack_timer offset %0d timer replays %0d", offsets[i], value - timeouts_before);
    if (value - timeouts_before != longint'(offsets[i] > 0))
      ctx.error($sformatf("ACK %0d cycles after the expiry: %0d timer replays, expected %0d",
                          offsets[i], value - timeouts_before, offsets[i] > 0));
    if (offsets[i] > 0) begin
      expect_replay(1'b1);
      find_log_entry(ERR_REPLAY_TIMEOUT, 0, int'(seq_t'(first + longint'(length) - 1)));
    end
    rx.ack_block = 1'b0;
  end
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  check_counters();
endtask

// A replay from o waits for credits when a NAK of n arrives, which acknowledges every flit and
// ends the replay. Only replayed flits already read may still leave.
task automatic test_nak_next_replay();
  int length = (MAX_PKT_LEN < 8) ? MAX_PKT_LEN : 8;
  longint first;
  longint replayed_before;
  longint burst;
  seq_t first_nak;
  rx.replay_counts_exact = 1'b1;
  rx.ack_repeat = 1'b0;
  // the timer would start a replay of its own while every ACK is held
  reg_write(RegReplayTimeout, 0);
  for (int round = 0; round < 2; round++) begin
    rx.ack_block = 1'b1;
    rx.hold = 1'b1;
    first = rx.tx_new;
    burst = longint'(LINK_CREDITS);
    for (int k = 0; k < LINK_CREDITS / length; k++) xbar.send(1 + k % 3, length);
    wait_flits_sent(first + burst);
    wait_cycles(8);

    // replay from o with no credit left
    rx.place_ack(ctx.cycle + 2, 1'b1, first + longint'(round));
    if (round == 0) first_nak = seq_t'(first);
    sb.expected_count[CntReplay]++;
    wait_cycles(12);
    replayed_before = rx.tx_replayed;
    rx.place_ack(ctx.cycle + 2, 1'b1, rx.tx_new);
    wait_cycles(12);
    if (rx.acked != rx.tx_new) ctx.error($sformatf("%0d flits left unacknowledged",
                                                   rx.tx_new - rx.acked));

    rx.hold = 1'b0;
    rx.ack_block = 1'b0;
    for (int k = 0; k < 4; k++) xbar.send(1 + k % 3, random_range(1, length));
    wait_crossbar_idle();
    wait_drain();
    wait_link_settled();
    $display("MEASURE nak_next_replay %0d replayed flits after the NAK of n",
             rx.tx_replayed - replayed_before);
    if (rx.tx_replayed - replayed_before > 3)
      ctx.error($sformatf("%0d flits replayed after the NAK of n",
                          rx.tx_replayed - replayed_before));
  end
  find_log_entry(ERR_NAK, 0, int'(first_nak));
  reg_write(RegReplayTimeout, REPLAY_TIMEOUT_RESET);
  check_counters();
endtask
