task automatic xoff_traffic(int rounds);
  for (int r = 0; r < rounds; r++) begin
    freeze_link(0);
    for (int i = 0; i < 24; i++) xbar.send(1 + (i % 3), random_range(1, max_length(4)));
    wait_cycles(random_range(40, 120));
    rx.hold = 1'b0;
    wait_cycles(random_range(10, 60));
  end
  wait_crossbar_idle();
  wait_drain();
endtask

task automatic test_xoff();
  logic [31:0] value;
  set_caps(0, 4, max_length(8));
  xbar.obey_xoff = 1'b1;
  xoff_traffic(12);
  reg_read(counter_addr(CntDiscardXoff), value);
  if (value != 0) ctx.error($sformatf("%0d discards of a crossbar that obeys xoff", value));
  check_counters();
  xbar.obey_xoff = 1'b0;
  xoff_traffic(12);
  if (sb.expected_count[CntDiscardXoff] == 0) ctx.error("no head was sent against xoff");
  $display("heads discarded for xoff: %0d", sb.expected_count[CntDiscardXoff]);
  check_counters();
  xbar.obey_xoff = 1'b1;
endtask

task automatic test_xoff_held();
  int target = 1;
  int filler = 2;
  int tries = 0;
  freeze_link(0);
  xbar.send(target, max_length(4));
  wait_crossbar_idle();
  while (tries < 40) begin
    xbar.send(filler, MAX_PKT_LEN);
    filler = (filler + 1 < NUM_FLOWS) ? filler + 1 : 2;
    wait_crossbar_idle();
    wait_cycles(6);
    tries++;
    if (!xbar_ready) break;
  end
  xbar.send(target, max_length(3));
  wait_cycles(20);
  if (!(xbar_valid && !xbar_ready)) ctx.error("the head was not held by backpressure");
  set_cap(target, 1);
  wait_cycles(NUM_FLOWS + 8);
  if (!xbar_xoff[target]) ctx.error("xoff did not rise while the head was held");
  if (!(xbar_valid && !xbar_ready)) ctx.error("the head was not held until xoff rose");
  rx.hold = 1'b0;
  wait_drain();
  if (sb.expected_count[CntDiscardXoff] != 0) ctx.error("the held head was predicted as discarded");
  set_cap(target, BUF_FLITS);
  check_counters();
endtask

task automatic test_registers();
  logic [31:0] value;
  logic [15:0] unmapped[$] = '{
      16'h000C,
      16'h0018,
      16'h001C,
      16'h0038,
      16'h004C,
      16'h0080,
      counter_addr(NUM_COUNTERS),
      16'h0FFC,
      16'h0002,
      16'h0025,
      16'h1003,
      quantum_addr(NUM_FLOWS),
      16'hFFFC,
      16'h0020,
      cap_addr(NUM_FLOWS),
      16'h2002,
      16'h2FFC,
      16'h3000
  };
  int cap_flows[$] = '{0, 1, NUM_FLOWS / 2, NUM_FLOWS - 1};

  // reset values
  reg_check(RegId, IdValue, "ID");
  reg_check(RegCtrl, 0, "CTRL");
  reg_check(RegStatus, 0, "STATUS");
  reg_check(RegIrqStatus, 0, "IRQ_STATUS");
  reg_check(RegIrqEnable, 0, "IRQ_ENABLE");
  foreach (cap_flows[i]) reg_check(cap_addr(cap_flows[i]), BUF_FLITS, "CAP");
  reg_check(RegMaxPktLen, MAX_PKT_LEN, "MAX_PKT_LEN");
  reg_check(RegStallLimit, STALL_LIMIT_RESET, "STALL_LIMIT");
  reg_check(RegReplayTimeout, REPLAY_TIMEOUT_RESET, "REPLAY_TIMEOUT");
  reg_check(RegScrubInterval, SCRUB_INTERVAL_RESET, "SCRUB_INTERVAL");
  reg_check(RegNakLimit, NAK_LIMIT_RESET, "NAK_LIMIT");
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  reg_check(RegErrlogPop, 0, "ERRLOG_POP");
  reg_check(RegErrlogCtrl, 0, "ERRLOG_CTRL");
  reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
  reg_check(RegQuarantineRelease, 0, "QUARANTINE_RELEASE");
  for (int i = 0; i < NUM_COUNTERS; i++) reg_check(counter_addr(i), 0, "COUNTER");
  for (int i = 0; i < 8; i++) begin
    int flow = (i < 4) ? i : random_range(0, NUM_FLOWS - 1);
    reg_check(quantum_addr(flow), QUANTUM_RESET, "QUANTUM");
  end

  // read and write
  reg_write(RegCtrl, 1);
  reg_check(RegCtrl, 1, "CTRL");
  reg_write(RegCtrl, 0);
  reg_write(RegIrqEnable, 32'hA5);
  reg_check(RegIrqEnable, 32'hA5, "IRQ_ENABLE");
  reg_write(RegIrqEnable, 0);
  set_caps(0, NUM_FLOWS, 0);
  reg_check(cap_addr(NUM_FLOWS - 1), 0, "CAP");
  if (xbar_xoff !== '1) ctx.error("a cap of 0 did not raise every xoff");
  set_caps(0, NUM_FLOWS, BUF_FLITS);
  reg_check(cap_addr(0), BUF_FLITS, "CAP");
  if (xbar_xoff !== '0) ctx.error("xoff still high after the cap was raised");
  reg_write(RegMaxPktLen, 1);
  reg_check(RegMaxPktLen, 1, "MAX_PKT_LEN");
  reg_write(RegMaxPktLen, MAX_PKT_LEN);
  reg_write(RegStallLimit, 32'hBEEF);
  reg_check(RegStallLimit, 32'hBEEF, "STALL_LIMIT");
  reg_write(RegReplayTimeout, 32'h1234);
  reg_check(RegReplayTimeout, 32'h1234, "REPLAY_TIMEOUT");
  reg_write(RegReplayTimeout, 63, 1'b1);
  reg_write(RegReplayTimeout, 1, 1'b1);
  reg_check(RegReplayTimeout, 32'h1234, "REPLAY_TIMEOUT");
  reg_write(RegReplayTimeout, 0);
  reg_check(RegReplayTimeout, 0, "REPLAY_TIMEOUT");
  reg_write(RegReplayTimeout, 64);
  reg_check(RegReplayTimeout, 64, "REPLAY_TIMEOUT");
  reg_write(RegReplayTimeout, REPLAY_TIMEOUT_RESET);
  reg_write(RegScrubInterval, 0);
  reg_check(RegScrubInterval, 0, "SCRUB_INTERVAL");
  reg_write(RegNakLimit, 32'h3C);
  reg_check(RegNakLimit, 32'h3C, "NAK_LIMIT");
  for (int i = 0; i < 6; i++) begin
    int flow = (i == 0) ? NUM_FLOWS - 1 : random_range(0, NUM_FLOWS - 1);
    int quantum = (i == 1) ? QUANTUM_MIN : (i == 2) ? QUANTUM_MAX : random_range(
        QUANTUM_MIN, QUANTUM_MAX
    );
    set_quantum(flow, quantum);
    reg_check(quantum_addr(flow), word(quantum), "QUANTUM");
  end

  // read-only registers ignore writes
  reg_write(RegId, 32'hFFFF_FFFF);
  reg_check(RegId, IdValue, "ID");
  reg_write(RegStatus, 32'hFFFF_FFFF);
  reg_check(RegStatus, 0, "STATUS");
  reg_write(RegErrlogEntry, 32'hFFFF_FFFF);
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  reg_write(RegQuarantineFlow, 32'hFFFF_FFFF);
  reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");

  // releasing a flow that is not held does nothing, a number past the last flow is refused
  reg_write(RegQuarantineRelease, word(NUM_FLOWS - 1));
  reg_write(RegQuarantineRelease, word(NUM_FLOWS), 1'b1);
  reg_write(RegQuarantineRelease, 32'h8000_0000, 1'b1);

  // out of range values keep the register
  set_cap(5 % NUM_FLOWS, BUF_FLITS / 2);
  reg_write(cap_addr(5 % NUM_FLOWS), BUF_FLITS + 1, 1'b1);
  reg_write(cap_addr(5 % NUM_FLOWS), 32'h8000_0000 | word(BUF_FLITS / 2), 1'b1);
  reg_check(cap_addr(5 % NUM_FLOWS), BUF_FLITS / 2, "CAP");
  reg_write(RegMaxPktLen, 0, 1'b1);
  reg_write(RegMaxPktLen, MAX_PKT_LEN + 1, 1'b1);
  reg_write(RegMaxPktLen, 32'h0001_0001, 1'b1);
  reg_check(RegMaxPktLen, MAX_PKT_LEN, "MAX_PKT_LEN");
  set_quantum(7 % NUM_FLOWS, QUANTUM_MIN + 1);
  reg_write(quantum_addr(7 % NUM_FLOWS), QUANTUM_MIN - 1, 1'b1);
  reg_write(quantum_addr(7 % NUM_FLOWS), QUANTUM_MAX + 1, 1'b1);
  reg_write(quantum_addr(7 % NUM_FLOWS), 32'h1000_0000 | QUANTUM_MIN, 1'b1);
  reg_write(quantum_addr(7 % NUM_FLOWS), 0, 1'b1);
  reg_check(quantum_addr(7 % NUM_FLOWS), QUANTUM_MIN + 1, "QUANTUM");
  set_cap(5 % NUM_FLOWS, BUF_FLITS);

  // unmapped addresses
  foreach (unmapped[i]) begin
    reg_write(unmapped[i], $urandom, 1'b1);
    reg_read(unmapped[i], value, 1'b1);
    if (value !== 0) ctx.error($sformatf("unmapped %04h reads %08h", unmapped[i], value));
  end

  // counters count and clear on write
  for (int i = 0; i < 5; i++) xbar.send(1, 2);
  wait_drain();
  check_counters();
  reg_write(counter_addr(CntFlitIn), $urandom);
  reg_write(counter_addr(CntFlitSent), 0);
  sb.expected_count[CntFlitIn]   = 0;
  sb.expected_count[CntFlitSent] = 0;
  check_counters();

  // cleared under traffic, a clear may act from the first access cycle on
  for (int i = 0; i < 200; i++) xbar.send(2, 1);
  wait_cycles(60);
  reg_write(counter_addr(CntFlitSent), 0);
  sb.expected_count[CntFlitSent] = 0;
  wait_drain();
  sb.count_known[CntFlitSent] = 1'b0;
  check_counters();
  sb.count_known[CntFlitSent] = 1'b1;
  reg_read(counter_addr(CntFlitSent), value);
  if (longint'(value) < sb.expected_count[CntFlitSent] ||
      longint'(value) > sb.expected_count[CntFlitSent] + 1)
    ctx.error($sformatf(
              "COUNTER[%0d] cleared under traffic reads %0d, expected %0d",
              CntFlitSent,
              value,
              sb.expected_count[CntFlitSent]
              ));
  sb.expected_count[CntFlitSent] = longint'(value);

  // error log, status, irq and W1C
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS) | word(1 << IRQ_ERRLOG_OVERFLOW));
  for (int i = 0; i < ERRLOG_DEPTH + 2; i++) begin
    tb_packet packet = xbar.new_packet(0, 1);
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(i % NUM_FLOWS, 1);
  end
  wait_drain();
  wait_cycles(2);
  reg_read(RegStatus, value);
  if (value[12:8] != 5'(unsigned'(ERRLOG_DEPTH)) || !value[16])
    ctx.error($sformatf(
              "STATUS %08h after %0d errors, log of %0d", value, ERRLOG_DEPTH + 2, ERRLOG_DEPTH));
  reg_read(RegIrqStatus, value);
  if (value != (word(1 << IRQ_INGRESS) | word(1 << IRQ_ERRLOG_OVERFLOW)))
    ctx.error($sformatf("IRQ_STATUS %08h", value));
  if (irq !== 1'b1) ctx.error("irq low with enabled status bits");
  reg_write(RegIrqStatus, word(1 << IRQ_INGRESS));
  reg_check(RegIrqStatus, word(1 << IRQ_ERRLOG_OVERFLOW), "IRQ_STATUS");
  if (irq !== 1'b1) ctx.error("irq low with the overflow bit set");
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
  wait_cycles(2);
  if (irq !== 1'b0) ctx.error("irq high with no enabled status bit");
  reg_write(RegErrlogCtrl, 1);
  reg_read(RegStatus, value);
  if (value[16]) ctx.error("overflow flag not cleared by ERRLOG_CTRL");
  for (int i = 0; i < ERRLOG_DEPTH; i++) check_log_entry(ERR_HEADLESS, -1, 0);
  reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  reg_check(RegStatus, 0, "STATUS");
  reg_write(RegIrqStatus, 32'hFF);
  reg_check(RegIrqStatus, 0, "IRQ_STATUS");
  check_counters();
endtask

// xbar_xoff[flow] in cycles w+1 and w+2 of a cap write that completed in w
task automatic check_cap_edge(int flow, bit old_value, bit new_value);
  @(negedge clk);
  if (xbar_xoff[flow] !== old_value)
    ctx.error($sformatf("xoff[%0d] %0b in the cycle after the cap write, expected %0b", flow,
                        xbar_xoff[flow], old_value));
  @(negedge clk);
  if (xbar_xoff[flow] !== new_value)
    ctx.error($sformatf("xoff[%0d] %0b two cycles after the cap write, expected %0b", flow,
                        xbar_xoff[flow], new_value));
endtask

function automatic bit others_xoff_low(int first, int second);
  for (int f = 0; f < NUM_FLOWS; f++)
    if (f != first && f != second && xbar_xoff[f]) return 1'b0;
  return 1'b1;
endfunction

// a small and a large cap under one load, the link held until the crossbar stops
task automatic test_cap_pair();
  int flows[2] = '{1, 2};
  int caps[2];
  longint most[2] = '{0, 0};
  bit seen_high[2] = '{1'b0, 1'b0};
  longint bound = longint'((XOFF_LAG + 4) * MAX_PKT_LEN);
  caps[0] = (BUF_FLITS / 64 > 2) ? BUF_FLITS / 64 : 2;
  caps[1] = BUF_FLITS / 2;
  foreach (flows[i]) set_cap(flows[i], caps[i]);
  xbar.obey_xoff = 1'b1;
  rx.credit_delay = 1;
  for (int round = 0; round < 3; round++) begin
    longint transfers = xbar.transfers;
    int idle = 0;
    rx.hold = 1'b1;
    while (idle < 64) begin
      foreach (flows[i])
        if (xbar.flow_pending[flows[i]] < 4) xbar.send(flows[i], random_range(1, max_length(32)));
      @(posedge clk);
      foreach (flows[i]) begin
        if (sb.held_flits(flows[i]) > most[i]) most[i] = sb.held_flits(flows[i]);
        if (xbar_xoff[flows[i]]) seen_high[i] = 1'b1;
      end
      idle = (xbar.transfers == transfers) ? idle + 1 : 0;
      transfers = xbar.transfers;
    end
    foreach (flows[i]) begin
      $display("MEASURE cap_pair round %0d flow %0d cap %0d holds %0d", round, flows[i], caps[i],
               sb.held_flits(flows[i]));
      if (xbar_xoff[flows[i]] !== (sb.held_flits(flows[i]) >= longint'(caps[i])))
        ctx.error($sformatf("xoff[%0d] %0b with %0d flits held, cap %0d", flows[i],
                            xbar_xoff[flows[i]], sb.held_flits(flows[i]), caps[i]));
    end
    if (!others_xoff_low(flows[0], flows[1])) ctx.error("xoff high for a flow that holds nothing");

    // the load goes on while the link drains
    rx.hold = 1'b0;
    for (int k = 0; k < 40 * MAX_PKT_LEN; k++) begin
      foreach (flows[i])
        if (xbar.flow_pending[flows[i]] < 4) xbar.send(flows[i], random_range(1, max_length(32)));
      @(posedge clk);
      foreach (flows[i]) if (sb.held_flits(flows[i]) > most[i]) most[i] = sb.held_flits(flows[i]);
    end
  end
  wait_crossbar_idle();
  wait_drain();
  foreach (flows[i]) begin
    $display("MEASURE cap_pair flow %0d cap %0d most held %0d", flows[i], caps[i], most[i]);
    if (!seen_high[i]) ctx.error($sformatf("xoff[%0d] never rose, cap %0d", flows[i], caps[i]));
    if (most[i] > longint'(caps[i]) + bound)
      ctx.error($sformatf("flow %0d held %0d flits, cap %0d", flows[i], most[i], caps[i]));
  end
  foreach (flows[i]) set_cap(flows[i], BUF_FLITS);
  check_counters();
endtask

// caps of the loaded flows rewritten during traffic, now and then out of range or 0
task automatic cap_writer(int first, int flows);
  while (!writer_stop) begin
    int flow = first + random_range(0, flows - 1);
    wait_cycles(random_range(2, 40));
    if (chance(10)) reg_write(cap_addr(flow), word(BUF_FLITS + random_range(1, 8)), 1'b1);
    else if (chance(15)) set_cap(flow, 0);
    else set_cap(flow, random_range(1, chance(50) ? MAX_PKT_LEN : BUF_FLITS));
  end
endtask

task automatic test_cap_random();
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS : 8;
  int first = random_range(0, NUM_FLOWS - flows);
  int packets = (NUM_FLOWS < 64) ? 300 : 400;
  xbar.gap_percent = random_range(0, 20);
  rx.credit_delay = random_range(1, 20);
  rx.stall_permille = random_range(0, 8);
  writer_stop = 1'b0;
  fork
    begin
      for (int i = 0; i < packets; i++) begin
        if (i % 40 == 0) xbar.obey_xoff = chance(70);
        xbar.send(first + random_range(0, flows - 1), random_length());
        if (xbar.pending.size() > 32) wait_pending(16);
      end
      writer_stop = 1'b1;
    end
    cap_writer(first, flows);
  join
  xbar.obey_xoff = 1'b1;
  set_caps(first, flows, BUF_FLITS);
  wait_crossbar_idle();
  rx.stall_permille = 0;
  wait_drain();
  wait_link_settled();
  $display("MEASURE cap_random heads discarded for xoff: %0d", sb.expected_count[CntDiscardXoff]);
  check_counters();
endtask

// a cap lowered below the count with stored packets and an open one, none of them lost
task automatic test_cap_lower();
  int flow = 1;
  int length = max_length(16);
  int low_cap = max_length(8) / 2;
  tb_packet packet;
  freeze_link(0);
  for (int i = 0; i < 2; i++) xbar.send(flow, length);
  packet = xbar.new_packet(flow, length);
  xbar.pause_serial = packet.serial;
  xbar.pause_index = length / 2;
  xbar.queue_packet(packet);
  while (!(xbar.paused() && !xbar_valid)) @(posedge clk);
  wait_cycles(8);
  if (xbar_xoff[flow]) ctx.error($sformatf("xoff[%0d] high before the cap was lowered", flow));
  set_cap(flow, low_cap);
  check_cap_edge(flow, 1'b0, sb.held_flits(flow) >= longint'(low_cap));

  // the open packet ends, the next one waits for the count to fall
  xbar.pause_serial = -1;
  xbar.send(flow, length);
  xbar.send(2 % NUM_FLOWS, length);
  wait_cycles(40);
  if (!xbar_xoff[flow]) ctx.error($sformatf("xoff[%0d] fell while the link was held", flow));
  if (xbar.flow_pending[flow] == 0)
    ctx.error($sformatf("a head of flow %0d went against its xoff", flow));
  rx.hold = 1'b0;
  wait_crossbar_idle();
  wait_drain();
  if (sb.expected_count[CntDiscardXoff] != 0)
    ctx.error("a packet was discarded for the lowered cap");
  set_cap(flow, BUF_FLITS);
  check_counters();
endtask

// a cap raised while xoff is high, after a head sent against it was discarded
task automatic test_cap_raise();
  int flow = 1;
  int cap = max_length(8) / 2;
  set_cap(flow, cap);
  freeze_link(0);
  xbar.send(flow, max_length(8));
  wait_crossbar_idle();
  wait_cycles(8);
  if (!xbar_xoff[flow])
    ctx.error($sformatf("xoff[%0d] low with %0d flits, cap %0d", flow, sb.held_flits(flow), cap));
  xbar.obey_xoff = 1'b0;
  xbar.send(flow, 2);
  wait_crossbar_idle();
  xbar.obey_xoff = 1'b1;
  if (sb.expected_count[CntDiscardXoff] != 1) ctx.error("the head sent against xoff was kept");
  xbar.send(flow, max_length(4));
  wait_cycles(20);
  if (xbar.flow_pending[flow] == 0)
    ctx.error($sformatf("a head of flow %0d went against its xoff", flow));
  set_cap(flow, BUF_FLITS);
  check_cap_edge(flow, 1'b1, 1'b0);
  wait_crossbar_idle();
  rx.hold = 1'b0;
  wait_drain();
  check_counters();
endtask

// out-of-range values leave the cap and xoff as they were
task automatic test_cap_range();
  int flow = 2 % NUM_FLOWS;
  int cap = max_length(8);
  logic [31:0] values[$];
  values = '{word(BUF_FLITS + 1), 32'h0000_0800, 32'hFFFF_FFFF, 32'h8000_0000,
             32'h0001_0000 | 32'd1, 32'h0100_0000 | word(cap - 2)};
  set_cap(flow, cap);
  freeze_link(0);
  xbar.send(flow, cap - 1);
  wait_crossbar_idle();
  wait_cycles(8);
  foreach (values[i]) begin
    reg_write(cap_addr(flow), values[i], 1'b1);
    check_cap_edge(flow, 1'b0, 1'b0);
    reg_check(cap_addr(flow), word(cap), "CAP");
    reg_write(cap_addr(NUM_FLOWS - 1), values[i], 1'b1);
  end
  reg_check(cap_addr(NUM_FLOWS - 1), BUF_FLITS, "CAP");
  wait_cycles(8);
  if (xbar_xoff !== '0) ctx.error("xoff high after refused cap writes");
  rx.hold = 1'b0;
  wait_drain();
  set_cap(flow, BUF_FLITS);
  check_counters();
endtask

// writes with a byte strobe low have no effect anywhere
task automatic test_strobes();
  int flow = 5 % NUM_FLOWS;
  logic [31:0] value;
  logic [31:0] status;

  // quantum and cap
  set_quantum(flow, QUANTUM_MIN + 1);
  strobe_write(quantum_addr(flow), word(QUANTUM_MIN + 2), 4'b0011);
  strobe_write(quantum_addr(flow), word(QUANTUM_MIN + 2), 4'b0000);
  reg_check(quantum_addr(flow), word(QUANTUM_MIN + 1), "QUANTUM");
  freeze_link(0);
  xbar.send(flow, 2);
  wait_crossbar_idle();
  wait_cycles(8);
  strobe_write(cap_addr(flow), 0, 4'b0011);
  check_cap_edge(flow, 1'b0, 1'b0);
  strobe_write(cap_addr(flow), 0, 4'b1110);
  check_cap_edge(flow, 1'b0, 1'b0);
  reg_check(cap_addr(flow), BUF_FLITS, "CAP");
  rx.hold = 1'b0;
  wait_drain();

  // registers of other kinds
  strobe_write(RegCtrl, 1, 4'b0001);
  reg_check(RegCtrl, 0, "CTRL");
  strobe_write(RegMaxPktLen, 1, 4'b0111);
  reg_check(RegMaxPktLen, MAX_PKT_LEN, "MAX_PKT_LEN");
  strobe_write(RegId, 0, 4'b1000);
  strobe_write(16'h0020, 0, 4'b0001);

  // an error log entry and its interrupt bit stay
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
  begin
    tb_packet packet = xbar.new_packet(1, 1);
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(2, 1);
  end
  wait_drain();
  wait_cycles(2);
  strobe_write(RegIrqStatus, 32'hFF, 4'b0001);
  strobe_write(RegIrqStatus, 32'hFF, 4'b1110);
  reg_read(RegIrqStatus, value);
  if (!value[IRQ_INGRESS]) ctx.error("IRQ_STATUS.INGRESS cleared by a refused write");
  if (irq !== 1'b1) ctx.error("irq low after a refused IRQ_STATUS write");
  strobe_write(RegErrlogPop, 0, 4'b0111);
  reg_read(RegStatus, status);
  if (status[12:8] != 5'd1)
    ctx.error($sformatf("error log holds %0d entries after a refused pop", status[12:8]));
  check_log_entry(ERR_HEADLESS, -1, 0);
  reg_write(RegIrqStatus, 32'hFF);
  reg_check(RegIrqStatus, 0, "IRQ_STATUS");

  // the overflow flag stays
  for (int i = 0; i < ERRLOG_DEPTH + 1; i++) begin
    tb_packet packet = xbar.new_packet(0, 1);
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(1 + i % 3, 1);
  end
  wait_drain();
  strobe_write(RegErrlogCtrl, 1, 4'b1101);
  reg_read(RegStatus, status);
  if (!status[16]) ctx.error("error log overflow cleared by a refused ERRLOG_CTRL write");
  reg_write(RegErrlogCtrl, 1);
  for (int i = 0; i < ERRLOG_DEPTH; i++) reg_write(RegErrlogPop, 0);
  reg_write(RegIrqStatus, 32'hFF);

  // counters keep counting
  for (int i = 0; i < 4; i++) xbar.send(1 + i % 3, random_range(1, max_length(6)));
  wait_drain();
  strobe_write(counter_addr(CntFlitIn), 0, 4'b1110);
  strobe_write(counter_addr(CntPktSent), 0, 4'b0000);
  check_counters();
endtask

// a held flow stays held through a release written with a byte strobe low
task automatic test_strobe_release();
  int flow;
  sb.model.set_fault_injection(1'b1);
  reg_write(RegScrubInterval, 0);
  reg_write(RegCtrl, 1);
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  quarantine_one_flow(flow);
  if (flow == NoPacket) return;
  for (int i = 0; i < 2; i++) xbar.send(flow, random_range(1, max_length(8)));
  wait_others_drained(flow);
  wait_cycles(200);
  reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
  strobe_write(RegQuarantineRelease, word(flow), 4'b0001);
  strobe_write(RegQuarantineRelease, word(flow), 4'b0111);
  wait_cycles(100);
  reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
  if (sb.expect_queue[flow].size() == 0)
    ctx.error("the held flow was sent after a refused release");
  sb.held_flow = NoPacket;
  reg_write(RegQuarantineRelease, word(flow));
  reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
  wait_drain();
  wait_link_settled();
  set_cap(flow, BUF_FLITS);
  check_counters();
endtask

// a read with a new pwdata and pstrb in its setup cycle and in each access cycle
task automatic read_changing_data(logic [15:0] address, logic [31:0] wdata[3],
                                  logic [3:0] strobes[3], logic [31:0] expected, string name);
  logic [31:0] value;
  foreach (wdata[i]) apb.read_wdata_plan.push_back(wdata[i]);
  foreach (strobes[i]) apb.read_strobe_plan.push_back(strobes[i]);
  reg_read(address, value);
  if (apb.read_wdata_plan.size() != 0 || apb.read_strobe_plan.size() != 0)
    ctx.error($sformatf("the read of %04h ended before its last pwdata", address));
  apb.read_wdata_plan.delete();
  apb.read_strobe_plan.delete();
  if (value !== expected)
    ctx.error($sformatf("%s (%04h) read with changing pwdata gives %08h, expected %08h", name,
                        address, value, expected));
endtask

// reads with pwdata changing in every cycle return the register and write nothing
task automatic test_apb_read_pwdata();
  int flow = 3 % NUM_FLOWS;
  logic [3:0] low[3] = '{4'b0000, 4'b0000, 4'b0000};

  // ID, the data changed between the two access cycles only
  read_changing_data(RegId, '{32'h1234_5678, 32'h1234_5678, 32'h9ABC_DEF0}, low, IdValue, "ID");
  read_changing_data(RegId, '{$urandom, $urandom, $urandom}, low, IdValue, "ID");

  // a counter is not cleared
  for (int i = 0; i < 4; i++) xbar.send(1 + i % 2, random_range(1, max_length(6)));
  wait_drain();
  read_changing_data(counter_addr(CntFlitIn), '{32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0000}, low,
                     32'(sb.expected_count[CntFlitIn]), "COUNTER");
  read_changing_data(counter_addr(CntPktSent), '{$urandom, 32'h0000_0000, $urandom}, low,
                     32'(sb.expected_count[CntPktSent]), "COUNTER");
  check_counters();

  // status, interrupt bit and error log entry stay
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
  begin
    tb_packet packet = xbar.new_packet(1, 1);
    packet.has_head = 1'b0;
    xbar.queue_packet(packet);
    xbar.send(2, 1);
  end
  wait_drain();
  wait_cycles(2);
  read_changing_data(RegStatus, '{$urandom, $urandom, $urandom}, low, 32'h0000_0100, "STATUS");
  read_changing_data(RegIrqStatus, '{32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF}, low,
                     word(1 << IRQ_INGRESS), "IRQ_STATUS");
  read_changing_data(RegErrlogPop, '{$urandom, 32'h0000_0000, $urandom}, low, 0, "ERRLOG_POP");
  reg_check(RegStatus, 32'h0000_0100, "STATUS");
  reg_check(RegIrqStatus, word(1 << IRQ_INGRESS), "IRQ_STATUS");
  if (irq !== 1'b1) ctx.error("irq low after reads of IRQ_STATUS");
  check_log_entry(ERR_HEADLESS, -1, 0);
  reg_write(RegIrqStatus, 32'hFF);
  reg_write(RegIrqEnable, 0);

  // APB4 has a requester hold pstrb low on reads, and the registers ignore it there
  set_quantum(flow, QUANTUM_MIN + 1);
  set_cap(flow, BUF_FLITS / 2);
  read_changing_data(quantum_addr(flow), '{$urandom, $urandom, $urandom},
                     '{4'b1111, 4'b0000, 4'b0101}, word(QUANTUM_MIN + 1), "QUANTUM");
  read_changing_data(cap_addr(flow), '{$urandom, $urandom, $urandom},
                     '{4'b0001, 4'b1110, 4'b1111}, word(BUF_FLITS / 2), "CAP");
  read_changing_data(RegCtrl, '{32'h0000_0001, 32'h0000_0001, 32'hFFFF_FFFF},
                     '{4'b1111, 4'b0001, 4'b1000}, 0, "CTRL");
  reg_check(quantum_addr(flow), word(QUANTUM_MIN + 1), "QUANTUM");
  reg_check(cap_addr(flow), word(BUF_FLITS / 2), "CAP");
  reg_check(RegCtrl, 0, "CTRL");
  set_cap(flow, BUF_FLITS);
  check_counters();
endtask

// IRQ_STATUS.LINK is cleared while a NAK arrives near the write. A NAK at or after the cycle of
// the write must leave the bit set, one long before it must not.
task automatic test_irq_clear_meet();
  int offsets[$] = '{-16, -6, -5, -4, -3, -2, -1, 0, 1, 2};
  logic [31:0] value;
  longint done;
  reg_write(RegIrqEnable, word(1 << IRQ_LINK));
  foreach (offsets[i]) begin
    rx.place_stray_ack(ctx.cycle + 2, rx.stray_seq(), 1'b0);
    wait_cycles(MeetSettle);
    reg_read(RegIrqStatus, value);
    if (!value[IRQ_LINK]) ctx.error("IRQ_STATUS.LINK not set by a NAK");

    done = ctx.cycle + MeetSettle;
    rx.place_stray_ack(done + longint'(offsets[i]), rx.stray_seq(), 1'b0);
    write_at(done, RegIrqStatus, word(1 << IRQ_LINK));
    wait_cycles(MeetSettle);
    reg_read(RegIrqStatus, value);
    $display("MEASURE irq_clear offset %0d link bit %0d", offsets[i], value[IRQ_LINK]);
    if (offsets[i] >= 0 && !value[IRQ_LINK])
      ctx.error($sformatf("IRQ_STATUS.LINK cleared by a write %0d cycles before a NAK",
                          offsets[i]));
    if (offsets[i] <= -16 && value[IRQ_LINK])
      ctx.error($sformatf("IRQ_STATUS.LINK kept by a write %0d cycles after a NAK", -offsets[i]));
    if (value[IRQ_LINK] !== irq) ctx.error("irq does not follow IRQ_STATUS.LINK");
    reg_write(RegIrqStatus, word(1 << IRQ_LINK));
  end
  for (int i = 0; i < ERRLOG_DEPTH; i++) reg_write(RegErrlogPop, 0);
  reg_write(RegErrlogCtrl, 1);
  check_counters();
endtask

// The log holds one entry when it is popped near a NAK. Whatever their order, the pop removes
// the old entry and the NAK is logged.
task automatic test_log_pop_meet();
  int offsets[$] = '{-6, -5, -4, -3, -2, -1, 0, 1, 2};
  logic [31:0] value;
  longint done;
  seq_t seq;
  foreach (offsets[i]) begin
    rx.place_stray_ack(ctx.cycle + 2, rx.stray_seq(), 1'b1);
    wait_cycles(MeetSettle);

    done = ctx.cycle + MeetSettle;
    seq = rx.stray_seq();
    rx.place_stray_ack(done + longint'(offsets[i]), seq, 1'b0);
    write_at(done, RegErrlogPop, $urandom);
    wait_cycles(MeetSettle);
    reg_read(RegStatus, value);
    if (value[12:8] != 5'd1 || value[16])
      ctx.error($sformatf("STATUS %08h after a pop near a NAK, expected one entry", value));
    reg_read(RegErrlogEntry, value);
    if (err_type_e'(value[3:0]) != ERR_NAK || value[31:16] != 16'(seq))
      ctx.error($sformatf("error log entry %08h after a pop %0d cycles before a NAK of %0d", value,
                          offsets[i], seq));
    reg_write(RegErrlogPop, 0);
    reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
  end
  check_counters();
endtask
