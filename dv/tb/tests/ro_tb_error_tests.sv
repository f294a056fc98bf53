// watchdog limit of the fault tests, and how far from it the stomp flit may leave
localparam int StallLimitTest = 40;
localparam int StallSlack = 8;
localparam longint StallEarliest = longint'(StallLimitTest) - longint'(StallSlack);
localparam longint StallLatest = longint'(StallLimitTest) + longint'(StallSlack);
localparam int HeldWriteShortFlow = 0;
localparam int HeldWriteLongFlow = 1;
localparam int HeldWriteRounds = 8;
// credits come back in a random 30 % of the cycles, so the reads leave gaps for held writes
localparam int HeldWriteCreditHold = 70;
localparam int HeldWriteHeads = 8;
// a proof-size round is short and seldom gives a decisive arrival, so all of them run
localparam bit HeldTailSmall = BUF_FLITS <= 64;
localparam int HeldTailRounds = HeldTailSmall ? 200 : 16;
localparam int HeldTailDecisive = 4;
localparam int HeldTailLongest = HeldTailSmall ? MAX_PKT_LEN : 2;
localparam int HeldTailCreditHold = 80;
localparam int RoomRounds = 40;
localparam int RoomDecisive = 4;
localparam int DroppedRepairs = 4;
// credits return at below the link rate, so the first packet outgrows the room of the second head
localparam int DroppedCreditHold = 80;
// single-bit faults are placed while at least this many flits are stored
localparam longint FaultFillLevel = longint'(BUF_FLITS) / 4;

task automatic test_parity();
  tb_packet packet;
  tb_packet poisoned[$];
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
  for (int i = 0; i < 6; i++) begin
    int length = random_range(1, max_length(6));
    packet = xbar.new_packet(1 + i % 3, length);
    packet.bad_parity_flit = (i == 0) ? length - 1 : random_range(0, length - 1);
    poisoned.push_back(packet);
    xbar.queue_packet(packet);
    xbar.send(3 - i % 3, random_range(1, max_length(6)));
    wait_drain();
  end
  if (irq !== 1'b1) ctx.error("irq not raised by a parity error");
  foreach (poisoned[i])
    check_log_entry(ERR_PARITY, poisoned[i].flow, int'(poisoned[i].bad_parity_lane));
  reg_write(RegIrqStatus, word(1 << IRQ_INGRESS));
  wait_cycles(2);
  if (irq !== 1'b0) ctx.error("irq still high after IRQ_STATUS was cleared");
  check_counters();
endtask

task automatic test_headless();
  tb_packet packet;
  logic [31:0] value;

  // runs of head-less flits at an idle port
  for (int run = 0; run < 3; run++) begin
    packet = xbar.new_packet(0, random_range(1, 5));
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(1 + run % 2, random_range(1, max_length(4)));
    wait_drain();
  end
  for (int run = 0; run < 3; run++) check_log_entry(ERR_HEADLESS, -1, 0);
  check_counters();

  // the rest of a packet cut by a reset arrives head-less
  for (int round = 0; round < 3; round++) begin
    int cut = 1 + round % (MAX_PKT_LEN - 2);
    xbar.send(2, MAX_PKT_LEN);
    xbar.send(3, 2);
    while (!(xbar.current != null && xbar.current.flow == 2 &&
             xbar.position >= cut)) @(posedge clk);
    reset_port(2);
    wait_port_ready();
    wait_crossbar_idle();
    wait_drain();
    if (sb.expected_count[CntDiscardHeadless] == 0) ctx.error("no head-less flit after the reset");
    reg_read(RegStatus, value);
    if (value[12:8] != 5'(unsigned'(sb.headless_runs)))
      ctx.error($sformatf("error log holds %0d entries, expected %0d", value[12:8], sb.headless_runs
                ));
    check_log_entry(ERR_HEADLESS, -1, 0);
    check_counters();
  end
endtask

task automatic test_missing_tail();
  tb_packet packet;
  for (int i = 0; i < 4; i++) begin
    packet = xbar.new_packet(1 + i % 2, random_range(1, max_length(6) - 1));
    packet.has_tail = 1'b0;
    xbar.queue_packet(packet);
    xbar.send((i < 2) ? 3 : packet.flow, random_range(1, max_length(4)));
    wait_drain();
  end
  for (int i = 0; i < 4; i++) check_log_entry(ERR_MISSING_TAIL, 1 + i % 2, 0);
  check_counters();
endtask

// Behind a held link the buffer fills until heads are refused. A packet without a tail and a
// head behind it are then queued and the link is released after a random delay. Each head is
// taken once MAX_PKT_LEN entries are free and the reads then free one entry a cycle, so the
// room check of the head after the missing tail falls near its limit. The model counts the
// checks that the reads of one cycle either way would decide differently.
task automatic test_missing_tail_room();
  tb_packet packet;
  xbar.gap_percent = 0;
  for (int round = 0; round < RoomRounds && sb.model.decisive_room_checks() < RoomDecisive;
       round++) begin
    fill_buffer(1, 2, 1);
    packet = xbar.new_packet(3, random_range(1, MAX_PKT_LEN - 1));
    packet.has_tail = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(0, random_range(1, MAX_PKT_LEN));
    wait_cycles(random_range(0, 8));
    rx.hold = 1'b0;
    wait_drain();
  end
  $display("MEASURE missing_tail_room %0d room checks, %0d discards, %0d decisive",
           sb.model.room_checks_made(), sb.model.room_check_discards(),
           sb.model.decisive_room_checks());
  if (sb.model.decisive_room_checks() < RoomDecisive)
    ctx.error($sformatf("%0d decisive room checks, %0d wanted", sb.model.decisive_room_checks(),
                        RoomDecisive));
  check_counters();
endtask

// As in missing_tail_room, but the head after the missing tail has no tail of its own and a
// third head follows it. When the room check discards the second packet, the third head ends a
// dropped packet and must reach the scheduler without a stomp flit ahead of it.
task automatic test_missing_tail_dropped();
  tb_packet packet;
  xbar.gap_percent = 0;
  for (int round = 0; round < RoomRounds && sb.model.dropped_repair_heads() < DroppedRepairs;
       round++) begin
    fill_buffer(1, 2, 1);
    packet = xbar.new_packet(3, random_range(1, MAX_PKT_LEN - 1));
    packet.has_tail = 1'b0;
    xbar.queue_packet(packet);
    packet = xbar.new_packet(0, random_range(1, max_length(2)));
    packet.has_tail = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(1 + round % 2, random_range(1, MAX_PKT_LEN));
    wait_cycles(random_range(0, 8));
    drain_with_credit_gaps(DroppedCreditHold);
  end
  $display("MEASURE missing_tail_dropped %0d heads after a packet discarded for space, %0d discards",
           sb.model.dropped_repair_heads(), sb.model.room_check_discards());
  if (sb.model.dropped_repair_heads() < DroppedRepairs)
    ctx.error($sformatf("%0d heads after a packet discarded for space, %0d wanted",
                        sb.model.dropped_repair_heads(), DroppedRepairs));
  check_counters();
endtask

task automatic test_overlength();
  int limit = max_length(8) / 2 + 1;
  reg_write(RegMaxPktLen, word(limit));
  xbar.send(1, limit + 3);
  xbar.send(2, limit);
  xbar.send(1, limit - 1);
  xbar.send(3, limit + 1);
  xbar.send(2, 1);
  wait_drain();
  check_log_entry(ERR_OVERLENGTH, 1, 0);
  check_log_entry(ERR_OVERLENGTH, 3, 0);
  reg_write(RegMaxPktLen, 32'd1);
  xbar.send(1, 3);
  xbar.send(2, 1);
  wait_drain();
  check_log_entry(ERR_OVERLENGTH, 1, 0);
  reg_write(RegMaxPktLen, MAX_PKT_LEN);
  xbar.send(1, MAX_PKT_LEN);
  wait_drain();
  check_counters();
endtask

// the link is held until the crossbar has been refused for a while, so the buffer is full
task automatic fill_buffer(int first_flow, int flows, int min_length);
  int held = 0;
  int next_flow = 0;
  rx.hold = 1'b1;
  while (held < 20) begin
    if (xbar.pending.size() < 4) begin
      xbar.send(first_flow + next_flow, random_range(min_length, MAX_PKT_LEN));
      next_flow = (next_flow + 1) % flows;
    end
    @(posedge clk);
    held = (xbar_valid && !xbar_ready) ? held + 1 : 0;
  end
endtask

// the crossbar drains while credits are held back in a random share of the cycles
task automatic drain_with_credit_gaps(int hold_percent);
  while (!crossbar_idle()) begin
    rx.hold = chance(hold_percent);
    @(posedge clk);
  end
  rx.hold = 1'b0;
  wait_drain();
endtask

// with the link held, the short flow's 1-flit packets gather in one bank and the long flow's
// packets fill the other three, until the crossbar has been refused for a while
task automatic fill_banks_behind_held_link();
  int held = 0;
  rx.hold = 1'b1;
  xbar.send(HeldWriteLongFlow, LINK_CREDITS);
  while (sb.expect_outstanding != 0 || sb.link_open) @(posedge clk);

  while (held < 20) begin
    if (xbar.pending.size() < 2) begin
      xbar.send(HeldWriteShortFlow, 1);
      xbar.send(HeldWriteLongFlow, max_length(3));
    end
    @(posedge clk);
    held = (xbar_valid && !xbar_ready) ? held + 1 : 0;
  end
endtask

function automatic bit held_writes_seen();
  return sb.model.heads_behind_held_writes() >= HeldWriteHeads &&
      sb.model.flows_behind_held_writes() >= 2;
endfunction

// The stimulus counts on writes rotating over the banks, so that 1-flit packets of one flow
// alternating with 3-flit packets of another gather in one bank and in the other three. Every
// other flow is first sent a packet longer than its quantum, which leaves its EC some rounds
// ahead, and the long flow's packet also uses up the link credits. The buffer is then filled
// behind the held link, and the short flow is read alone from its bank while the other flows'
// heads arrive and wait in later lists. Once the other banks are full, every free entry is in
// the bank being read and writes are held back. The model counts the heads behind them.
task automatic test_held_write();
  int others = (NUM_FLOWS < 8) ? NUM_FLOWS - 2 : 6;
  reg_write(RegScrubInterval, 0);
  set_quantum(HeldWriteShortFlow, QUANTUM_MAX);
  for (int f = 1; f < 2 + others; f++) set_quantum(f, QUANTUM_MIN);
  rx.credit_delay = 1;
  xbar.gap_percent = 0;
  for (int round = 0; round < HeldWriteRounds && !held_writes_seen(); round++) begin
    for (int i = 0; i < others; i++) xbar.send(2 + i, MAX_PKT_LEN);
    wait_drain();
    fill_banks_behind_held_link();
    for (int i = 0; i < BANK_DEPTH; i++) xbar.send(2 + i % others, random_range(1, max_length(4)));
    drain_with_credit_gaps(HeldWriteCreditHold);
  end
  $display("MEASURE held_write %0d heads of %0d flows behind held writes",
           sb.model.heads_behind_held_writes(), sb.model.flows_behind_held_writes());
  if (!held_writes_seen())
    ctx.error($sformatf("%0d heads of %0d flows arrived behind a held write, %0d wanted",
                        sb.model.heads_behind_held_writes(), sb.model.flows_behind_held_writes(),
                        HeldWriteHeads));
  check_counters();
endtask

// at the proof size no write is held, so only lows after a tail for lack of room are seen
function automatic bit tail_cases_seen();
  for (int kind = 0; kind < ro_ref_pkg::TAIL_CASES; kind++) begin
    if (HeldTailSmall && kind != ro_ref_pkg::TAIL_CASE_SAME) continue;
    if (sb.model.decisive_at_tail_case(kind) < HeldTailDecisive) return 1'b0;
  end
  return 1'b1;
endfunction

// As in held_write, the short flow's 1-flit packets gather in one bank and the long flow's
// packets fill the other three behind the held link. Six other flows then send 1-flit and
// 2-flit packets back to back while the short flow is read from its bank, and at full size
// their writes are held behind those reads. Between them come single packets of further flows,
// each fresh, so that its head joins the current list, often in or right after the cycle in
// which the short flow is charged and requeued there. An arrival one cycle off then changes
// the link order.
task automatic test_held_tail();
  int others = (NUM_FLOWS < 8) ? NUM_FLOWS - 2 : 6;
  int singles = NUM_FLOWS - 2 - others;
  int next_single = 0;
  reg_write(RegScrubInterval, 0);
  set_quantum(HeldWriteShortFlow, QUANTUM_MAX);
  for (int f = 1; f < NUM_FLOWS; f++) set_quantum(f, QUANTUM_MIN);
  rx.credit_delay = 1;
  xbar.gap_percent = 0;
  for (int round = 0; round < HeldTailRounds; round++) begin
    if (!HeldTailSmall && tail_cases_seen()) break;
    fill_banks_behind_held_link();
    for (int i = 0; i < BANK_DEPTH; i++) begin
      if (chance(10)) xbar.send(HeldWriteShortFlow, 1);
      xbar.send(2 + i % others, random_range(1, HeldTailLongest));
      if (singles > 0 && chance(60)) begin
        xbar.send(2 + others + next_single, random_range(1, HeldTailLongest));
        next_single = (next_single + 1) % singles;
      end
    end
    drain_with_credit_gaps(HeldTailCreditHold);
  end
  $display("MEASURE held_tail heads before/same/after a tail: %0d/%0d/%0d, decisive %0d/%0d/%0d",
           sb.model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
           sb.model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
           sb.model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER),
           sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
           sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
           sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER));
  $display("MEASURE held_tail %0d heads of %0d flows behind held writes",
           sb.model.heads_behind_held_writes(), sb.model.flows_behind_held_writes());
  if (!tail_cases_seen())
    ctx.error($sformatf("decisive arrivals before/same/after a tail: %0d/%0d/%0d, %0d wanted",
                        sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
                        sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
                        sb.model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER),
                        HeldTailDecisive));
  check_counters();
endtask

task automatic test_ecc_single();
  int flows = (NUM_FLOWS < 16) ? NUM_FLOWS : 16;
  int packets = (NUM_FLOWS < 16) ? 4000 : 500;
  longint next_flip;
  longint corrected;
  bit done = 1'b0;
  reg_write(RegIrqEnable, word(1 << IRQ_ECC_CORRECTED));
  rx.credit_delay = random_range(1, 8);
  rx.stall_permille = 10;
  rx.stall_max = 300;
  xbar.gap_percent = 5;
  next_flip = rx.tx_new + longint'(random_range(500, 1500));
  fork
    begin
      for (int i = 0; i < packets; i++) begin
        xbar.send(random_range(0, flows - 1), random_length());
        if (xbar.pending.size() > 32) wait_pending(16);
      end
      wait_crossbar_idle();
      done = 1'b1;
    end
    begin
      // about one fault per 1,000 reads, placed while the buffer holds enough to be hit
      while (!done) begin
        @(posedge clk);
        if (rx.tx_new >= next_flip && sb.buffered_flits() > FaultFillLevel) begin
          inject_single();
          next_flip = rx.tx_new + longint'(random_range(500, 1500));
        end
      end
    end
  join
  rx.stall_permille = 0;
  wait_drain();
  wait_link_settled();
  sb.count_known[CntEccCorrected] = 1'b0;
  check_counters();
  read_counter(CntEccCorrected, corrected);
  $display("MEASURE ecc_corrected %0d faults %0d reads %0d", corrected, flips_done, rx.tx_new);
  if (corrected == 0 || corrected > 2 * longint'(flips_done))
    ctx.error($sformatf("%0d corrected errors for %0d single-bit faults", corrected, flips_done));
  if (corrected > 0) begin
    check_irq_bit(IRQ_ECC_CORRECTED, "ECC_CORRECTED");
    check_corrected_entry(flows);
  end
endtask

// the first corrected-word entry names a damaged entry, with flow 0 from the scrub or the flow
// of the packet read
task automatic check_corrected_entry(int flows);
  logic [31:0] value;
  bit damaged = 1'b0;
  pop_log_entry(ERR_ECC_CORRECTED, value);
  if (value == 0) return;
  foreach (picked_entries[i]) damaged |= address_of_entry(int'(value[31:16]), picked_entries[i]);
  if (!damaged || int'(value[4+:FLOW_W]) >= flows)
    ctx.error($sformatf("error log entry %s names no damaged entry of flows 0 to %0d",
                        log_value_text(value), flows - 1));
endtask

// the link runs until the damaged flit ends a packet or everything has drained
task automatic wait_ecc_end(int seen);
  rx.hold = 1'b0;
  while (sb.ecc_ends_seen == seen &&
         !(crossbar_idle() && sb.expect_outstanding == 0 && !sb.link_open))
    @(posedge clk);
  while (sb.ecc_end_next) @(posedge clk);
  sb.ecc_ends_allowed = 0;
endtask

// one double-bit fault into a full buffer, repeated while it lands in a free entry
task automatic ecc_double_hit(int first_flow, int flows, int attempts, string event_name);
  int seen = sb.ecc_ends_seen;
  for (int attempt = 0; attempt < attempts && sb.ecc_ends_seen == seen; attempt++) begin
    fill_buffer(first_flow, flows, MAX_PKT_LEN / 4 + 1);
    sb.ecc_ends_allowed = 1;
    sb.fault_event = event_name;
    inject_double();
    wait_ecc_end(seen);
    sb.fault_event = "";
  end
  if (sb.ecc_ends_seen == seen)
    ctx.error($sformatf("no packet ended by a double-bit fault in %0d tries", attempts));
endtask

// a double-bit fault off the stored tail holds the damaged flow, one on the tail holds nothing
task automatic hold_one_flow(output int flow,
                             input int flows = HoldFillFlows);
  flow = NoPacket;
  for (int attempt = 0; attempt < 10 && flow == NoPacket; attempt++) begin
    int seen = sb.ecc_ends_seen;
    ecc_double_hit(1, flows, 6, "");
    if (sb.ecc_ends_seen == seen) return;
    if (!sb.ecc_end_on_tail) flow = sb.ecc_end_flow;
    else wait_drain();
  end
endtask

function automatic bit only_flow_pending(int flow);
  if (xbar.current != null && xbar.current.flow != flow) return 1'b0;
  foreach (xbar.pending[i]) if (xbar.pending[i].flow != flow) return 1'b0;
  return 1'b1;
endfunction

// every other flow's packets have left and every packet of the flow is stored
task automatic wait_others_drained(int flow);
  while (!only_flow_pending(flow) || sb.expect_outstanding != sb.expect_queue[flow].size() ||
         sb.link_open)
    @(posedge clk);
endtask

task automatic test_ecc_double(bit hold);
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  int flow;
  int first_flow = NoPacket;
  int first_entry;
  longint value;
  reg_write(RegScrubInterval, 0);
  reg_write(RegIrqEnable, word(1 << IRQ_ECC_UNCORRECTABLE));
  if (hold) reg_write(RegCtrl, 1);
  rx.credit_delay = 1;
  rx.ack_interval = 1;

  // a fault on the stored tail keeps the charge and holds nothing, so the hold test tries again
  for (int attempt = 0; attempt < 4; attempt++) begin
    int seen = sb.ecc_ends_seen;
    ecc_double_hit(1, flows, 6, hold ? "" : "ecc_double");
    if (sb.ecc_ends_seen == seen) return;
    flow = sb.ecc_end_flow;
    if (first_flow == NoPacket) begin
      first_flow  = flow;
      first_entry = picked_entries[$];
    end
    if (!hold || !sb.ecc_end_on_tail) break;
    wait_drain();
  end
  if (hold && !sb.ecc_end_on_tail) sb.held_flow = flow;

  // a held flow keeps taking arrivals and may pass its cap by a few packets, so the cap is low
  if (sb.held_flow != NoPacket) set_cap(sb.held_flow, BUF_FLITS / 4);

  // full rate behind the stomp, then later packets of the damaged flow
  for (int i = 0; i < 40; i++) begin
    int other = 1 + i % flows;
    if (other != sb.held_flow) xbar.send(other, random_range(1, max_length(3)));
  end
  for (int i = 0; i < 3; i++) xbar.send(flow, random_range(1, max_length(8)));
  if (sb.held_flow == NoPacket) begin
    if (!hold) wait_recovered();
    wait_drain();
  end else begin
    // every other flow drains while the damaged one waits, its xoff may stop the crossbar
    wait_others_drained(flow);
    wait_cycles(200);
    if (sb.expect_queue[flow].size() == 0) ctx.error("no packet of the quarantined flow was held");
    reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
    sb.held_flow = NoPacket;
    reg_write(RegQuarantineRelease, word(flow));
    reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
    wait_drain();
  end
  read_counter(CntEccUncorrectable, value);
  if (value != longint'(sb.ecc_ends_seen))
    ctx.error(
         $sformatf(
         "COUNTER[%0d] is %0d after %0d double-bit ends", CntEccUncorrectable, value,
             sb.ecc_ends_seen
         ));
  check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");
  find_log_entry(ERR_ECC_UNCORRECTABLE, first_flow, first_entry, bank_low_address(first_entry));
  wait_link_settled();
  check_counters();
endtask

// the damaged packet is still arriving, so its rest must be discarded at intake
task automatic test_ecc_double_arriving();
  int faults = 4;
  int pause_at = MAX_PKT_LEN * 15 / 16;
  longint value;
  tb_packet packet;
  reg_write(RegScrubInterval, 0);
  rx.credit_delay = 1;
  for (int attempt = 0; attempt < 40 && sb.ends_while_arriving == 0; attempt++) begin
    freeze_link(0);
    packet = xbar.new_packet(1, MAX_PKT_LEN);
    xbar.pause_serial = packet.serial;
    xbar.pause_index = pause_at;
    xbar.queue_packet(packet);
    while (!(xbar.paused() && !xbar_valid)) @(posedge clk);
    wait_cycles(4);
    sb.ecc_ends_allowed = faults;
    for (int i = 0; i < faults; i++) inject_double();
    rx.hold = 1'b0;
    wait_cycles(2 * MAX_PKT_LEN + LINK_CREDITS + 40);
    xbar.pause_serial = -1;
    xbar.send(1, random_range(1, max_length(4)));
    xbar.send(2, random_range(1, max_length(4)));
    wait_drain();
    sb.ecc_ends_allowed = 0;
    flipped_entries.delete();
  end
  $display("MEASURE ecc_double_arriving %0d ends, %0d while the packet arrived", sb.ecc_ends_seen,
           sb.ends_while_arriving);
  if (sb.ends_while_arriving == 0) ctx.error("no double-bit fault hit a packet that was arriving");
  for (int i = 0; i < 4; i++) xbar.send(1 + i % 2, random_range(1, max_length(8)));
  wait_drain();
  wait_link_settled();

  // a fault on the flit that ends the packet anyway is counted without showing on the link
  sb.count_known[CntEccUncorrectable] = 1'b0;
  check_counters();
  read_counter(CntEccUncorrectable, value);
  if (value < longint'(sb.ecc_ends_seen) || value > longint'(flips_done))
    ctx.error($sformatf(
              "COUNTER[%0d] is %0d for %0d double-bit ends and %0d faults",
              CntEccUncorrectable,
              value,
              sb.ecc_ends_seen,
              flips_done
              ));
endtask

task automatic test_poison();
  tb_packet packet;
  tb_packet first_poisoned;
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));

  // whole packets stored behind a held link, the flits after the poisoned one are freed
  for (int round = 0; round < 4; round++) begin
    freeze_link(0);
    for (int i = 0; i < 3; i++) begin
      int length = random_range(2, max_length(12));
      packet = xbar.new_packet(1 + i, length);
      packet.bad_parity_flit = (round == 0) ? i % length : random_range(0, length - 1);
      if (first_poisoned == null) first_poisoned = packet;
      xbar.queue_packet(packet);
      xbar.send(1 + i, random_range(1, max_length(6)));
    end
    xbar.send(2, 1);
    thaw_link();
    wait_drain();
  end
  check_counters();

  // cut through, the flits behind the poisoned one are still arriving
  for (int round = 0; round < 3; round++) begin
    int length = max_length(24);
    packet = xbar.new_packet(1, length);
    packet.bad_parity_flit = random_range(0, length / 4);
    xbar.pause_serial = packet.serial;
    xbar.pause_index = packet.bad_parity_flit + 1;
    xbar.queue_packet(packet);
    xbar.send(1, random_range(1, max_length(4)));
    xbar.send(2, random_range(1, max_length(4)));
    while (!(xbar.paused() && !xbar_valid)) @(posedge clk);
    wait_cycles(20);
    xbar.pause_serial = -1;
    wait_drain();
  end
  check_irq_bit(IRQ_INGRESS, "INGRESS");
  find_log_entry(ERR_PARITY, first_poisoned.flow, int'(first_poisoned.bad_parity_lane));
  check_counters();
endtask

// a flow stores cap - 1 flits behind a held link with its xoff low, one more raises it
task automatic probe_flow_count(int flow, int cap);
  freeze_link(0);
  xbar.send(flow, cap - 1);
  wait_crossbar_idle();
  wait_cycles(8);
  if (xbar_xoff[flow])
    ctx.error($sformatf("xoff[%0d] high with %0d flits, cap %0d", flow, cap - 1, cap));
  xbar.send(flow, 1);
  wait_crossbar_idle();
  wait_cycles(8);
  if (!xbar_xoff[flow])
    ctx.error($sformatf("xoff[%0d] low with %0d flits, cap %0d", flow, cap, cap));
  rx.hold = 1'b0;
  wait_drain();
endtask

task automatic stall_source(int flow, int length, int cut, int resume_delay);
  tb_packet packet = xbar.new_packet(flow, length);
  int seen = sb.stall_cuts_seen;
  longint start;
  xbar.pause_serial  = packet.serial;
  xbar.pause_index   = cut;
  sb.stall_cuts_allowed = 1;
  xbar.queue_packet(packet);
  xbar.send(flow, random_range(1, max_length(4)));
  start = ctx.cycle;
  while (sb.stall_cuts_seen == seen &&
         ctx.cycle < start + 20 * StallLimitTest + 2000) @(posedge clk);
  if (sb.stall_cuts_seen == seen) ctx.error("no watchdog stomp after the source stopped");
  else
    $display(
        "MEASURE stall_timeout %0d cycles after the last flit, limit %0d",
        sb.stall_cut_delay,
        StallLimitTest
    );
  if (sb.stall_cuts_seen != seen && (sb.stall_cut_delay < StallEarliest ||
                                  sb.stall_cut_delay > StallLatest))
    ctx.error($sformatf(
              "watchdog stomp %0d cycles after the last flit, limit %0d",
              sb.stall_cut_delay,
              StallLimitTest
              ));
  sb.stall_cuts_allowed = 0;
  wait_cycles(resume_delay);
  xbar.pause_serial = -1;
endtask

task automatic test_stall_timeout();
  int cap = max_length(8);
  int first_sent;
  longint sent;
  reg_write(RegStallLimit, StallLimitTest);
  reg_write(RegIrqEnable, word(1 << IRQ_STALL));
  set_cap(1, cap);
  // the cut packet's count is checked by the probe below
  sb.xoff_check = 1'b0;
  for (int round = 0; round < 4; round++) begin
    int length = max_length(24);
    int cut;
    xbar.send(2, random_range(1, max_length(6)));
    cut = random_range(1, length - 1);
    if (round == 0) first_sent = cut + 1;
    stall_source(1, length, cut, random_range(0, 30));
    xbar.send(3, random_range(1, max_length(6)));
    wait_drain();
    probe_flow_count(1, cap);
  end
  check_irq_bit(IRQ_STALL, "STALL");
  find_log_entry(ERR_STALL, 1, first_sent);

  // a link without credits holds the packet and never fires the watchdog
  set_cap(1, BUF_FLITS);
  rx.hold = 1'b1;
  xbar.send(0, 2);
  xbar.send(0, MAX_PKT_LEN);
  wait_crossbar_idle();
  wait_cycles(20);
  sent = sb.link_flits;
  wait_cycles(20 * StallLimitTest);
  if (sb.link_flits != sent) ctx.error("flits left the port without credits");
  rx.hold = 1'b0;
  wait_drain();
  check_counters();
endtask

task automatic test_scrub();
  int interval = 2;
  int faults = (BUF_FLITS / 2 < 16) ? BUF_FLITS / 2 : 16;
  longint at_fill;
  longint at_hold;
  longint at_end;
  reg_write(RegScrubInterval, word(interval));
  reg_write(RegIrqEnable, word(1 << IRQ_ECC_CORRECTED));
  fill_buffer(1, (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8, 1);
  read_counter(CntEccCorrected, at_fill);
  for (int i = 0; i < faults; i++) inject_single();

  // two passes over every address while the link holds the packets
  wait_cycles(2 * BUF_FLITS * interval + 200);
  read_counter(CntEccCorrected, at_hold);
  $display("MEASURE scrub corrected %0d of %0d faults before the link was released",
           at_hold - at_fill, faults);
  if (at_hold == at_fill) ctx.error("the scrub corrected nothing while the packets were held");
  if (at_hold - at_fill > longint'(faults))
    ctx.error($sformatf("%0d corrections for %0d faults", at_hold - at_fill, faults));
  check_irq_bit(IRQ_ECC_CORRECTED, "ECC_CORRECTED");
  rx.hold = 1'b0;
  wait_drain();
  wait_link_settled();
  read_counter(CntEccCorrected, at_end);
  $display("MEASURE scrub corrected %0d more while the held packets left", at_end - at_hold);
  // the write-backs went through while the link was held, so the reads find nothing
  if (at_end != at_hold)
    ctx.error($sformatf("%0d errors left for the reads after the scrub", at_end - at_hold));
  sb.count_known[CntEccCorrected] = 1'b0;
  check_counters();
endtask

// one double-bit word left over three scrub passes gives one report, its read gives one more
task automatic test_scrub_double();
  int interval = 2;
  int pass = BUF_FLITS * interval;
  int margin = pass / 4 + 20;
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  int entry = NoPacket;
  int seen;
  longint base;
  longint value;
  logic [31:0] raw;
  log_expect_t scrub_entry;
  sb.model.set_fault_injection(1'b1);
  reg_write(RegScrubInterval, 0);
  reg_write(RegIrqEnable, word(1 << IRQ_ECC_UNCORRECTABLE));
  rx.credit_delay = 1;
  fill_buffer(1, flows, MAX_PKT_LEN / 4 + 1);
  read_counter(CntEccUncorrectable, base);
  reg_write(RegScrubInterval, word(interval));

  // a free entry is passed over, so another one is tried
  for (int attempt = 0; attempt < 8 && entry == NoPacket; attempt++) begin
    int candidate = pick_entry();
    damage_entry(candidate);
    wait_cycles(pass + margin);
    read_counter(CntEccUncorrectable, value);
    if (value == base + 1) entry = candidate;
    else if (value != base)
      ctx.error($sformatf("%0d scrub reports for one damaged entry in one pass", value - base));
    if (value != base) break;
  end
  if (entry == NoPacket) begin
    ctx.error("the scrub reported none of the damaged entries");
    return;
  end
  sb.expected_count[CntEccUncorrectable]++;

  scrub_entry = log_entry("scrub report", ERR_ECC_UNCORRECTABLE, 0, entry,
                          bank_low_address(entry));
  reg_read(RegErrlogEntry, raw);
  if (!log_matches(scrub_entry, raw))
    ctx.error($sformatf("scrub log entry %s, expected %s", log_value_text(raw),
                        log_text(scrub_entry)));
  reg_write(RegErrlogPop, 0);
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");

  // two more passes add nothing
  wait_cycles(2 * pass + margin);
  read_counter(CntEccUncorrectable, value);
  $display("MEASURE scrub_double %0d reports over three passes", value - base);
  if (value != base + 1)
    ctx.error($sformatf("%0d scrub reports over three passes of one damaged word", value - base));
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");

  // the read reports it again with its flow and ends the packet
  seen = sb.ecc_ends_seen;
  sb.ecc_ends_allowed = 1;
  wait_ecc_end(seen);
  if (sb.ecc_ends_seen == seen) ctx.error("the damaged flit ended no packet when it was read");
  else find_log_entry(ERR_ECC_UNCORRECTABLE, sb.ecc_end_flow, entry, bank_low_address(entry));
  wait_drain();
  wait_link_settled();
  check_counters();
endtask

localparam int MeetBlocker = 0;
localparam int MeetFirst = 1;
localparam int MeetSecond = 2;
localparam int MeetXoffFlow = 3;
localparam int MeetMissingTail = 0;
localparam int MeetXoff = 1;
localparam int MeetHeadless = 2;
localparam int MeetMissingTailXoff = 3;
localparam int MeetCutMissingTail = 4;
localparam int MeetCases = 5;

// STATUS and every entry of the log, popped and matched in any order
task automatic check_log_entries(log_expect_t expected[$], string label);
  logic [31:0] status;
  logic [31:0] value;
  bit matched[$];
  int entries;
  reg_read(RegStatus, status);
  entries = int'(status[12:8]);
  $display("%0d %s: STATUS shows %0d log entries of %0d expected, overflow %0b", ctx.cycle, label,
           entries, expected.size(), status[16]);
  if (entries != expected.size())
    ctx.error($sformatf("%s: STATUS shows %0d log entries, expected %0d", label, entries,
                        expected.size()));
  if (status[16]) ctx.error($sformatf("%s: error log overflow with room left", label));

  foreach (expected[k]) matched.push_back(1'b0);
  for (int i = 0; i < ERRLOG_DEPTH; i++) begin
    int found = NoPacket;
    reg_read(RegErrlogEntry, value);
    if (value == 0) break;
    foreach (expected[k])
      if (found == NoPacket && !matched[k] && log_matches(expected[k], value)) found = k;
    if (found == NoPacket)
      ctx.error($sformatf("%s: unexpected log entry %s", label, log_value_text(value)));
    else matched[found] = 1'b1;
    reg_write(RegErrlogPop, 0);
  end
  foreach (expected[k])
    if (!matched[k])
      ctx.error($sformatf("%s: no log entry of %s (%s)", label, expected[k].cause,
                          log_text(expected[k])));
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
endtask

function automatic logic [NUM_WORDS-1:0] random_lanes();
  return NUM_WORDS'(random_range(1, (1 << NUM_WORDS) - 1));
endfunction

// Every flit of the packet has wrong parity, logged if the packet is stored. The lane sets of
// one packet differ while there are enough of them, so that a missing entry names its flit.
function automatic tb_packet poisoned_packet(int flow, int length, bit stored,
                                             ref log_expect_t expected[$]);
  tb_packet packet = xbar.new_packet(flow, length);
  logic [NUM_WORDS-1:0] sets[$];
  for (int i = 0; i < length; i++) begin
    int pick;
    if (sets.size() == 0)
      for (int lanes = 1; lanes < (1 << NUM_WORDS); lanes++) sets.push_back(NUM_WORDS'(lanes));
    pick = random_range(0, sets.size() - 1);
    packet.bad_parity_lanes[i] = sets[pick];
    sets.delete(pick);
    if (stored)
      expected.push_back(log_entry($sformatf("parity on flit %0d of flow %0d", i + 1, flow),
                                   ERR_PARITY, flow, int'(packet.bad_parity_lanes[i])));
  end
  return packet;
endfunction

// the blocker uses up the link credits, so nothing is read while the next packets arrive
task automatic hold_reads(output longint sent);
  freeze_link(MeetBlocker);
  wait_crossbar_idle();
  wait_cycles(16);
  sent = sb.link_flits;
endtask

function automatic tb_expect stored_packet(tb_packet packet);
  for (int i = 0; i < sb.expect_queue[packet.flow].size(); i++)
    if (sb.expect_queue[packet.flow][i].serial == packet.serial)
      return sb.expect_queue[packet.flow][i];
  return null;
endfunction

// Flit L - 1 and flit L (the over-length cut) of an (L + 3)-flit packet both have wrong parity
// and are transferred in consecutive cycles, with the link held so that nothing is read.
task automatic test_log_parity_overlength();
  int length = MAX_PKT_LEN + 3;
  int before_cut = MAX_PKT_LEN - 2;
  int cut = MAX_PKT_LEN - 1;
  longint sent;
  longint value;
  tb_packet packet;
  tb_expect stored;
  log_expect_t expected[$];

  hold_reads(sent);
  packet = xbar.new_packet(0, length);
  packet.bad_parity_lanes[before_cut] = random_lanes();
  packet.bad_parity_lanes[cut] = random_lanes();
  expected.push_back(log_entry($sformatf("parity on flit %0d", before_cut + 1), ERR_PARITY, 0,
                               int'(packet.bad_parity_lanes[before_cut])));
  expected.push_back(log_entry($sformatf("parity on flit %0d", cut + 1), ERR_PARITY, 0,
                               int'(packet.bad_parity_lanes[cut])));
  expected.push_back(log_entry($sformatf("over-length cut at flit %0d", cut + 1), ERR_OVERLENGTH,
                               0, 0));
  xbar.queue_packet(packet);
  wait_crossbar_idle();
  wait_cycles(8);

  stored = stored_packet(packet);
  if (stored == null || stored.data.size() != MAX_PKT_LEN)
    ctx.error($sformatf("the %0d-flit packet was not stored with %0d flits", length,
                        MAX_PKT_LEN));
  else if (stored.arrival[cut] != stored.arrival[before_cut] + 1)
    ctx.error($sformatf("flits %0d and %0d transferred in cycles %0d and %0d", before_cut + 1,
                        cut + 1, stored.arrival[before_cut], stored.arrival[cut]));
  if (sb.link_flits != sent) ctx.error("flits left the port while the link was held");

  read_counter(CntParityError, value);
  if (value != 2) ctx.error($sformatf("parity_error reads %0d, expected 2", value));
  read_counter(CntOverlength, value);
  if (value != 1) ctx.error($sformatf("overlength reads %0d, expected 1", value));
  check_log_entries(expected, "parity on the over-length cut");

  rx.hold = 1'b0;
  wait_drain();
  check_counters();
endtask

// One case of intake reports next to parity reports, with a packet of poisoned flits on either
// side of a missing tail, an xoff discard, a head-less run or an over-length cut. The flits that
// are not stored have wrong parity as well, and must be neither counted nor logged as parity
// errors.
task automatic meeting_case(int kind);
  int length = (MAX_PKT_LEN > 5) ? 5 : MAX_PKT_LEN - 1;
  int limit = (MAX_PKT_LEN > 4) ? 4 : MAX_PKT_LEN - 1;
  int counters[$] = '{CntParityError, CntOverlength, CntMissingTail, CntDiscardXoff,
                      CntDiscardHeadless};
  int headless_flits = 2;
  longint at_start[$];
  longint grown[$];
  longint value;
  longint sent;
  string label;
  tb_packet packet;
  log_expect_t expected[$];
  log_expect_t unused[$];

  case (kind)
    MeetMissingTail: label = "missing tail";
    MeetXoff: label = "xoff discard";
    MeetHeadless: label = "head-less run";
    MeetMissingTailXoff: label = "missing tail and xoff discard";
    default: label = "over-length cut and missing tail";
  endcase
  hold_reads(sent);
  if (kind == MeetCutMissingTail) reg_write(RegMaxPktLen, word(limit));
  foreach (counters[i]) begin
    read_counter(counters[i], value);
    at_start.push_back(value);
  end

  // first packet, its last flit cut off when it is over length
  if (kind == MeetCutMissingTail) begin
    packet = poisoned_packet(MeetFirst, limit + 1, 1'b1, expected);
    void'(expected.pop_back());
    expected.push_back(log_entry("over-length cut", ERR_OVERLENGTH, MeetFirst, 0));
  end else begin
    packet = poisoned_packet(MeetFirst, length, 1'b1, expected);
  end
  packet.has_tail = kind inside {MeetXoff, MeetHeadless};
  xbar.queue_packet(packet);
  if (!packet.has_tail)
    expected.push_back(log_entry("missing tail", ERR_MISSING_TAIL, MeetFirst, 0));

  if (kind inside {MeetXoff, MeetMissingTailXoff}) begin
    xbar.queue_packet(poisoned_packet(MeetXoffFlow, 1, 1'b0, unused));
    expected.push_back(log_entry("xoff discard", ERR_XOFF_DISCARD, MeetXoffFlow, 0));
  end else if (kind == MeetHeadless) begin
    packet = poisoned_packet(MeetFirst, headless_flits, 1'b0, unused);
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    expected.push_back(log_entry("head-less run", ERR_HEADLESS, -1, 0));
  end

  if (kind == MeetCutMissingTail) length = limit;
  xbar.queue_packet(poisoned_packet(MeetSecond, length, 1'b1, expected));
  wait_crossbar_idle();
  wait_cycles(8);
  if (sb.link_flits != sent) ctx.error($sformatf("%s: flits left while the link was held", label));

  // every counted event, head-less flits one by one
  foreach (counters[i]) grown.push_back(0);
  foreach (expected[k]) begin
    case (expected[k].kind)
      ERR_PARITY: grown[0]++;
      ERR_OVERLENGTH: grown[1]++;
      ERR_MISSING_TAIL: grown[2]++;
      ERR_XOFF_DISCARD: grown[3]++;
      ERR_HEADLESS: grown[4] += longint'(headless_flits);
      default: ;
    endcase
  end
  foreach (counters[i]) begin
    read_counter(counters[i], value);
    if (value - at_start[i] != grown[i])
      ctx.error($sformatf("%s: COUNTER[%0d] grew by %0d, expected %0d", label, counters[i],
                          value - at_start[i], grown[i]));
  end
  check_log_entries(expected, label);

  if (kind == MeetCutMissingTail) reg_write(RegMaxPktLen, MAX_PKT_LEN);
  rx.hold = 1'b0;
  wait_drain();
endtask

task automatic test_log_report_meetings();
  set_cap(MeetXoffFlow, 0);
  wait_cycles(8);
  xbar.obey_xoff = 1'b0;
  for (int round = 0; round < 2; round++)
    for (int kind = 0; kind < MeetCases; kind++) meeting_case(kind);
  xbar.obey_xoff = 1'b1;
  set_cap(MeetXoffFlow, BUF_FLITS);
  check_counters();
endtask

// One flit read with a single-bit error in one word and a double-bit error in another. The
// damaged flit is not the last two of its packet, so the flow is held with QUARANTINE_HOLD set.
task automatic test_log_ecc_both();
  int flow = MeetSecond;
  int length = max_length(6);
  int damaged = 1;
  int single_word = random_range(0, NUM_WORDS - 1);
  int double_word = (single_word + random_range(1, NUM_WORDS - 1)) % NUM_WORDS;
  int single_bit = random_range(0, CodeBits - 1);
  int first = random_range(0, CodeBits - 1);
  int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
  int seen = sb.ecc_ends_seen;
  int order_start;
  int ended = NoPacket;
  longint sent;
  longint value;
  longint limit;
  tb_packet packet;
  log_expect_t expected[$];

  sb.model.set_fault_injection(1'b1);
  reg_write(RegScrubInterval, 0);
  reg_write(RegCtrl, 1);
  reg_write(RegIrqEnable, word((1 << IRQ_ECC_CORRECTED) | (1 << IRQ_ECC_UNCORRECTABLE)));
  rx.credit_delay = 1;
  rx.ack_interval = 1;

  hold_reads(sent);
  packet = xbar.new_packet(flow, length);
  watch_data  = packet.data[damaged];
  watch_entry = -1;
  watch_armed = 1'b1;
  xbar.queue_packet(packet);
  wait_crossbar_idle();
  wait_cycles(8);
  if (sb.link_flits != sent) ctx.error("flits left the port while the link was held");
  if (watch_entry < 0) begin
    ctx.error($sformatf("flit %0d of flow %0d never reached the buffer RAM", damaged, flow));
    watch_armed = 1'b0;
    return;
  end

  // words of the damaged entry
  flip_ram_bit(watch_entry, code_bit(single_word, single_bit));
  flip_ram_bit(watch_entry, code_bit(double_word, first));
  flip_ram_bit(watch_entry, code_bit(double_word, second));
  flips_done += 2;
  sb.model.note_double_fault();
  sb.ecc_ends_allowed = 1;
  sb.expected_count[CntEccCorrected]++;
  expected.push_back(log_entry("double-bit word", ERR_ECC_UNCORRECTABLE, flow, watch_entry,
                               bank_low_address(watch_entry)));
  expected.push_back(log_entry("single-bit word", ERR_ECC_CORRECTED, flow, watch_entry,
                               bank_low_address(watch_entry)));
  $display("%0d entry %0d of flit %0d, flow %0d: bit %0d of word %0d, bits %0d and %0d of word %0d",
           ctx.cycle, watch_entry, damaged, flow, single_bit, single_word, first, second,
           double_word);

  // the read ends the packet at the damaged flit or the next one
  order_start = sb.order_flow.size();
  limit = ctx.cycle + RecoveryWait;
  rx.hold = 1'b0;
  while (sb.ecc_ends_seen == seen && ctx.cycle < limit) @(posedge clk);
  while (sb.ecc_end_next) @(posedge clk);
  sb.ecc_ends_allowed = 0;
  for (int i = order_start; i < sb.order_flow.size() && ended == NoPacket; i++)
    if (sb.order_flow[i] == flow) ended = i;
  if (sb.ecc_ends_seen == seen) begin
    ctx.error("the damaged flit ended no packet");
    return;
  end
  if (ended == NoPacket || sb.order_length[ended] < damaged + 1 ||
      sb.order_length[ended] > damaged + 2)
    ctx.error($sformatf("flow %0d's packet left %0d flits long, damaged flit %0d", flow,
                        (ended == NoPacket) ? 0 : sb.order_length[ended], damaged));
  if (sb.ecc_end_on_tail) ctx.error("the double-bit end fell on the stored tail");

  // quarantine holds the flow's next packet
  sb.held_flow = flow;
  xbar.send(flow, random_range(1, max_length(4)));
  xbar.send(MeetFirst, random_range(1, max_length(4)));
  wait_others_drained(flow);
  wait_cycles(40);
  reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");

  read_counter(CntEccCorrected, value);
  if (value != 1) ctx.error($sformatf("ecc_corrected reads %0d, expected 1", value));
  read_counter(CntEccUncorrectable, value);
  if (value != 1) ctx.error($sformatf("ecc_uncorrectable reads %0d, expected 1", value));
  check_irq_bit(IRQ_ECC_CORRECTED, "ECC_CORRECTED");
  check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");
  check_log_entries(expected, "single-bit and double-bit word in one flit");

  sb.held_flow = NoPacket;
  reg_write(RegQuarantineRelease, word(flow));
  reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
  wait_drain();
  wait_link_settled();
  check_counters();
endtask
