// shared by the tests of every subject
localparam longint RecoveryWait = 3000;
localparam longint MeetSettle = 24;
// the access phase of an APB write started after a rising edge completes 3 cycles later
localparam longint ApbDoneLag = 3;
// flows filled around the one that a double-bit fault is to hold
localparam int HoldFillFlows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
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

// an error log entry that a test expects, a flow or information of -1 is not compared
typedef struct {
  err_type_e kind;
  int flow;
  int info;
  int info_other;
  string cause;
} log_expect_t;

function automatic log_expect_t log_entry(string cause, err_type_e kind, int flow, int info,
                                          int info_other = -1);
  log_expect_t entry;
  entry.cause = cause;
  entry.kind = kind;
  entry.flow = flow;
  entry.info = info;
  entry.info_other = info_other;
  return entry;
endfunction

function automatic string log_text(log_expect_t entry);
  return $sformatf("type %0d flow %s information %s", entry.kind,
                   (entry.flow < 0) ? "any" : $sformatf("%0d", entry.flow),
                   (entry.info < 0) ? "any" :
                   (entry.info_other < 0) ? $sformatf("%04h", entry.info) :
                   $sformatf("%04h or %04h", entry.info, entry.info_other));
endfunction

function automatic string log_value_text(logic [31:0] value);
  return $sformatf("type %0d flow %0d information %04h", value[3:0], value[4+:FLOW_W],
                   value[31:16]);
endfunction

function automatic bit log_matches(log_expect_t entry, logic [31:0] value);
  int info = int'(value[31:16]);
  if (err_type_e'(value[3:0]) != entry.kind) return 1'b0;
  if (entry.flow >= 0 && value[4+:FLOW_W] != flow_t'(entry.flow)) return 1'b0;
  if (entry.info < 0) return 1'b1;
  return info == entry.info || (entry.info_other >= 0 && info == entry.info_other);
endfunction

// the oldest entry, popped
task automatic check_log_entry(err_type_e kind, int flow, int info, int info_other = -1);
  log_expect_t expected = log_entry("", kind, flow, info, info_other);
  logic [31:0] value;
  reg_read(RegErrlogEntry, value);
  if (!log_matches(expected, value))
    ctx.error($sformatf("error log entry %s, expected %s", log_value_text(value),
                        log_text(expected)));
  reg_write(RegErrlogPop, $urandom);
endtask

task automatic read_counter(int index, output longint value);
  logic [31:0] raw;
  reg_read(counter_addr(index), raw);
  value = longint'(raw);
endtask

// the first log entry of a type, 0 when there is none, popped with the entries before it
task automatic pop_log_entry(err_type_e kind, output logic [31:0] found);
  logic [31:0] value;
  found = 0;
  for (int i = 0; i < ERRLOG_DEPTH && found == 0; i++) begin
    reg_read(RegErrlogEntry, value);
    if (value == 0) break;
    if (err_type_e'(value[3:0]) == kind) found = value;
    reg_write(RegErrlogPop, 0);
  end
  if (found == 0) ctx.error($sformatf("no error log entry of type %0d", kind));
endtask

task automatic find_log_entry(err_type_e kind, int flow, int info, int info_other = -1);
  log_expect_t expected = log_entry("", kind, flow, info, info_other);
  logic [31:0] value;
  pop_log_entry(kind, value);
  if (value != 0 && !log_matches(expected, value))
    ctx.error($sformatf("first error log entry of type %0d is %s, expected %s", kind,
                        log_value_text(value), log_text(expected)));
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
