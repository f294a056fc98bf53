// shared by the tests of every subject
localparam longint RecoveryWait = 3000;
localparam longint MeetSettle = 24;
// the access phase of an APB write started after a rising edge completes 3 cycles later
localparam longint ApbDoneLag = 3;
bit writer_stop;

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic reset_port(int low_cycles);
  #(EdgeSkew) rst_n = 1'b0;
  repeat (low_cycles) @(posedge clk);
  #(EdgeSkew) rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic wait_port_ready();
  while (!(rst_n && ctx.since_reset > ResetQuietCycles)) @(posedge clk);
endtask

task automatic reg_write(logic [15:0] address, logic [31:0] value, bit expect_error = 1'b0);
  logic [31:0] unused_rdata;
  bit slverr;
  apb.access(1'b1, address, value, unused_rdata, slverr);
  if (slverr !== expect_error)
    ctx.error($sformatf(
              "write %08h to %04h: pslverr %0b, expected %0b", value, address, slverr, expect_error
              ));
  if (address == RegMaxPktLen && !slverr) sb.max_pkt_len_setting = int'(value);
  if (address >= RegCapBase && address < cap_addr(NUM_FLOWS) && !expect_error &&
      apb.write_strobe == FullStrobe)
    sb.note_cap_write(int'(address - RegCapBase) / 4, int'(value));
endtask

task automatic reg_read(logic [15:0] address, output logic [31:0] value,
                        input bit expect_error = 1'b0);
  bit slverr;
  apb.access(1'b0, address, '0, value, slverr);
  if (slverr !== expect_error)
    ctx.error($sformatf("read of %04h: pslverr %0b, expected %0b", address, slverr, expect_error));
endtask

task automatic reg_check(logic [15:0] address, logic [31:0] expected, string name);
  logic [31:0] value;
  reg_read(address, value);
  if (value !== expected)
    ctx.error($sformatf("%s (%04h) reads %08h, expected %08h", name, address, value, expected));
endtask

task automatic set_quantum(int flow, int quantum);
  reg_write(quantum_addr(flow), word(quantum));
endtask

task automatic set_cap(int flow, int value);
  reg_write(cap_addr(flow), word(value));
endtask

task automatic set_caps(int first, int count, int value);
  for (int f = first; f < first + count; f++) set_cap(f, value);
endtask

// a write refused for its byte strobes
task automatic strobe_write(logic [15:0] address, logic [31:0] value, logic [3:0] strobe);
  apb.write_strobe = strobe;
  reg_write(address, value, 1'b1);
  apb.write_strobe = FullStrobe;
endtask

function automatic bit crossbar_idle();
  return xbar.quiet() && !xbar_valid;
endfunction

task automatic wait_pending(int limit);
  while (xbar.pending.size() > limit) @(posedge clk);
endtask

task automatic wait_crossbar_idle();
  while (!crossbar_idle()) @(posedge clk);
endtask

// every flit acknowledged, after the replay timer if the last ACK was lost
task automatic wait_link_settled();
  longint start = ctx.cycle;
  while (rx.acked < rx.tx_new &&
         ctx.cycle < start + 4 * longint'(REPLAY_TIMEOUT_RESET)) @(posedge clk);
  if (rx.acked < rx.tx_new) ctx.error($sformatf("%0d flits never acknowledged",
                                                rx.tx_new - rx.acked));
  wait_drain();
endtask

// everything delivered and the link quiet
task automatic wait_drain(int quiet = 16);
  int idle = 0;
  while (idle < quiet) begin
    @(posedge clk);
    if (crossbar_idle() && sb.expect_outstanding == 0 && !sb.link_open && !link_valid) idle++;
    else idle = 0;
  end
endtask

task automatic check_counters();
  logic [31:0] value;
  for (int i = 0; i < NUM_COUNTERS; i++) begin
    if (!sb.count_known[i]) continue;
    reg_read(counter_addr(i), value);
    if (value > 32'(unsigned'(sb.expected_count[i])) ||
        longint'(value) < sb.expected_count[i] - sb.count_slack[i] || $isunknown(value))
      ctx.error($sformatf("COUNTER[%0d] is %0d, expected %0d", i, value, sb.expected_count[i]));
  end
endtask

function automatic int clamp_quantum(int quantum);
  return (quantum < QUANTUM_MIN) ? QUANTUM_MIN : (quantum > QUANTUM_MAX) ? QUANTUM_MAX : quantum;
endfunction

function automatic int max_length(int limit);
  return (limit < MAX_PKT_LEN) ? limit : MAX_PKT_LEN;
endfunction

function automatic int random_length();
  return chance(50) ? random_range(1, max_length(8)) : random_range(1, MAX_PKT_LEN);
endfunction

// blocks the link so that what the crossbar sends next is queued before any of it is scheduled
task automatic freeze_link(int blocker_flow);
  rx.hold = 1'b1;
  xbar.send(blocker_flow,
            (LINK_CREDITS < MAX_PKT_LEN) ? LINK_CREDITS + MAX_PKT_LEN / 4 : MAX_PKT_LEN);
endtask

task automatic thaw_link();
  int held = 0;
  while (!crossbar_idle() && held < 20) begin
    @(posedge clk);
    held = (xbar_valid && !xbar_ready) ? held + 1 : 0;
  end
  wait_cycles(8);
  rx.hold = 1'b0;
endtask

task automatic check_log_entry(err_type_e kind, int flow);
  logic [31:0] value;
  reg_read(RegErrlogEntry, value);
  if (err_type_e'(value[3:0]) != kind)
    ctx.error($sformatf("error log type %0d, expected %0d", value[3:0], kind));
  else if (flow >= 0 && value[4+:FLOW_W] != flow_t'(flow))
    ctx.error($sformatf("error log flow %0d, expected %0d", value[4+:FLOW_W], flow));
  reg_write(RegErrlogPop, $urandom);
endtask

task automatic read_counter(int index, output longint value);
  logic [31:0] raw;
  reg_read(counter_addr(index), raw);
  value = longint'(raw);
endtask

// the first log entry of a type, the entries before it are popped
task automatic find_log_entry(err_type_e kind, int flow);
  logic [31:0] value;
  for (int i = 0; i < ERRLOG_DEPTH; i++) begin
    reg_read(RegErrlogEntry, value);
    if (value == 0) break;
    if (err_type_e'(value[3:0]) == kind) begin
      if (flow >= 0 && value[4+:FLOW_W] != flow_t'(flow))
        ctx.error($sformatf(
                  "error log type %0d with flow %0d, expected %0d", kind, value[4+:FLOW_W], flow));
      reg_write(RegErrlogPop, 0);
      return;
    end
    reg_write(RegErrlogPop, 0);
  end
  ctx.error($sformatf("no error log entry of type %0d", kind));
endtask

task automatic check_irq_bit(int irq_bit, string name);
  logic [31:0] value;
  reg_read(RegIrqStatus, value);
  if (!value[irq_bit]) ctx.error($sformatf("IRQ_STATUS.%s not set", name));
  wait_cycles(2);
  if (irq !== 1'b1) ctx.error($sformatf("irq low with IRQ_STATUS.%s enabled", name));
endtask

function automatic void expect_replay(bit timeout);
  sb.expected_count[CntReplay]++;
  if (timeout) sb.expected_count[CntReplayTimeout]++;
endfunction

task automatic wait_until(longint at);
  while (ctx.cycle < at) @(posedge clk);
endtask

task automatic wait_flits_sent(longint count);
  longint start = ctx.cycle;
  while (rx.tx_new < count && ctx.cycle < start + RecoveryWait) @(posedge clk);
  if (rx.tx_new < count) ctx.error($sformatf("%0d of %0d flits sent", rx.tx_new, count));
endtask

// a register write whose access completes in the cycle the caller gave
task automatic write_at(longint at, logic [15:0] address, logic [31:0] value);
  wait_until(at - ApbDoneLag);
  reg_write(address, value);
  if (apb.done_cycle != at)
    ctx.error($sformatf("write to %04h completed in cycle %0d, planned for %0d", address,
                        apb.done_cycle, at));
endtask

localparam int RamBitW = $clog2(RamWordW);

// fault injection through the bank RAM models, an entry's fault lasts until it is written again
bit flipped_entries[int];
int flips_done;

// the buffer entry that takes a watched flit, seen on the bank RAM ports before the write edge
data_t watch_data;
bit watch_armed;
int watch_entry;

always @(negedge clk) begin
  if (started && watch_armed) begin
    watch_bank(0, dut.u_fbuf.g_bank[0].u_ram.ce, dut.u_fbuf.g_bank[0].u_ram.we,
               int'(dut.u_fbuf.g_bank[0].u_ram.addr),
               dut.u_fbuf.g_bank[0].u_ram.wdata[DATA_W-1:0]);
    watch_bank(1, dut.u_fbuf.g_bank[1].u_ram.ce, dut.u_fbuf.g_bank[1].u_ram.we,
               int'(dut.u_fbuf.g_bank[1].u_ram.addr),
               dut.u_fbuf.g_bank[1].u_ram.wdata[DATA_W-1:0]);
    watch_bank(2, dut.u_fbuf.g_bank[2].u_ram.ce, dut.u_fbuf.g_bank[2].u_ram.we,
               int'(dut.u_fbuf.g_bank[2].u_ram.addr),
               dut.u_fbuf.g_bank[2].u_ram.wdata[DATA_W-1:0]);
    watch_bank(3, dut.u_fbuf.g_bank[3].u_ram.ce, dut.u_fbuf.g_bank[3].u_ram.we,
               int'(dut.u_fbuf.g_bank[3].u_ram.addr),
               dut.u_fbuf.g_bank[3].u_ram.wdata[DATA_W-1:0]);
  end
end

function automatic void flip_ram_bit(int entry, int bit_index);
  int index = entry % BANK_DEPTH;
  case (entry / BANK_DEPTH)
    0: dut.u_fbuf.g_bank[0].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    1: dut.u_fbuf.g_bank[1].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    2: dut.u_fbuf.g_bank[2].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    default: dut.u_fbuf.g_bank[3].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
  endcase
endfunction

// the replay data sits in one RAM with the same fault hook, one slot per sequence number modulo
// the window; a copy's fault lasts until the slot is written again. The bits are taken from the
// second 64-bit data word, so two of them make that word uncorrectable.
function automatic void flip_replay_bit(longint index, int bit_index);
  dut.u_egress.u_replay_data.flip_bit(int'(index % REPLAY_DEPTH), 8'(64 + bit_index));
endfunction

// two faults in one code word would be uncorrectable, so each entry is hit once
function automatic int pick_entry();
  int entry;
  if (flipped_entries.num() >= BUF_FLITS) flipped_entries.delete();
  do entry = random_range(0, BUF_FLITS - 1); while (flipped_entries.exists(entry));
  flipped_entries[entry] = 1'b1;
  return entry;
endfunction

function automatic void inject_single();
  int entry = pick_entry();
  if (ctx.verbose) $display("%0d single-bit fault in entry %0d", ctx.cycle, entry);
  flip_ram_bit(entry, code_bit(random_range(0, NUM_WORDS - 1), random_range(0, CodeBits - 1)));
  flips_done++;
endfunction

function automatic void inject_double();
  int entry = pick_entry();
  int word_index = random_range(0, NUM_WORDS - 1);
  int first = random_range(0, CodeBits - 1);
  int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
  if (ctx.verbose) $display("%0d double-bit fault in entry %0d", ctx.cycle, entry);
  flip_ram_bit(entry, code_bit(word_index, first));
  flip_ram_bit(entry, code_bit(word_index, second));
  flips_done++;
  sb.model.note_double_fault();
endfunction

function automatic void damage_entry(int entry);
  int word_index = random_range(0, NUM_WORDS - 1);
  int first = random_range(0, CodeBits - 1);
  int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
  $display("%0d double-bit fault in entry %0d", ctx.cycle, entry);
  flip_ram_bit(entry, code_bit(word_index, first));
  flip_ram_bit(entry, code_bit(word_index, second));
  flips_done++;
  sb.model.note_double_fault();
endfunction

function automatic void watch_bank(int bank, logic enable, logic write, int index, data_t data);
  if (!watch_armed || !enable || !write || data !== watch_data) return;
  watch_entry = bank * BANK_DEPTH + index;
  watch_armed = 1'b0;
endfunction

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

// a double-bit fault off the stored tail holds the damaged flow, one on the tail holds nothing
task automatic hold_one_flow(output int flow);
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  flow = NoPacket;
  for (int attempt = 0; attempt < 10 && flow == NoPacket; attempt++) begin
    int seen = sb.ecc_ends_seen;
    ecc_double_hit(1, flows, 6, "");
    if (sb.ecc_ends_seen == seen) return;
    if (!sb.ecc_end_on_tail) flow = sb.ecc_end_flow;
    else wait_drain();
  end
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
  hold_one_flow(held);
  if (held == NoPacket) begin
    ctx.error("no flow was held to release");
    return;
  end
  sb.held_flow = held;
  set_cap(held, BUF_FLITS / 4);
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
    find_log_entry(ERR_FLOWTAB_PARITY, flow);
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

  // a clean start, and RC moved on by a random number of rounds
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

  first_order = sb.order_flow.size();
  freeze_link(FarBlocker);
  packet_a = xbar.new_packet(FarA, MAX_PKT_LEN);
  xbar.send(FarB, length_b);
  xbar.queue_packet(packet_a);
  xbar.send(FarB, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
  xbar.send(FarA, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
  if (!phi_fault) begin
    watch_data  = packet_a.data[fault_flit-1];
    watch_entry = -1;
    watch_armed = 1'b1;
  end
  wait_crossbar_idle();
  wait_cycles(8);

  if (phi_fault) begin
    dut.u_flowtab.u_phi_ram.flip_bit(FarA, 0);
    sb.model.note_phi_fault(FarA);
    sb.expected_count[CntFlowtabParity]++;
  end else if (watch_entry < 0) begin
    ctx.error($sformatf("flit %0d of flow %0d never reached the buffer RAM", fault_flit, FarA));
    watch_armed = 1'b0;
  end else begin
    int word_index = random_range(0, NUM_WORDS - 1);
    int first = random_range(0, CodeBits - 1);
    int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
    flip_ram_bit(watch_entry, code_bit(word_index, first));
    flip_ram_bit(watch_entry, code_bit(word_index, second));
    flips_done++;
    sb.model.note_double_fault();
    sb.ecc_ends_allowed = 1;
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
    find_log_entry(ERR_FLOWTAB_PARITY, FarA);
  end else begin
    if (sb.ecc_ends_seen == ends_before)
      ctx.error($sformatf("no packet ended by the double-bit error for list RC+%0d", distance));
    find_log_entry(ERR_ECC_UNCORRECTABLE, FarA);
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
// single-bit faults are placed while at least this many flits are stored
localparam longint FaultFillLevel = longint'(BUF_FLITS) / 4;

task automatic test_parity();
  tb_packet packet;
  int flows[$];
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
  for (int i = 0; i < 6; i++) begin
    int length = random_range(1, max_length(6));
    packet = xbar.new_packet(1 + i % 3, length);
    packet.bad_parity_flit = (i == 0) ? length - 1 : random_range(0, length - 1);
    flows.push_back(packet.flow);
    xbar.queue_packet(packet);
    xbar.send(3 - i % 3, random_range(1, max_length(6)));
    wait_drain();
  end
  if (irq !== 1'b1) ctx.error("irq not raised by a parity error");
  foreach (flows[i]) check_log_entry(ERR_PARITY, flows[i]);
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
  for (int run = 0; run < 3; run++) check_log_entry(ERR_HEADLESS, -1);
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
    check_log_entry(ERR_HEADLESS, -1);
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
  for (int i = 0; i < 4; i++) check_log_entry(ERR_MISSING_TAIL, 1 + i % 2);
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
  check_log_entry(ERR_OVERLENGTH, 1);
  check_log_entry(ERR_OVERLENGTH, 3);
  reg_write(RegMaxPktLen, 32'd1);
  xbar.send(1, 3);
  xbar.send(2, 1);
  wait_drain();
  check_log_entry(ERR_OVERLENGTH, 1);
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
    while (!crossbar_idle()) begin
      rx.hold = chance(HeldWriteCreditHold);
      @(posedge clk);
    end
    rx.hold = 1'b0;
    wait_drain();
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
    while (!crossbar_idle()) begin
      rx.hold = chance(HeldTailCreditHold);
      @(posedge clk);
    end
    rx.hold = 1'b0;
    wait_drain();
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
    find_log_entry(ERR_ECC_CORRECTED, -1);
  end
endtask

// one double-bit fault into a full buffer, repeated while it lands in a free entry
task automatic ecc_double_hit(int first_flow, int flows, int attempts, string event_name);
  int seen = sb.ecc_ends_seen;
  for (int attempt = 0; attempt < attempts && sb.ecc_ends_seen == seen; attempt++) begin
    fill_buffer(first_flow, flows, MAX_PKT_LEN / 4 + 1);
    sb.ecc_ends_allowed = 1;
    sb.fault_event = event_name;
    inject_double();
    rx.hold = 1'b0;
    while (sb.ecc_ends_seen == seen && !(crossbar_idle() && sb.expect_outstanding == 0 &&
                                         !sb.link_open))
    @(posedge clk);
    while (sb.ecc_end_next) @(posedge clk);
    sb.ecc_ends_allowed = 0;
    sb.fault_event = "";
  end
  if (sb.ecc_ends_seen == seen)
    ctx.error($sformatf("no packet ended by a double-bit fault in %0d tries", attempts));
endtask

function automatic bit only_flow_pending(int flow);
  if (xbar.current != null && xbar.current.flow != flow) return 1'b0;
  foreach (xbar.pending[i]) if (xbar.pending[i].flow != flow) return 1'b0;
  return 1'b1;
endfunction

task automatic test_ecc_double(bit hold);
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  int flow;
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
    while (!only_flow_pending(
        flow
    ) || sb.expect_outstanding != sb.expect_queue[flow].size() || sb.link_open)
    @(posedge clk);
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
  find_log_entry(ERR_ECC_UNCORRECTABLE, -1);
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
  reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));

  // whole packets stored behind a held link, the flits after the poisoned one are freed
  for (int round = 0; round < 4; round++) begin
    freeze_link(0);
    for (int i = 0; i < 3; i++) begin
      int length = random_range(2, max_length(12));
      packet = xbar.new_packet(1 + i, length);
      packet.bad_parity_flit = (round == 0) ? i % length : random_range(0, length - 1);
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
  find_log_entry(ERR_PARITY, 1);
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
  longint sent;
  reg_write(RegStallLimit, StallLimitTest);
  reg_write(RegIrqEnable, word(1 << IRQ_STALL));
  set_cap(1, cap);
  // the cut packet's count is checked by the probe below
  sb.xoff_check = 1'b0;
  for (int round = 0; round < 4; round++) begin
    int length = max_length(24);
    xbar.send(2, random_range(1, max_length(6)));
    stall_source(1, length, random_range(1, length - 1), random_range(0, 30));
    xbar.send(3, random_range(1, max_length(6)));
    wait_drain();
    probe_flow_count(1, cap);
  end
  check_irq_bit(IRQ_STALL, "STALL");
  find_log_entry(ERR_STALL, 1);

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
  int address;
  longint base;
  longint value;
  logic [31:0] raw;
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

  // the address is in the information field, with either bank order
  reg_read(RegErrlogEntry, raw);
  address = int'(raw[31:16]);
  if (err_type_e'(raw[3:0]) != ERR_ECC_UNCORRECTABLE || raw[4+:FLOW_W] != '0)
    ctx.error($sformatf("scrub log entry %08h, expected type %0d with flow 0", raw,
                        ERR_ECC_UNCORRECTABLE));
  if (address != entry &&
      address != (entry % BANK_DEPTH) * NUM_BANKS + entry / BANK_DEPTH)
    ctx.error($sformatf("scrub log entry for address %0d, entry %0d was damaged", address, entry));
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
  rx.hold = 1'b0;
  while (sb.ecc_ends_seen == seen && !(crossbar_idle() && sb.expect_outstanding == 0 &&
                                       !sb.link_open))
    @(posedge clk);
  while (sb.ecc_end_next) @(posedge clk);
  sb.ecc_ends_allowed = 0;
  if (sb.ecc_ends_seen == seen) ctx.error("the damaged flit ended no packet when it was read");
  else find_log_entry(ERR_ECC_UNCORRECTABLE, sb.ecc_end_flow);
  wait_drain();
  wait_link_settled();
  check_counters();
endtask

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
  check_log_entry(ERR_REPLAY_TIMEOUT, -1);
  check_log_entry(ERR_REPLAY_TIMEOUT, -1);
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
  find_log_entry(ERR_NAK_LIMIT, -1);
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
      find_log_entry(ERR_REPLAY_TIMEOUT, -1);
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
    if (rx.tx_replayed - replayed_before > 2)
      ctx.error($sformatf("%0d flits replayed after the NAK of n",
                          rx.tx_replayed - replayed_before));
  end
  find_log_entry(ERR_NAK, -1);
  reg_write(RegReplayTimeout, REPLAY_TIMEOUT_RESET);
  check_counters();
endtask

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
  for (int i = 0; i < ERRLOG_DEPTH; i++) check_log_entry(ERR_HEADLESS, -1);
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
  check_log_entry(ERR_HEADLESS, -1);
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
  int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
  int flow = NoPacket;
  sb.model.set_fault_injection(1'b1);
  reg_write(RegScrubInterval, 0);
  reg_write(RegCtrl, 1);
  rx.credit_delay = 1;
  rx.ack_interval = 1;
  // a fault on the stored tail or on the flit before it holds nothing, so it is tried again
  for (int attempt = 0; attempt < 10 && flow == NoPacket; attempt++) begin
    int seen = sb.ecc_ends_seen;
    ecc_double_hit(1, flows, 6, "");
    if (sb.ecc_ends_seen == seen) return;
    if (!sb.ecc_end_on_tail) flow = sb.ecc_end_flow;
    else wait_drain();
  end
  if (flow == NoPacket) begin
    ctx.error("no flow was held to try the release on");
    return;
  end
  sb.held_flow = flow;
  set_cap(flow, BUF_FLITS / 4);
  for (int i = 0; i < 2; i++) xbar.send(flow, random_range(1, max_length(8)));
  while (!only_flow_pending(flow) || sb.expect_outstanding != sb.expect_queue[flow].size() ||
         sb.link_open)
    @(posedge clk);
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

task automatic test_reset_traffic();
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 40; i++) xbar.send(random_range(0, NUM_FLOWS - 1), random_length());
    wait_cycles(random_range(50, 400));
    reset_port(random_range(1, 5));
    xbar.flush();
    wait_port_ready();
  end
  for (int i = 0; i < 40; i++) xbar.send(random_range(0, NUM_FLOWS - 1), random_length());
  wait_drain();
  check_counters();
endtask

task automatic test_reset_first();
  logic [31:0] value;
  bit slverr;
  for (int round = 0; round < 2; round++) begin
    xbar.send(1, 2);
    wait_drain();
    #(EdgeSkew) rst_n = 1'b0;
    xbar.send(2, 3);
    wait_cycles(3);
    #(EdgeSkew) rst_n = 1'b1;
    wait_cycles(3);
    if (ctx.since_reset != ResetQuietCycles) ctx.error("reset bookkeeping out of step");
    if (round == 0) apb.access(1'b0, RegId, '0, value, slverr);
    else apb.access(1'b1, quantum_addr(1), QUANTUM_MIN, value, slverr);
    if (slverr || (round == 0 && value !== IdValue))
      ctx.error($sformatf("first access after reset: %08h, pslverr %0b", value, slverr));
    if (xbar.head_transfer_cycle != ctx.cycle - 2)
      ctx.error($sformatf(
                "the held head was not taken in the first cycle after reset (%0d, %0d)",
                xbar.head_transfer_cycle,
                ctx.cycle
                ));
    wait_drain();
  end
  reg_check(quantum_addr(1), QUANTUM_MIN, "QUANTUM");
  check_counters();
endtask

// a cap of 0 written by the first access that can complete after reset
task automatic test_cap_after_reset();
  int flow = 3 % NUM_FLOWS;
  logic [31:0] value;
  bit slverr;
  xbar.send(1, 2);
  wait_drain();
  #(EdgeSkew) rst_n = 1'b0;
  wait_cycles(3);
  #(EdgeSkew) rst_n = 1'b1;
  @(posedge clk);
  apb.access(1'b1, cap_addr(flow), 0, value, slverr);
  if (ctx.since_reset != ResetQuietCycles + 1)
    ctx.error($sformatf("the first access completed %0d cycles after reset", ctx.since_reset));
  if (slverr) ctx.error("the first cap write after reset got pslverr");
  else sb.note_cap_write(flow, 0);
  check_cap_edge(flow, 1'b0, 1'b1);
  if (!others_xoff_low(flow, flow)) ctx.error("a cap of one flow raised another xoff");
  reg_check(cap_addr(flow), 0, "CAP");

  // heads sent against it are discarded until the cap is raised
  xbar.obey_xoff = 1'b0;
  xbar.send(flow, 2);
  wait_crossbar_idle();
  xbar.obey_xoff = 1'b1;
  if (sb.expected_count[CntDiscardXoff] != 1) ctx.error("the head sent against xoff was kept");
  set_cap(flow, BUF_FLITS);
  check_cap_edge(flow, 1'b1, 1'b0);
  xbar.send(flow, 2);
  wait_drain();
  check_counters();
endtask
