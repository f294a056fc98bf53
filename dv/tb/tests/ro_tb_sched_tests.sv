localparam real UtilizationTarget = 0.99;
// the scheduler sees a head 2 cycles after its transfer and reads 3 cycles ahead of the link,
// so a link-side GRFB may exceed the theorem by the flits of these 5 cycles
localparam int GrfbPipelineFlits = 5;
localparam int CntFlowtabParity = 14;
localparam int FarBlocker = 0;
localparam int FarA = 1;
localparam int FarB = 2;
localparam int FarAdvance = 3;
localparam int FarAttempts = 3;
// the damaged flit, unless a later one is needed to make the charge reach the other list
localparam int FarFaultFlit = (MAX_PKT_LEN * 25 / 32 < MAX_PKT_LEN - 2) ?
    MAX_PKT_LEN * 25 / 32 : MAX_PKT_LEN - 2;
// credits returned later than any test runs, until the test dates them
localparam int CreditParked = 1_000_000;
// flows of release_postponed: Y is read from a backlog of 1-flit packets, X arrives idle
localparam int PostponeY = 0;
localparam int PostponeFillFlows = (NUM_FLOWS < 8) ? 2 : 8;
localparam int PostponeX = PostponeFillFlows + 1;
// Y's packets after the credits are used up: one to time a read, one charged in the meeting and
// one left queued behind it
localparam int PostponeBacklog = 3;

task automatic test_smoke();
  for (int i = 0; i < 12; i++) xbar.send(i % 4, random_range(1, max_length(8)));
  wait_drain();
  check_counters();
endtask

task automatic test_latency();
  longint worst = 0;
  for (int i = 0; i < 4; i++) begin
    wait_drain();
    wait_cycles(20);
    xbar.send(i % NUM_FLOWS, (i == 0) ? 1 : random_range(1, max_length(6)));
    wait_drain();
    if (sb.latency_last > 6)
      ctx.error($sformatf("head at an idle port left after %0d cycles", sb.latency_last));
    if (sb.latency_last > worst) worst = sb.latency_last;
  end
  $display("MEASURE latency %0d", worst);
  check_counters();
endtask

task automatic quantum_writer(bit allow_bad);
  while (!writer_stop) begin
    int flow = random_range(0, NUM_FLOWS - 1);
    wait_cycles(random_range(5, 60));
    if (allow_bad && chance(15)) begin
      logic [31:0] value = word(QUANTUM_MIN - 1);
      if (chance(50)) value = word(QUANTUM_MAX + 1) + $urandom_range(3, 0) * 32'h1000_0000;
      reg_write(quantum_addr(flow), value, 1'b1);
    end else begin
      set_quantum(flow, random_range(
                  QUANTUM_MIN, chance(50) ? clamp_quantum(4 * QUANTUM_MIN) : QUANTUM_MAX));
    end
  end
endtask

task automatic test_random(bit with_errors, bit link_errors = 1'b0);
  int flows = (NUM_FLOWS < 64) ? NUM_FLOWS : random_range(8, 64);
  int first = random_range(0, NUM_FLOWS - flows);
  int packets = (NUM_FLOWS < 64) ? 400 : 600;
  tb_packet packet;
  xbar.gap_percent = random_range(0, 30);
  rx.credit_delay = random_range(1, 20);
  rx.ack_interval = random_range(1, 8);
  rx.stall_permille = random_range(0, 8);
  rx.ack_drop_percent = random_range(0, 5);
  rx.ack_damage_percent = random_range(0, 5);
  if (link_errors) begin
    // replays from NAKs and the timer are not predicted here, only their delivery is checked
    rx.corrupt_permille = random_range(1, 8);
    rx.ack_repeat = chance(50);
    sb.count_known[CntReplay] = 1'b0;
    sb.count_known[CntReplayTimeout] = 1'b0;
  end
  if (chance(50)) set_caps(first, flows, random_range(MAX_PKT_LEN, BUF_FLITS));
  if (with_errors) begin
    rx.stall_permille = random_range(5, 20);
    rx.stall_max = random_range(50, 400);
    set_caps(first, flows, random_range(MAX_PKT_LEN / 2, BUF_FLITS / 4));
    if (chance(50)) reg_write(RegMaxPktLen, word(random_range(MAX_PKT_LEN / 2, MAX_PKT_LEN)));
  end
  for (int i = 0; i < flows; i++)
    if (chance(60))
      set_quantum(first + i, random_range(QUANTUM_MIN, clamp_quantum(8 * QUANTUM_MIN)));
  writer_stop = 1'b0;
  fork
    begin
      for (int i = 0; i < packets; i++) begin
        packet = xbar.new_packet(first + random_range(0, flows - 1), random_length());
        if (with_errors) begin
          if (chance(3)) packet.bad_parity_flit = random_range(0, packet.data.size() - 1);
          if (chance(2)) packet.has_head = 1'b0;
          if (i % 50 == 0) xbar.obey_xoff = chance(70);
        end
        xbar.queue_packet(packet);
        if (xbar.pending.size() > 32) wait_pending(16);
      end
      wait_crossbar_idle();
      writer_stop = 1'b1;
    end
    quantum_writer(1'b1);
  join
  xbar.obey_xoff = 1'b1;
  rx.stall_permille = 0;
  rx.ack_drop_percent = 0;
  rx.ack_damage_percent = 0;
  rx.corrupt_permille = 0;
  wait_drain();
  wait_link_settled();
  check_counters();
endtask

task automatic test_credit_zero();
  int a = 1;
  int b = 2;
  int first;
  int second;
  set_quantum(a, QUANTUM_MIN);
  set_quantum(b, QUANTUM_MIN);
  freeze_link(0);
  xbar.send(a, QUANTUM_MIN);
  xbar.send(a, 1);
  for (int i = 0; i < QUANTUM_MIN + 3; i++) xbar.send(b, 1);
  thaw_link();
  wait_drain();
  first  = sb.order_find(a, 0);
  second = sb.order_find(a, 1);
  if (first == NoPacket || second == NoPacket) ctx.error("packets of the charged flow missing");
  else if (sb.order_count_between(first, second, b) != QUANTUM_MIN)
    ctx.error($sformatf(
              "C reached 0: %0d packets of the other flow before the next round, expected %0d",
              sb.order_count_between(
                  first, second, b
              ),
              QUANTUM_MIN
              ));

  // one flit short leaves C = 1 and the flow stays in its round
  if (NUM_FLOWS > 4) begin
    a = 4;
    b = 5;
    set_quantum(a, QUANTUM_MIN);
    set_quantum(b, QUANTUM_MIN);
    sb.order_flow.delete();
    freeze_link(3);
    xbar.send(a, QUANTUM_MIN - 1);
    xbar.send(a, 1);
    for (int i = 0; i < QUANTUM_MIN + 3; i++) xbar.send(b, 1);
    thaw_link();
    wait_drain();
    first  = sb.order_find(a, 0);
    second = sb.order_find(a, 1);
    if (first == NoPacket || second == NoPacket) ctx.error("packets of the charged flow missing");
    else if (sb.order_count_between(first, second, b) != 1)
      ctx.error($sformatf(
                "C = 1: %0d packets of the other flow in between, expected 1",
                sb.order_count_between(
                    first, second, b
                )
                ));
  end
  check_counters();
endtask

task automatic test_credit_long();
  int a = 1;
  int b = 2;
  int phi = QUANTUM_MIN;
  int rounds = 1 + (MAX_PKT_LEN - 1) / phi;
  int expected = rounds * phi - 1;
  int index[3];
  set_quantum(a, phi);
  set_quantum(b, phi);
  freeze_link(0);
  xbar.send(a, phi - 1);
  xbar.send(a, MAX_PKT_LEN);
  xbar.send(a, 1);
  for (int i = 0; i < expected + 8; i++) xbar.send(b, 1);
  thaw_link();
  wait_drain();
  for (int i = 0; i < 3; i++) index[i] = sb.order_find(a, i);
  if (index[2] == NoPacket) begin
    ctx.error("packets of the long flow missing");
  end else begin
    if (sb.order_count_between(index[0], index[1], b) != 1)
      ctx.error($sformatf(
                "C = 1 before the long packet: %0d packets of the other flow, expected 1",
                sb.order_count_between(
                    index[0], index[1], b
                )
                ));
    if (sb.order_count_between(index[1], index[2], b) != expected)
      ctx.error($sformatf(
                "after the long packet: %0d packets of the other flow, expected %0d",
                sb.order_count_between(
                    index[1], index[2], b
                ),
                expected
                ));
  end
  check_counters();
endtask

// the idle flow's EC falls behind RC by more than half the counter range
task automatic test_rc_wrap();
  int a = 1;
  int b = 2;
  int phi = QUANTUM_MIN;
  int rounds = 1 + (MAX_PKT_LEN - phi) / phi;
  int half = 1 << (RC_W - 1);
  int between;
  set_quantum(a, phi);
  set_quantum(b, phi);

  // a ends in debt and goes idle
  xbar.send(a, MAX_PKT_LEN);
  wait_drain();

  // reactivated within its round: the debt is kept
  sb.order_flow.delete();
  freeze_link(0);
  for (int i = 0; i < (rounds + 1) * phi; i++) xbar.send(b, 1);
  xbar.send(a, 1);
  thaw_link();
  wait_drain();
  between = sb.order_count_between(sb.order_find(0, 0), sb.order_find(a, 0), b);
  if (sb.order_find(a, 0) == NoPacket) ctx.error("packet of the indebted flow missing");
  else if (between != rounds * phi)
    ctx.error($sformatf(
              "indebted flow served after %0d packets of a fresh flow, expected %0d",
              between,
              rounds * phi
              ));

  // b alone moves RC by one round per quantum of 1-flit packets
  for (int i = 0; i < (half + half / 2 + 2) * phi; i++) begin
    xbar.send(b, 1);
    if (xbar.pending.size() > 16) wait_pending(8);
  end
  wait_drain();
  wait_cycles(4096 + 64);

  // idle across the wrap: a fresh quantum, served in the current round
  sb.order_flow.delete();
  freeze_link(0);
  for (int i = 0; i < 4 * phi; i++) xbar.send(b, 1);
  xbar.send(a, 1);
  thaw_link();
  wait_drain();
  between = sb.order_count_between(sb.order_find(0, 0), sb.order_find(a, 0), b);
  if (sb.order_find(a, 0) == NoPacket) ctx.error("packet of the stale flow missing");
  else if (between > phi)
    ctx.error(
         $sformatf(
         "stale flow served after %0d packets of the other flow, not in the current round", between
         ));
  check_counters();
endtask

task automatic interleave(int a, int b, int count_a, int count_b);
  int sent_a = 0;
  int sent_b = 0;
  while (sent_a < count_a || sent_b < count_b) begin
    if (sent_b >= count_b || (sent_a < count_a && sent_a * count_b <= sent_b * count_a)) begin
      xbar.send(a, 1);
      sent_a++;
    end else begin
      xbar.send(b, 1);
      sent_b++;
    end
    if (xbar.pending.size() > 24) wait_pending(12);
  end
endtask

task automatic test_quantum_backlog();
  int a = 1;
  int b = 2;
  int phi_old = QUANTUM_MIN;
  int phi_new = (3 * QUANTUM_MIN < QUANTUM_MAX) ? 3 * QUANTUM_MIN : QUANTUM_MAX;
  int fits = (BUF_FLITS - 2 * MAX_PKT_LEN) / 2;
  int count = (4 * phi_old < fits) ? 4 * phi_old : fits;
  bit all_queued = BUF_FLITS > 2 * count + 2 * MAX_PKT_LEN;
  int run;
  set_quantum(a, phi_old);
  set_quantum(b, phi_old);

  // rewritten while backlogged
  freeze_link(0);
  interleave(a, b, count, count);
  wait_cycles(30);
  set_quantum(a, phi_new);
  thaw_link();
  wait_drain();
  run = sb.order_longest_run(a, 0, sb.order_flow.size());
  if (all_queued && run > 2)
    ctx.error($sformatf("quantum rewritten while backlogged took effect (run of %0d)", run));

  // activated again after going idle
  sb.order_flow.delete();
  freeze_link(0);
  interleave(a, b, 4 * phi_new, 4 * phi_old);
  thaw_link();
  wait_drain();
  run = sb.order_longest_run(a, 0, sb.order_flow.size());
  if (run < phi_new - phi_old)
    ctx.error($sformatf("new quantum not applied at the next activation (longest run %0d)", run));

  // rewritten between activation and first selection
  set_quantum(a, phi_old);
  wait_drain();
  sb.order_flow.delete();
  freeze_link(0);
  xbar.send(a, 1);
  wait_crossbar_idle();
  wait_cycles(6);
  set_quantum(a, phi_new);
  interleave(a, b, count - 1, count);
  thaw_link();
  wait_drain();
  run = sb.order_longest_run(a, 0, sb.order_flow.size());
  if (all_queued && run > 2)
    ctx.error($sformatf("quantum written after activation took effect (run of %0d)", run));
  check_counters();
endtask

task automatic test_stall_waiting();
  longint sent;
  freeze_link(0);
  for (int f = 1; f < NUM_FLOWS; f++) begin
    xbar.send(f, 1);
    if (xbar.pending.size() > 32) wait_pending(16);
  end
  wait_crossbar_idle();
  wait_cycles(20);
  sent = sb.link_flits;
  wait_cycles(STALL_LIMIT_RESET + 500);
  if (sb.link_flits != sent) ctx.error("flits left the port without credits");
  if (sb.link_open !== 1'b1 && LINK_CREDITS < MAX_PKT_LEN)
    ctx.error("the stall did not hold a packet open");
  rx.hold = 1'b0;
  wait_drain();
  if (sb.order_flow.size() != NUM_FLOWS)
    ctx.error($sformatf("%0d packets delivered, expected %0d", sb.order_flow.size(), NUM_FLOWS));
  check_counters();
endtask

task automatic test_cut_through();
  longint first_cycle;
  longint first_flits;
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  first_flits = sb.link_flits;
  for (int i = 0; i < 300; i++) xbar.send(1, 1 + (i % 2));
  while (sb.link_flits == first_flits) @(posedge clk);
  first_cycle = ctx.cycle;
  wait_drain();
  $display("link idle cycles in the run: %0d",
           (sb.link_last_cycle - first_cycle + 1) - (sb.link_flits - first_flits));
  check_counters();
endtask

// the charge of flow 1 and the arrival of flow 2 are swept across each other
task automatic test_same_list();
  for (int offset = -10; offset <= 8; offset++) begin
    rx.hold = 1'b1;
    xbar.send(0, LINK_CREDITS - 1);
    xbar.send(1, 3);
    xbar.send(1, 1);
    wait_crossbar_idle();
    wait_cycles(10);
    if (offset < 0) begin
      rx.hold = 1'b0;
      wait_cycles(-offset);
      xbar.send(2, 1);
    end else begin
      xbar.send(2, 1);
      wait_cycles(offset);
      rx.hold = 1'b0;
    end
    wait_drain();
  end
  check_counters();
endtask

task automatic test_single_idle();
  for (int gap = 0; gap < 10; gap++) begin
    wait_drain();
    wait_cycles(10);
    xbar.send(1, 1);
    if (gap > 0) begin
      wait_crossbar_idle();
      wait_cycles(gap - 1);
    end
    xbar.send(2, random_range(1, 2));
    wait_drain();
    if (sb.latency_max_seen > 6)
      ctx.error($sformatf("latency %0d at an idle port", sb.latency_max_seen));
  end
  check_counters();
endtask

// the link is held until the buffer is full, then measured while the crossbar keeps it full
task automatic measure_utilization(int flows, int min_length, int max_length_setting,
                                   string length_name, longint window);
  string shape = $sformatf("flows%0d_len%s", flows, length_name);
  longint release_cycle = -1;
  int cycles_before = 0;
  int busy_before = 0;
  int counted;
  real utilization;
  int next_flow = 0;
  string only;
  if ($value$plusargs("UTIL_SHAPE=%s", only) && only != shape) return;
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  xbar.gap_percent = 0;
  rx.hold = 1'b1;

  while (release_cycle < 0 || ctx.cycle < release_cycle + window) begin
    if (xbar.pending.size() < 32) begin
      xbar.send(next_flow, random_range(min_length, max_length_setting));
      next_flow = (next_flow + 1) % flows;
      continue;
    end
    @(posedge clk);
    if (rx.hold && xbar_valid && !xbar_ready) begin
      rx.hold = 1'b0;
      release_cycle = ctx.cycle;
      cycles_before = sb.model.util_cycles;
      busy_before = sb.model.util_busy;
    end
  end

  // cycles with a waiting flit, a credit and a replay slot, as the reference model counts them
  counted = sb.model.util_cycles - cycles_before;
  utilization = real'(sb.model.util_busy - busy_before) / real'((counted > 0) ? counted : 1);
  $display("MEASURE utilization %0.4f shape %s", utilization, shape);
  // four credits cannot cover the return loop, so the proof size link is never saturated
  if (longint'(LINK_CREDITS) > 2 * ReturnLatency && longint'(counted) < window / 2)
    ctx.error($sformatf("%s: only %0d of %0d cycles counted as saturated", shape, counted, window
              ));
  if (utilization < UtilizationTarget)
    ctx.error($sformatf("%s: utilization %0.4f below %0.2f", shape, utilization, UtilizationTarget
              ));
  if (utilization < sb.utilization_worst || sb.utilization_worst_shape == "none") begin
    sb.utilization_worst = utilization;
    sb.utilization_worst_shape = shape;
  end

  xbar.flush();
  wait_drain();
endtask

task automatic test_utilization(longint window);
  int flow_counts[$] = '{1, 2, 8, 64, 512};
  int last_flows = 0;
  sb.utilization_worst = 1.0;
  sb.utilization_worst_shape = "none";
  foreach (flow_counts[i]) begin
    int flows = (flow_counts[i] < NUM_FLOWS) ? flow_counts[i] : NUM_FLOWS;
    if (flows == last_flows) continue;
    last_flows = flows;
    measure_utilization(flows, 1, 1, "1", window);
    measure_utilization(flows, max_length(2), max_length(3), $sformatf(
                        "%0dto%0d", max_length(2), max_length(3)), window);
    measure_utilization(flows, 1, MAX_PKT_LEN, $sformatf("1to%0d", MAX_PKT_LEN), window);
    measure_utilization(flows, MAX_PKT_LEN, MAX_PKT_LEN, $sformatf("%0d", MAX_PKT_LEN), window);
  end
  $display("MEASURE utilization_worst %0.4f shape %s", sb.utilization_worst,
           sb.utilization_worst_shape);
  check_counters();
endtask

function automatic int quantum_low();
  return clamp_quantum(19);
endfunction

// the paper's Fairness Theorem, F (1 + (L_i - 1) / phi_i + (L_j - 1) / phi_j), worst pair
function automatic real grfb_theorem(int quanta[$], int longest);
  int  total = 0;
  real worst = 0.0;
  real bound;
  foreach (quanta[k]) total += quanta[k];
  foreach (quanta[i]) begin
    foreach (quanta[j]) begin
      if (i == j) continue;
      bound = real'(total) * (1.0 + real'(longest - 1) / real'(quanta[i]) +
                              real'(longest - 1) / real'(quanta[j]));
      if (bound > worst) worst = bound;
    end
  end
  return worst;
endfunction

function automatic void report_grfb(string load, int quanta[$], int longest);
  int  total = 0;
  int  smallest = QUANTUM_MAX;
  real theorem = grfb_theorem(quanta, longest);
  real limit;
  foreach (quanta[k]) begin
    total += quanta[k];
    if (quanta[k] < smallest) smallest = quanta[k];
  end
  limit = theorem + real'(GrfbPipelineFlits * total) / real'(smallest);
  $display("MEASURE grfb %0.1f bound %0d theorem %0.0f load %s", sb.grfb_worst,
           2 * total + 2 * longest, theorem, load);
  $display("reference model grfb %0.1f", sb.model.grfb_max_all());
  // the target 2F + 2L is known to be missed, the theorem bound must hold
  if (sb.grfb_worst > limit)
    ctx.error($sformatf(
              "GRFB %0.1f above the Fairness Theorem bound %0.1f and the pipeline %0.1f",
              sb.grfb_worst,
              theorem,
              limit - theorem
              ));
endfunction

// the reference paper's load, every flow kept backlogged
task automatic test_fairness(int rounds);
  int flows[$];
  int quanta[$];
  int quantum_high = clamp_quantum(9 * quantum_low());
  int count = (NUM_FLOWS >= 21) ? 20 : NUM_FLOWS - 1;
  int total = 0;
  longint end_cycle;
  void'($value$plusargs("ROUNDS=%d", rounds));
  for (int i = 1; i <= count; i++) begin
    int quantum = (i <= count / 2) ? quantum_low() : quantum_high;
    set_quantum(i, quantum);
    flows.push_back(i);
    quanta.push_back(quantum);
    total += quantum;
  end
  sb.model.set_grfb_flows(flows);
  sb.grfb_set_flows(flows, quanta);
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  xbar.pick_emptiest = 1'b1;

  // the crossbar and the link run at one rate, so the backlog is built with the link held
  rx.hold = 1'b1;
  end_cycle = ctx.cycle + longint'(rounds) * longint'(total);
  while (ctx.cycle < end_cycle) begin
    foreach (flows[i]) begin
      if (xbar.flow_pending[flows[i]] < 2) xbar.send(flows[i], random_range(1, MAX_PKT_LEN));
    end
    @(posedge clk);
    if (rx.hold && xbar_valid && !xbar_ready) begin
      end_cycle = ctx.cycle + longint'(rounds) * longint'(total);
      rx.hold   = 1'b0;
    end
  end
  xbar.pending.delete();
  foreach (flows[i]) xbar.flow_pending[flows[i]] = 0;
  wait_drain();
  report_grfb("section5", quanta, MAX_PKT_LEN);
  check_counters();
endtask

// the ERR counterexample, a 9 and 10 flit pair after each idle gap against 1-flit packets
task automatic test_fairness_err();
  int flows[$] = '{1, 2};
  int quanta[$] = '{quantum_low(), quantum_low()};
  int longest = max_length(10);
  sb.model.set_grfb_flows(flows);
  sb.grfb_set_flows(flows, quanta);
  set_quantum(1, quantum_low());
  set_quantum(2, quantum_low());
  set_caps(1, 2, max_length(16));
  rx.hold = 1'b1;
  while (sb.stored_now[2] - sb.sent_now[2] < longint'(max_length(
      16
  ))) begin
    if (xbar.flow_pending[2] < 4) xbar.send(2, 1);
    @(posedge clk);
  end
  rx.hold = 1'b0;
  for (int round = 0; round < 200; round++) begin
    int done = sb.link_packets[1] + 2;
    xbar.send(1, longest - 1);
    xbar.send(1, longest);
    while (sb.link_packets[1] < done) begin
      if (xbar.flow_pending[2] < 4) xbar.send(2, 1);
      @(posedge clk);
    end
    for (int gap = random_range(2, 12); gap > 0; gap--) begin
      if (xbar.flow_pending[2] < 4) xbar.send(2, 1);
      @(posedge clk);
    end
  end
  wait_drain();
  report_grfb("err_counterexample", quanta, longest);
  set_caps(1, 2, BUF_FLITS);
  check_counters();
endtask

// Every flit sent has been acknowledged and only the held flow's packets are left. Its later
// packets can wait at the crossbar behind its xoff while it is held.
task automatic wait_held_only(int flow);
  longint start = ctx.cycle;
  int idle = 0;
  while (idle < 16 && ctx.cycle < start + RecoveryWait) begin
    @(posedge clk);
    if (only_flow_pending(flow) && xbar.current == null && !xbar_valid &&
        sb.expect_outstanding == sb.expect_queue[flow].size() && !sb.link_open && !link_valid &&
        rx.acked >= rx.tx_new)
      idle++;
    else idle = 0;
  end
  if (idle < 16)
    ctx.error($sformatf("port not quiet behind held flow %0d, %0d of %0d packets stored for it",
                        flow, sb.expect_queue[flow].size(), sb.expect_outstanding));
  if (sb.expect_queue[flow].size() == 0)
    ctx.error($sformatf("no packet of held flow %0d stored", flow));
endtask

// a held flow to release, its xoff raised at a quarter of the buffer
task automatic quarantine_one_flow(output int flow,
                                   input int flows = HoldFillFlows);
  hold_one_flow(flow, flows);
  if (flow == NoPacket) begin
    ctx.error("no flow was held to release");
    return;
  end
  sb.held_flow = flow;
  set_cap(flow, BUF_FLITS / 4);
endtask

function automatic string link_order();
  string text = "";
  foreach (sb.order_flow[i]) text = {text, $sformatf(" %0d", sb.order_flow[i])};
  return text;
endfunction

// One release of a held flow with queued packets. Flow 0 sends 1-flit packets to an idle
// port, three of them for a requeue, where the first one's charge puts flow 0 back into the
// current list, or one for an activation. The packets are first sent alone, which gives the
// cycle of that charge (3 before the tail leaves) or of the head transfer, then sent again with
// the release write aimed at that cycle.
task automatic release_meet(bit requeue, int offset, output bit met);
  int burst = requeue ? 3 : 1;
  int held;
  int earlier;
  longint start;
  longint lag;
  longint aim;
  met = 1'b0;
  quarantine_one_flow(held);
  if (held == NoPacket) return;
  for (int i = 0; i < 2; i++) xbar.send(held, random_range(1, max_length(4)));
  wait_held_only(held);
  reg_check(RegQuarantineFlow, word(held) | 32'h8000_0000, "QUARANTINE_FLOW");

  // timing of the packets alone
  sb.order_flow.delete();
  sb.order_length.delete();
  sb.order_cycle.delete();
  start = ctx.cycle;
  repeat (burst) xbar.send(0, 1);
  while (sb.order_flow.size() < burst && ctx.cycle < start + RecoveryWait) @(posedge clk);
  if (sb.order_flow.size() < burst) begin
    ctx.error($sformatf("%0d of %0d packets of flow 0 sent", sb.order_flow.size(), burst));
    return;
  end
  lag = requeue ? sb.order_cycle[0] - 3 - start : xbar.head_transfer_cycle + 2 - start;
  wait_held_only(held);

  // the same packets with the release, applied in the second cycle after pready
  sb.order_flow.delete();
  sb.order_length.delete();
  sb.order_cycle.delete();
  earlier = requeue ? sb.model.releases_with_requeue() : sb.model.releases_with_activation();
  start = ctx.cycle + 8;
  aim = start + lag - 2 + longint'(offset);
  sb.held_flow = NoPacket;
  fork
    begin
      wait_until(start);
      repeat (burst) xbar.send(0, 1);
    end
    write_at(aim, RegQuarantineRelease, word(held));
  join
  wait_drain();
  met = (requeue ? sb.model.releases_with_requeue() : sb.model.releases_with_activation()) >
      earlier;
  $display("MEASURE release_meet %s offset %0d lag %0d flow %0d met %0b link order%s",
           requeue ? "requeue" : "activation", offset, lag, held, met, link_order());
  wait_link_settled();
  set_cap(held, BUF_FLITS);
endtask

// A release meets a requeue of flow 0 into the current list, then an activation of flow 0. The
// released flow goes ahead of the requeued flow and behind the activated one, which the
// reference model checks against the link.
task automatic test_release_meets_requeue();
  int offsets[$] = '{0, 0, -1, 1};
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  sb.model.set_fault_injection(1'b1);
  reg_write(RegScrubInterval, 0);
  reg_write(RegCtrl, 1);
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  for (int f = 0; f <= flows; f++) set_quantum(f, QUANTUM_MAX);

  for (int kind = 1; kind >= 0; kind--) begin
    bit met = 1'b0;
    for (int attempt = 0; attempt < offsets.size() && !met && ctx.errors == 0; attempt++)
      release_meet(kind[0], offsets[attempt], met);
  end
  $display("MEASURE release_meets_requeue %0d releases with a requeue, %0d with an activation",
           sb.model.releases_with_requeue(), sb.model.releases_with_activation());
  if (sb.model.releases_with_requeue() == 0)
    ctx.error("no release met a requeue into the current list");
  if (sb.model.releases_with_activation() == 0)
    ctx.error("no release met an activation into the current list");
  reg_write(RegCtrl, 0);
  check_counters();
endtask

// One release of a held flow H, due in the cycle in which X's head arrives at the scheduler while
// Y is charged for a 1-flit packet and requeued. The release must wait for the next cycle with a
// free list port. X leads the current list with Y behind it and H goes in behind Y, so exactly
// one packet of Y leaves between X and H. Y is held on parked credits with its next packet
// selected, and one credit is returned at a time. The first return times the read that follows a
// return, and the second is placed so that Y's read meets the arrival and the release.
task automatic postponed_release_attempt(output bit met);
  int held;
  int earlier;
  int x_at;
  int h_at;
  longint sent_before;
  longint credit_cycle;
  longint read_lag;
  longint meet_cycle;
  longint held_stored;
  longint limit;
  met = 1'b0;

  // a clean start, every flow stale
  reset_port(2);
  xbar.flush();
  wait_port_ready();
  reg_write(RegScrubInterval, 0);
  reg_write(RegCtrl, 1);
  for (int f = 0; f <= PostponeX; f++) set_quantum(f, QUANTUM_MAX);

  // a held flow with a packet queued
  quarantine_one_flow(held, PostponeFillFlows);
  if (held == NoPacket) return;
  wait_others_drained(held);
  if (sb.expect_queue[held].size() == 0) xbar.send(held, 1);
  wait_held_only(held);
  reg_check(RegQuarantineFlow, word(held) | 32'h8000_0000, "QUARANTINE_FLOW");
  while (rx.credit_due.size() != 0 || rx.outstanding != 0) @(posedge clk);
  held_stored = sb.held_flits(held);

  // At the proof size the held packets can leave too little room for Y's backlog and X's head.
  if (held_stored + PostponeBacklog + MAX_PKT_LEN > BUF_FLITS) begin
    $display("MEASURE release_postponed flow %0d holds %0d flits, no room for the meeting", held,
             held_stored);
    sb.held_flow = NoPacket;
    return;
  end

  // Y uses up every credit and waits with its next packet selected
  sb.order_flow.delete();
  sb.order_length.delete();
  sb.order_cycle.delete();
  earlier = sb.model.releases_postponed();
  sent_before = rx.flits;
  rx.credit_delay = CreditParked;
  repeat (LINK_CREDITS + PostponeBacklog) xbar.send(PostponeY, 1);
  limit = ctx.cycle + RecoveryWait;
  while (!(only_flow_pending(held) && rx.acked >= rx.tx_new) && ctx.cycle < limit)
    @(posedge clk);
  wait_cycles(8);
  if (rx.flits - sent_before != longint'(LINK_CREDITS))
    ctx.error($sformatf("%0d flits sent on %0d credits", rx.flits - sent_before, LINK_CREDITS));

  // the read that follows a credit return
  credit_cycle = ctx.cycle + 4;
  rx.credit_due[0] = credit_cycle;
  while (sb.order_flow.size() <= LINK_CREDITS && ctx.cycle < credit_cycle + 40) @(posedge clk);
  if (sb.order_flow.size() <= LINK_CREDITS) begin
    ctx.error("no flit left on a returned credit");
    rx.credit_delay = 1;
    return;
  end
  read_lag = sb.order_cycle[LINK_CREDITS] - 3 - credit_cycle;

  // the meeting, with X's head and the release write completing 2 cycles ahead of it
  meet_cycle = ctx.cycle + 12;
  rx.credit_due[0] = meet_cycle - read_lag;
  sb.held_flow = NoPacket;
  fork
    begin
      wait_until(meet_cycle - 4);
      xbar.send(PostponeX, 1);
    end
    write_at(meet_cycle - 2, RegQuarantineRelease, word(held));
  join
  wait_cycles(8);
  if (xbar.head_transfer_cycle != meet_cycle - 2)
    $display("%0d head of flow %0d transferred in cycle %0d, planned for %0d", ctx.cycle,
             PostponeX, xbar.head_transfer_cycle, meet_cycle - 2);
  foreach (rx.credit_due[i]) rx.credit_due[i] = ctx.cycle;
  rx.credit_delay = 1;
  reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
  wait_drain();
  met = sb.model.releases_postponed() > earlier;

  // X, one packet of Y, then H
  x_at = sb.order_find(PostponeX, 0);
  h_at = sb.order_find(held, 0);
  $display("MEASURE release_postponed flow %0d held %0d flits, read lag %0d, met %0b, from X: %s",
           held, held_stored, read_lag, met, flows_since((x_at > 2) ? x_at - 2 : 0));
  if (met && (x_at == NoPacket || h_at != x_at + 2 || sb.order_flow[x_at+1] != PostponeY))
    ctx.error($sformatf("flow %0d released in the cycle of the arrival of flow %0d: link order%s",
                        held, PostponeX, link_order()));
  if (sb.expect_queue[held].size() != 0)
    ctx.error($sformatf("%0d packets of the released flow %0d never left",
                        sb.expect_queue[held].size(), held));
  wait_link_settled();
  set_cap(held, BUF_FLITS);
endtask

// A release due in a cycle in which an arrival activates an idle flow and a charge requeues a
// backlogged one waits for a free list port. The reference model counts the cycles in which a
// due release waits and checks the link order that follows.
task automatic test_release_postponed();
  bit met = 1'b0;
  sb.model.set_fault_injection(1'b1);
  rx.ack_interval = 1;
  for (int attempt = 0; attempt < 8 && !met && ctx.errors == 0; attempt++)
    postponed_release_attempt(met);
  $display("MEASURE release_postponed %0d cycles with a due release waiting, cover point hit %0d",
           sb.model.releases_postponed(), dut.u_cover.release_postponed_hits);
  if (!met) ctx.error("no due release met an activation and a requeue in its cycle");
  if (dut.u_cover.release_postponed_hits == 0)
    ctx.error("cover point c_release_postponed not hit");
  reg_write(RegCtrl, 0);
  check_counters();
endtask

// The idle flow's entry is damaged in both the credit and the EC RAM, so the selection, the
// activation or the aging sweep may be the first check to read it. The entry must name one.
task automatic check_credit_fault_entry(int flow);
  logic [31:0] value;
  pop_log_entry(ERR_FLOWTAB_PARITY, value);
  if (value != 0 && (value[4+:FLOW_W] != flow_t'(flow) || !(value[31:16] inside {1, 2, 4})))
    ctx.error($sformatf("error log entry %s, expected flow %0d checked in one place",
                        log_value_text(value), flow));
endtask

// The credit word of an idle flow is damaged in the flow table. Its next activation is not
// fresh, so the word is used and the flow must get a fresh quantum (C = phi, EC = RC) even with
// the hold set. A first packet of quantum - 1 flits leaves EC = RC, one of a whole quantum
// leaves EC one round ahead, which the fresh quantum brings back to RC.
task automatic test_flowtab_parity(bit ahead);
  int damaged_flows[2] = '{1, 0};
  int other_flow = 2;
  int blocker_flow = 3;
  int quantum = ahead ? QUANTUM_MIN : QUANTUM_MIN + 3;
  int length = ahead ? quantum : quantum - 1;
  reg_write(RegCtrl, 1);
  reg_write(RegIrqEnable, word(1 << IRQ_FLOWTAB));
  set_quantum(other_flow, quantum);
  foreach (damaged_flows[round]) begin
    int flow = damaged_flows[round];
    set_quantum(flow, quantum);
    xbar.send(flow, length);
    wait_crossbar_idle();
    wait_drain();
    sb.model.note_credit_fault(flow);
    dut.u_flowtab.u_credit_ram.flip_bit(flow, round);
    dut.u_flowtab.u_ec_ram.flip_bit(flow, RC_W + 1 + round);
    dut.u_alist.damage_words(flow, 1'b1, 1'b0);
    sb.expected_count[CntFlowtabParity]++;

    // both flows backlogged behind a packet that holds the link, in 1-flit packets
    freeze_link(blocker_flow);
    for (int k = 0; k < quantum + 2; k++) begin
      xbar.send(flow, 1);
      xbar.send(other_flow, 1);
    end
    thaw_link();
    wait_crossbar_idle();
    wait_drain();
    wait_link_settled();
    check_credit_fault_entry(flow);
    reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
  end
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  check_irq_bit(IRQ_FLOWTAB, "FLOWTAB");
  reg_write(RegCtrl, 0);
  check_counters();
endtask

function automatic int charge_rounds(int credit, int flits, int quantum);
  return (credit - flits <= 0) ? 1 + (flits - credit) / quantum : 0;
endfunction

function automatic string flows_since(int first);
  string text = "";
  for (int i = first; i < sb.order_flow.size(); i++)
    text = {text, $sformatf("%s%0d/%0d", i == first ? "" : " ", sb.order_flow[i],
                            sb.order_length[i])};
  return text;
endfunction

// a clean start, and RC moved on by a random number of rounds
task automatic far_list_start(int quantum, int credit_a, int credit_b);
  reset_port(2);
  xbar.flush();
  wait_port_ready();
  reg_write(RegScrubInterval, 0);
  set_quantum(FarA, quantum);
  set_quantum(FarB, quantum);
  set_quantum(FarAdvance, quantum);
  if (chance(50)) begin
    xbar.send(FarAdvance, random_range(quantum, MAX_PKT_LEN));
    xbar.send(FarAdvance, 1);
    wait_drain();
  end

  // credit 1 without a fresh quantum at the next activation
  if (credit_b == 1) xbar.send(FarB, quantum - 1);
  if (credit_a == 1) xbar.send(FarA, quantum - 1);
  wait_drain();
endtask

// B and A queued behind the blocker, each with a short packet after its first
task automatic far_list_queue(int length_b, output tb_packet packet_a);
  freeze_link(FarBlocker);
  packet_a = xbar.new_packet(FarA, MAX_PKT_LEN);
  xbar.send(FarB, length_b);
  xbar.queue_packet(packet_a);
  xbar.send(FarB, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
  xbar.send(FarA, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
endtask

// a double-bit fault in the entry that took the watched flit of A
function automatic void damage_watched_flit(int fault_flit);
  if (watch_entry < 0) begin
    ctx.error($sformatf("flit %0d of flow %0d never reached the buffer RAM", fault_flit, FarA));
    watch_armed = 1'b0;
  end else begin
    flip_two_bits(watch_entry);
    sb.ecc_ends_allowed = 1;
  end
endfunction

// One attempt at a fresh end of flow A with the current list left empty and flow B the distance
// ahead. Both flows are queued behind a blocker on a held link, B first. B's first packet is
// charged into list RC + distance, then A's first packet ends in a fresh quantum, either by a
// double-bit error or by a damaged phi, and A must come back into list RC ahead of B. A's
// credit and the end are chosen so that the charge would have sent A at least as far as B.
task automatic far_list_attempt(int distance, bit phi_fault);
  int quantum = QUANTUM_MIN;
  int credit_b = (distance * quantum <= MAX_PKT_LEN) ? quantum : 1;
  int length_b = credit_b + (distance - 1) * quantum + 3;
  int credit_a = quantum;
  int fault_flit = FarFaultFlit;
  int first_order;
  int ends_before = sb.ecc_ends_seen;
  tb_packet packet_a;

  if (length_b > credit_b + distance * quantum - 1) length_b = credit_b + distance * quantum - 1;
  if (length_b > MAX_PKT_LEN) length_b = MAX_PKT_LEN;
  if (phi_fault) begin
    if (charge_rounds(quantum, MAX_PKT_LEN, quantum) < distance) credit_a = 1;
  end else begin
    while (fault_flit < MAX_PKT_LEN - 2 &&
           charge_rounds(credit_a, fault_flit + 1, quantum) < distance)
      fault_flit++;
    if (charge_rounds(credit_a, fault_flit + 1, quantum) < distance) begin
      credit_a = 1;
      fault_flit = FarFaultFlit;
      while (fault_flit < MAX_PKT_LEN - 2 &&
             charge_rounds(credit_a, fault_flit + 1, quantum) < distance)
        fault_flit++;
    end
  end
  if (charge_rounds(credit_b, length_b, quantum) != distance)
    ctx.error($sformatf("%0d flits from credit %0d do not reach list RC+%0d", length_b, credit_b,
                        distance));

  far_list_start(quantum, credit_a, credit_b);

  first_order = sb.order_flow.size();
  far_list_queue(length_b, packet_a);
  if (!phi_fault) begin
    watch_data  = packet_a.data[fault_flit-1];
    watch_entry = -1;
    watch_armed = 1'b1;
  end
  wait_crossbar_idle();
  wait_cycles(8);

  if (phi_fault) begin
    dut.u_flowtab.u_phi_ram.flip_bit(FarA, 0);
    dut.u_flowtab.u_phi_release_ram.flip_bit(FarA, 0);
    dut.u_alist.damage_words(FarA, 1'b0, 1'b1);
    dut.u_ebrr.damage_service(FarA);
    sb.model.note_phi_fault(FarA);
    sb.expected_count[CntFlowtabParity]++;
  end else begin
    damage_watched_flit(fault_flit);
  end
  $display("%0d far list RC+%0d, %s: B sends %0d from C %0d, A sends %0d from C %0d%s", ctx.cycle,
           distance, phi_fault ? "damaged phi" : "double-bit error", length_b, credit_b,
           MAX_PKT_LEN, credit_a,
           phi_fault ? "" : $sformatf(", flit %0d damaged", fault_flit));

  thaw_link();
  wait_drain();
  while (sb.ecc_end_next) @(posedge clk);
  sb.ecc_ends_allowed = 0;
  wait_link_settled();
  $display("MEASURE far_list RC+%0d packets flow/length: %s", distance, flows_since(first_order));
  if (phi_fault) begin
    find_log_entry(ERR_FLOWTAB_PARITY, FarA, 1);
  end else begin
    if (sb.ecc_ends_seen == ends_before)
      ctx.error($sformatf("no packet ended by the double-bit error for list RC+%0d", distance));
    find_log_entry(ERR_ECC_UNCORRECTABLE, FarA, watch_entry, bank_low_address(watch_entry));
  end
  check_counters();
endtask

// every distance that one charge can reach from a credit of 1, at least once each
task automatic test_far_list(bit phi_fault);
  int farthest = 1 + (MAX_PKT_LEN - 1) / QUANTUM_MIN;
  if (farthest > NUM_LISTS - 1) farthest = NUM_LISTS - 1;
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  for (int distance = 1; distance <= farthest; distance++) begin
    int found = sb.model.far_end_count(distance);
    for (int attempt = 0; attempt < FarAttempts && sb.model.far_end_count(distance) == found;
         attempt++)
      far_list_attempt(distance, phi_fault);
    $display("MEASURE far_list RC+%0d cases %0d: %s", distance,
             sb.model.far_end_count(distance) - found, sb.model.far_end_text);
    if (sb.model.far_end_count(distance) == found)
      ctx.error($sformatf("no fresh end with the next list at RC+%0d in %0d attempts", distance,
                          FarAttempts));
  end
endtask

// As far_list_attempt, with flit k of A's first packet damaged and credits for exactly the reads
// up to flit k, so flit k + 1 is not read in the cycle after flit k and flit k ends the packet.
// The charge for k flits would send A at least as far as B.
task automatic ecc_end_far_attempt(int distance, output bit at_flit);
  int quantum = QUANTUM_MIN;
  int credit_b = (distance * quantum <= MAX_PKT_LEN) ? quantum : 1;
  int length_b = credit_b + (distance - 1) * quantum + 3;
  int credit_a = quantum;
  int fault_flit = FarFaultFlit;
  int blocker_length = (LINK_CREDITS < MAX_PKT_LEN) ? LINK_CREDITS + MAX_PKT_LEN / 4 :
      MAX_PKT_LEN;
  int first_order;
  int a_at = NoPacket;
  int ends_before = sb.ecc_ends_seen;
  int reads;
  longint sent_before;
  longint limit;
  tb_packet packet_a;
  at_flit = 1'b0;

  if (length_b > credit_b + distance * quantum - 1) length_b = credit_b + distance * quantum - 1;
  if (length_b > MAX_PKT_LEN) length_b = MAX_PKT_LEN;
  while (fault_flit < MAX_PKT_LEN - 1 && charge_rounds(credit_a, fault_flit, quantum) < distance)
    fault_flit++;
  if (charge_rounds(credit_a, fault_flit, quantum) < distance) begin
    credit_a = 1;
    fault_flit = FarFaultFlit;
    while (fault_flit < MAX_PKT_LEN - 1 &&
           charge_rounds(credit_a, fault_flit, quantum) < distance)
      fault_flit++;
  end
  if (charge_rounds(credit_b, length_b, quantum) != distance ||
      charge_rounds(credit_a, fault_flit, quantum) < distance)
    ctx.error($sformatf("B's %0d flits from C %0d or A's %0d from C %0d do not reach list RC+%0d",
                        length_b, credit_b, fault_flit, credit_a, distance));

  far_list_start(quantum, credit_a, credit_b);
  while (rx.credit_due.size() != 0 || rx.outstanding != 0) @(posedge clk);

  // the blocker takes every credit, B and A queue behind it
  first_order = sb.order_flow.size();
  sent_before = rx.flits;
  far_list_queue(length_b, packet_a);
  watch_data  = packet_a.data[fault_flit-1];
  watch_entry = -1;
  watch_armed = 1'b1;
  wait_crossbar_idle();
  wait_cycles(8);
  if (rx.flits - sent_before != longint'(LINK_CREDITS))
    ctx.error($sformatf("%0d flits of the blocker sent on %0d credits", rx.flits - sent_before,
                        LINK_CREDITS));
  damage_watched_flit(fault_flit);
  reads = blocker_length - int'(rx.flits - sent_before) + length_b + fault_flit;
  $display("%0d far list RC+%0d: B sends %0d from C %0d, A flit %0d damaged from C %0d, %0d read",
           ctx.cycle, distance, length_b, credit_b, fault_flit, credit_a, reads);

  // Credits are released one by one from the front of the receiver's queue, for exactly the
  // reads up to the damaged flit. Those of later flits stay parked until the end has left.
  limit = ctx.cycle + RecoveryWait;
  rx.credit_delay = CreditParked;
  foreach (rx.credit_due[i]) rx.credit_due[i] = ctx.cycle + longint'(CreditParked);
  rx.hold = 1'b0;
  while (reads > 0 && ctx.cycle < limit) begin
    foreach (rx.credit_due[i]) begin
      if (reads > 0 && rx.credit_due[i] > ctx.cycle + longint'(CreditParked / 2)) begin
        rx.credit_due[i] = ctx.cycle;
        reads--;
      end
    end
    @(posedge clk);
  end
  while (sb.ecc_ends_seen == ends_before && ctx.cycle < limit) @(posedge clk);
  wait_cycles(16);
  foreach (rx.credit_due[i]) rx.credit_due[i] = ctx.cycle;
  rx.credit_delay = 1;

  wait_drain();
  while (sb.ecc_end_next) @(posedge clk);
  sb.ecc_ends_allowed = 0;
  wait_link_settled();
  for (int i = first_order; i < sb.order_flow.size() && a_at == NoPacket; i++)
    if (sb.order_flow[i] == FarA) a_at = i;
  at_flit = a_at != NoPacket && sb.order_length[a_at] == fault_flit;
  $display("MEASURE ecc_end_far_list RC+%0d packets flow/length: %s", distance,
           flows_since(first_order));
  if (sb.ecc_ends_seen == ends_before)
    ctx.error($sformatf("no packet ended by the double-bit error for list RC+%0d", distance));
  else if (!at_flit)
    ctx.error($sformatf("flow %0d's packet ended after %0d flits, not at damaged flit %0d", FarA,
                        a_at == NoPacket ? 0 : sb.order_length[a_at], fault_flit));
  find_log_entry(ERR_ECC_UNCORRECTABLE, FarA, watch_entry, bank_low_address(watch_entry));
  check_counters();
endtask

// every distance that one charge of k flits can reach, at least once each
task automatic test_ecc_end_far_list();
  int farthest = 1 + (MAX_PKT_LEN - 2) / QUANTUM_MIN;
  sb.model.set_fault_injection(1'b1);
  if (farthest > NUM_LISTS - 1) farthest = NUM_LISTS - 1;
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  for (int distance = 1; distance <= farthest; distance++) begin
    int found = sb.model.far_end_count(distance);
    bit at_flit = 1'b0;
    for (int attempt = 0;
         attempt < FarAttempts && !(at_flit && sb.model.far_end_count(distance) > found);
         attempt++)
      ecc_end_far_attempt(distance, at_flit);
    $display("MEASURE ecc_end_far_list RC+%0d cases %0d: %s", distance,
             sb.model.far_end_count(distance) - found, sb.model.far_end_text);
    if (sb.model.far_end_count(distance) == found)
      ctx.error($sformatf("no end at the damaged flit with the next list at RC+%0d in %0d tries",
                          distance, FarAttempts));
  end
  $display("MEASURE ecc_end_far_list cover point hit %0d times", dut.u_cover.ecc_end_far_hits);
  if (dut.u_cover.ecc_end_far_hits == 0) ctx.error("cover point c_ecc_end_far_list not hit");
endtask
