module tb_csr;
  import ro_pkg::*;

  localparam int LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int NUM_RANDOM = 2000;

  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] CTRL = 16'h0004;
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] OLD_FLOW_CAP = 16'h0020;
  localparam logic [15:0] MAX_LEN = 16'h0024;
  localparam logic [15:0] STALL_LIMIT = 16'h0028;
  localparam logic [15:0] REPLAY_TIMEOUT = 16'h002C;
  localparam logic [15:0] SCRUB_INTERVAL = 16'h0030;
  localparam logic [15:0] NAK_LIMIT = 16'h0034;
  localparam logic [15:0] ERRLOG_ENTRY = 16'h0040;
  localparam logic [15:0] ERRLOG_POP = 16'h0044;
  localparam logic [15:0] ERRLOG_CTRL = 16'h0048;
  localparam logic [15:0] QUARANTINE_FLOW = 16'h0050;
  localparam logic [15:0] QUARANTINE_RELEASE = 16'h0054;
  localparam logic [31:0] ID_VALUE = 32'h524F_0100;
  localparam int REPLAY_TIMEOUT_MIN = 64;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the design resets asynchronously while the checker samples reset on the clock
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  csr_cfg_t cfg;
  tm_events_t events;

  logic csr_sched_quantum_write_valid;
  flow_t csr_sched_quantum_write_flow;
  quantum_t csr_sched_quantum_write_value;
  flow_t csr_sched_quantum_read_flow;
  quantum_t sched_csr_quantum_read_value;
  logic csr_ing_cap_write_valid;
  flow_t csr_ing_cap_write_flow;
  count_t csr_ing_cap_write_value;
  flow_t csr_ing_cap_read_flow;
  count_t ing_csr_cap_read_value;
  logic csr_sched_release_valid;
  flow_t csr_sched_release_flow;
  logic sched_csr_held_valid;
  flow_t sched_csr_held_flow;

  logic guard_csr_log_valid;
  err_report_t guard_csr_log_entry;
  logic [LOG_COUNT_W-1:0] guard_csr_log_count;
  logic guard_csr_log_overflow;
  logic csr_guard_log_pop;
  logic csr_guard_log_clear_overflow;
  logic guard_csr_fatal_accounting;
  logic egr_csr_fatal_link;

  int errors;
  int expected_count[NUM_COUNTERS];
  quantum_t expected_quantum[NUM_FLOWS];
  count_t expected_cap[NUM_FLOWS];

  ro_csr u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .paddr                        (paddr),
      .psel                         (psel),
      .penable                      (penable),
      .pwrite                       (pwrite),
      .pwdata                       (pwdata),
      .pstrb                        (pstrb),
      .pprot                        (3'b000),
      .prdata                       (prdata),
      .pready                       (pready),
      .pslverr                      (pslverr),
      .irq                          (irq),
      .cfg                          (cfg),
      .events                       (events),
      .csr_sched_quantum_write_valid(csr_sched_quantum_write_valid),
      .csr_sched_quantum_write_flow (csr_sched_quantum_write_flow),
      .csr_sched_quantum_write_value(csr_sched_quantum_write_value),
      .csr_sched_quantum_read_flow  (csr_sched_quantum_read_flow),
      .sched_csr_quantum_read_value (sched_csr_quantum_read_value),
      .csr_ing_cap_write_valid      (csr_ing_cap_write_valid),
      .csr_ing_cap_write_flow       (csr_ing_cap_write_flow),
      .csr_ing_cap_write_value      (csr_ing_cap_write_value),
      .csr_ing_cap_read_flow        (csr_ing_cap_read_flow),
      .ing_csr_cap_read_value       (ing_csr_cap_read_value),
      .csr_sched_release_valid      (csr_sched_release_valid),
      .csr_sched_release_flow       (csr_sched_release_flow),
      .sched_csr_held_valid         (sched_csr_held_valid),
      .sched_csr_held_flow          (sched_csr_held_flow),
      .guard_csr_log_valid          (guard_csr_log_valid),
      .guard_csr_log_entry          (guard_csr_log_entry),
      .guard_csr_log_count          (guard_csr_log_count),
      .guard_csr_log_overflow       (guard_csr_log_overflow),
      .csr_guard_log_pop            (csr_guard_log_pop),
      .csr_guard_log_clear_overflow (csr_guard_log_clear_overflow),
      .guard_csr_fatal_accounting   (guard_csr_fatal_accounting),
      .egr_csr_fatal_link           (egr_csr_fatal_link)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // quantum table stub
  quantum_t quantum_table[NUM_FLOWS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FLOWS; f++) quantum_table[f] <= quantum_t'(QUANTUM_RESET);
    end else if (csr_sched_quantum_write_valid) begin
      quantum_table[csr_sched_quantum_write_flow] <= csr_sched_quantum_write_value;
    end
  end

  assign sched_csr_quantum_read_value = quantum_table[csr_sched_quantum_read_flow];

  // cap table stub
  count_t cap_table[NUM_FLOWS];
  int cap_writes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FLOWS; f++) cap_table[f] <= count_t'(FLOW_CAP_RESET);
      cap_writes <= 0;
    end else if (csr_ing_cap_write_valid) begin
      cap_table[csr_ing_cap_write_flow] <= csr_ing_cap_write_value;
      cap_writes <= cap_writes + 1;
    end
  end

  assign ing_csr_cap_read_value = cap_table[csr_ing_cap_read_flow];

  // releases seen by the scheduler
  int release_count;
  flow_t release_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count <= 0;
    end else if (csr_sched_release_valid) begin
      release_count <= release_count + 1;
      release_last  <= csr_sched_release_flow;
    end
  end

  // error log stub
  err_report_t log_mem[ERRLOG_DEPTH];
  int log_read;
  int log_size;
  int log_pops;
  logic log_underflow;
  logic log_push;
  err_report_t log_push_entry;
  logic log_set_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_read <= 0;
      log_size <= 0;
      log_pops <= 0;
      log_underflow <= 1'b0;
      guard_csr_log_overflow <= 1'b0;
    end else begin
      if (log_push) log_mem[(log_read+log_size)%ERRLOG_DEPTH] <= log_push_entry;
      if (csr_guard_log_pop) begin
        if (log_size == 0) begin
          $error("pop of an empty error log");
          log_underflow <= 1'b1;
        end
        log_read <= (log_read + 1) % ERRLOG_DEPTH;
        log_pops <= log_pops + 1;
      end
      log_size <= log_size + int'(log_push) - int'(csr_guard_log_pop);
      if (log_set_overflow) guard_csr_log_overflow <= 1'b1;
      else if (csr_guard_log_clear_overflow) guard_csr_log_overflow <= 1'b0;
    end
  end

  assign guard_csr_log_valid = log_size != 0;
  assign guard_csr_log_entry = log_size != 0 ? log_mem[log_read] : '0;
  assign guard_csr_log_count = LOG_COUNT_W'(log_size);

  // bus driver, inputs change on the falling edge
  task automatic apb_transfer(input logic [15:0] addr, input logic write, input logic [31:0] data,
                              input tm_events_t wait_events, output logic [31:0] read_data,
                              output logic error, input logic idle_after = 1'b1);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    events  = wait_events;
    waits   = 0;
    while (!pready && waits < 4) begin
      waits++;
      @(negedge clk);
      events = '0;
    end
    if (waits != 1) begin
      $error("access at %h took %0d wait states", addr, waits);
      errors++;
    end
    read_data = prdata;
    error = pslverr;
    if (idle_after) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task automatic check(input string what, input logic [31:0] actual, input logic [31:0] expected);
    if (actual !== expected) begin
      $error("%s: read %h, expected %h", what, actual, expected);
      errors++;
    end
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input logic expected_error = 1'b0);
    logic [31:0] data;
    logic error;
    apb_transfer(addr, 1'b0, '0, '0, data, error);
    check($sformatf("read %h", addr), data, expected);
    check($sformatf("read %h error", addr), 32'(error), 32'(expected_error));
  endtask

  task automatic write_check(input logic [15:0] addr, input logic [31:0] data,
                             input logic expected_error = 1'b0, input tm_events_t wait_events = '0);
    logic [31:0] unused;
    logic error;
    apb_transfer(addr, 1'b1, data, wait_events, unused, error);
    check($sformatf("write %h error", addr), 32'(error), 32'(expected_error));
  endtask

  // events of one cycle, counted in the model
  task automatic pulse(input tm_events_t pulse_events);
    logic [NUM_COUNTERS-1:0] bits;
    bits = pulse_events;
    @(negedge clk);
    events = pulse_events;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (bits[NUM_COUNTERS-1-i]) expected_count[i]++;
    end
    @(negedge clk);
    events = '0;
  endtask

  function automatic logic [15:0] counter_addr(input int index);
    return 16'(16'h0100 + 4 * index);
  endfunction

  function automatic logic [15:0] quantum_addr(input int flow);
    return 16'(16'h1000 + 4 * flow);
  endfunction

  function automatic logic [15:0] cap_addr(input int flow);
    return 16'(16'h2000 + 4 * flow);
  endfunction

  function automatic tm_events_t single_event(input int index);
    logic [NUM_COUNTERS-1:0] bits;
    bits = '0;
    bits[NUM_COUNTERS-1-index] = 1'b1;
    return tm_events_t'(bits);
  endfunction

  task automatic check_counters();
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_check(counter_addr(i), 32'(expected_count[i]));
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (pready !== 1'b0) begin
      $error("pready high in reset");
      errors++;
    end
    rst_n = 1'b1;
    for (int i = 0; i < NUM_COUNTERS; i++) expected_count[i] = 0;
    for (int f = 0; f < NUM_FLOWS; f++) expected_quantum[f] = quantum_t'(QUANTUM_RESET);
    for (int f = 0; f < NUM_FLOWS; f++) expected_cap[f] = count_t'(FLOW_CAP_RESET);
  endtask

  task automatic check_reset_values();
    check("cfg max_pkt_len", 32'(cfg.max_pkt_len), MAX_PKT_LEN);
    check("cfg stall_limit", 32'(cfg.stall_limit), STALL_LIMIT_RESET);
    check("cfg replay_timeout", 32'(cfg.replay_timeout), REPLAY_TIMEOUT_RESET);
    check("cfg scrub_interval", 32'(cfg.scrub_interval), SCRUB_INTERVAL_RESET);
    check("cfg nak_limit", 32'(cfg.nak_limit), NAK_LIMIT_RESET);
    check("cfg quarantine_hold", 32'(cfg.quarantine_hold), 0);
    check("irq", 32'(irq), 0);
    read_check(ID, ID_VALUE);
    read_check(CTRL, 0);
    read_check(STATUS, 0);
    read_check(IRQ_STATUS, 0);
    read_check(IRQ_ENABLE, 0);
    read_check(OLD_FLOW_CAP, 0, 1'b1);
    read_check(MAX_LEN, MAX_PKT_LEN);
    read_check(STALL_LIMIT, STALL_LIMIT_RESET);
    read_check(REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET);
    read_check(SCRUB_INTERVAL, SCRUB_INTERVAL_RESET);
    read_check(NAK_LIMIT, NAK_LIMIT_RESET);
    read_check(ERRLOG_ENTRY, 0);
    read_check(ERRLOG_POP, 0);
    read_check(ERRLOG_CTRL, 0);
    read_check(QUARANTINE_FLOW, 0);
    read_check(QUARANTINE_RELEASE, 0);
    check_counters();
    read_check(quantum_addr(0), QUANTUM_RESET);
    read_check(quantum_addr(NUM_FLOWS - 1), QUANTUM_RESET);
    read_check(cap_addr(0), BUF_FLITS);
    read_check(cap_addr(NUM_FLOWS - 1), BUF_FLITS);
  endtask

  task automatic test_read_write();
    write_check(CTRL, 32'hFFFF_FFFF);
    read_check(CTRL, 1);
    check("cfg quarantine_hold", 32'(cfg.quarantine_hold), 1);
    write_check(CTRL, 0);
    read_check(CTRL, 0);

    write_check(cap_addr(2 % NUM_FLOWS), 0);
    read_check(cap_addr(2 % NUM_FLOWS), 0);
    write_check(cap_addr(2 % NUM_FLOWS), BUF_FLITS / 3);
    read_check(cap_addr(2 % NUM_FLOWS), BUF_FLITS / 3);
    check("cap table", 32'(cap_table[2%NUM_FLOWS]), BUF_FLITS / 3);
    write_check(cap_addr(2 % NUM_FLOWS), BUF_FLITS);
    read_check(cap_addr(2 % NUM_FLOWS), BUF_FLITS);

    write_check(MAX_LEN, 1);
    read_check(MAX_LEN, 1);
    check("cfg max_pkt_len", 32'(cfg.max_pkt_len), 1);
    write_check(MAX_LEN, MAX_PKT_LEN);
    read_check(MAX_LEN, MAX_PKT_LEN);

    write_check(STALL_LIMIT, 32'hFFFF);
    read_check(STALL_LIMIT, 32'hFFFF);
    check("cfg stall_limit", 32'(cfg.stall_limit), 32'hFFFF);
    write_check(REPLAY_TIMEOUT, 32'h1234);
    read_check(REPLAY_TIMEOUT, 32'h1234);
    check("cfg replay_timeout", 32'(cfg.replay_timeout), 32'h1234);
    write_check(SCRUB_INTERVAL, 0);
    read_check(SCRUB_INTERVAL, 0);
    check("cfg scrub_interval", 32'(cfg.scrub_interval), 0);
    write_check(NAK_LIMIT, 32'hA5);
    read_check(NAK_LIMIT, 32'hA5);
    check("cfg nak_limit", 32'(cfg.nak_limit), 32'hA5);

    write_check(IRQ_ENABLE, 32'hFFFF_FFFF);
    read_check(IRQ_ENABLE, (1 << NUM_IRQ) - 1);
    write_check(IRQ_ENABLE, 0);

    // read-only registers ignore writes
    write_check(ID, 32'h0);
    read_check(ID, ID_VALUE);
    write_check(STATUS, 32'hFFFF_FFFF);
    read_check(STATUS, 0);
    write_check(ERRLOG_ENTRY, 32'hFFFF_FFFF);
    read_check(ERRLOG_ENTRY, 0);
  endtask

  task automatic test_range_errors();
    write_check(cap_addr(1), BUF_FLITS - 3);
    write_check(cap_addr(1), BUF_FLITS + 1, 1'b1);
    write_check(cap_addr(1), 32'h8000_0000, 1'b1);
    write_check(cap_addr(1), 32'h0001_0000, 1'b1);
    read_check(cap_addr(1), BUF_FLITS - 3);
    expected_cap[1] = count_t'(BUF_FLITS - 3);

    // the single cap register is gone
    write_check(OLD_FLOW_CAP, 5, 1'b1);
    read_check(OLD_FLOW_CAP, 0, 1'b1);

    write_check(MAX_LEN, 3);
    write_check(MAX_LEN, 0, 1'b1);
    write_check(MAX_LEN, MAX_PKT_LEN + 1, 1'b1);
    write_check(MAX_LEN, 32'h0001_0002, 1'b1);
    read_check(MAX_LEN, 3);

    write_check(STALL_LIMIT, 32'h0001_0000, 1'b1);
    write_check(REPLAY_TIMEOUT, 32'h8000_0001, 1'b1);
    write_check(SCRUB_INTERVAL, 32'h0002_0040, 1'b1);
    write_check(NAK_LIMIT, 32'h0000_0100, 1'b1);
    read_check(STALL_LIMIT, 32'hFFFF);
    read_check(REPLAY_TIMEOUT, 32'h1234);
    read_check(SCRUB_INTERVAL, 0);
    read_check(NAK_LIMIT, 32'hA5);

    // a nonzero timeout below the acknowledge bound is refused, and 0 still turns the timer off
    write_check(REPLAY_TIMEOUT, REPLAY_TIMEOUT_MIN - 1, 1'b1);
    write_check(REPLAY_TIMEOUT, 1, 1'b1);
    write_check(REPLAY_TIMEOUT, 20, 1'b1);
    write_check(REPLAY_TIMEOUT, 32'h0001_0000, 1'b1);
    write_check(REPLAY_TIMEOUT, 32'h0001_0040, 1'b1);
    read_check(REPLAY_TIMEOUT, 32'h1234);
    check("cfg replay_timeout", 32'(cfg.replay_timeout), 32'h1234);
    write_check(REPLAY_TIMEOUT, REPLAY_TIMEOUT_MIN);
    read_check(REPLAY_TIMEOUT, REPLAY_TIMEOUT_MIN);
    write_check(REPLAY_TIMEOUT, 0);
    read_check(REPLAY_TIMEOUT, 0);
    check("cfg replay_timeout", 32'(cfg.replay_timeout), 0);
    write_check(REPLAY_TIMEOUT, 32'hFFFF);
    read_check(REPLAY_TIMEOUT, 32'hFFFF);
    write_check(REPLAY_TIMEOUT, 32'h1234);

    // unmapped addresses
    read_check(16'h000C, 0, 1'b1);
    read_check(16'h0006, 0, 1'b1);
    read_check(16'h0101, 0, 1'b1);
    read_check(16'h004C, 0, 1'b1);
    read_check(counter_addr(NUM_COUNTERS), 0, 1'b1);
    read_check(16'h01FC, 0, 1'b1);
    read_check(quantum_addr(NUM_FLOWS), 0, 1'b1);
    read_check(16'h1FFC, 0, 1'b1);
    read_check(cap_addr(NUM_FLOWS), 0, 1'b1);
    read_check(16'h2FFC, 0, 1'b1);
    read_check(16'h2002, 0, 1'b1);
    read_check(16'h3000, 0, 1'b1);
    read_check(16'hFFFC, 0, 1'b1);
    write_check(16'h000C, 32'hFFFF_FFFF, 1'b1);
    write_check(16'h0022, 32'h1, 1'b1);
    write_check(16'h3000, 32'h1, 1'b1);
    write_check(16'h1002, QUANTUM_MIN, 1'b1);
    write_check(16'h2001, 1, 1'b1);
    write_check(cap_addr(NUM_FLOWS), 1, 1'b1);
    write_check(16'h2FFC, 1, 1'b1);
    read_check(cap_addr(1), BUF_FLITS - 3);
    read_check(quantum_addr(0), QUANTUM_RESET);
  endtask

  task automatic test_counters();
    tm_events_t both;
    tm_events_t flit_in_only;
    tm_events_t replay_timeout_only;

    flit_in_only = '0;
    flit_in_only.flit_in = 1'b1;
    replay_timeout_only = '0;
    replay_timeout_only.replay_timeout = 1'b1;

    // the first and last field
    pulse(flit_in_only);
    pulse(flit_in_only);
    pulse(replay_timeout_only);
    read_check(counter_addr(0), 2);
    read_check(counter_addr(NUM_COUNTERS - 1), 1);

    for (int i = 0; i < NUM_COUNTERS; i++) begin
      for (int n = 0; n <= i % 4; n++) pulse(single_event(i));
    end
    pulse('1);
    check_counters();

    // clear by write, whatever the data
    write_check(counter_addr(3), 32'hDEAD_BEEF);
    expected_count[3] = 0;
    check_counters();

    // an event in the wait state of the clearing write is lost, others still count
    both = single_event(5) | single_event(6);
    write_check(counter_addr(5), 0, 1'b0, both);
    expected_count[5] = 0;
    expected_count[6]++;
    read_check(counter_addr(5), 0);
    read_check(counter_addr(6), 32'(expected_count[6]));

    for (int i = 0; i < NUM_COUNTERS; i++) begin
      write_check(counter_addr(i), 0);
      expected_count[i] = 0;
    end
    check_counters();
  endtask

  task automatic test_irq();
    tm_events_t e;
    logic [NUM_IRQ-1:0] expected_status;

    write_check(IRQ_STATUS, 32'hFFFF_FFFF);
    read_check(IRQ_STATUS, 0);

    // one source at a time
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      e = single_event(i);
      expected_status = '0;
      if (e.ecc_corrected) expected_status[IRQ_ECC_CORRECTED] = 1'b1;
      if (e.ecc_uncorrectable) expected_status[IRQ_ECC_UNCORRECTABLE] = 1'b1;
      if (e.parity_error || e.overlength || e.missing_tail || e.discard_headless ||
          e.discard_xoff || e.discard_nospace) begin
        expected_status[IRQ_INGRESS] = 1'b1;
      end
      if (e.stall_timeout) expected_status[IRQ_STALL] = 1'b1;
      if (e.nak || e.ack_damaged || e.replay_timeout) expected_status[IRQ_LINK] = 1'b1;
      if (e.flowtab_parity) expected_status[IRQ_FLOWTAB] = 1'b1;
      pulse(e);
      read_check(IRQ_STATUS, 32'(expected_status));
      check("irq masked", 32'(irq), 0);
      write_check(IRQ_STATUS, 32'hFFFF_FFFF);
      read_check(IRQ_STATUS, 0);
    end

    // clear only the ones written
    e = '0;
    e.ecc_corrected = 1'b1;
    e.stall_timeout = 1'b1;
    e.flowtab_parity = 1'b1;
    pulse(e);
    read_check(IRQ_STATUS, 32'h49);
    write_check(IRQ_STATUS, 32'h08);
    read_check(IRQ_STATUS, 32'h41);

    // irq follows status and enable
    write_check(IRQ_ENABLE, 32'h08);
    check("irq disabled source", 32'(irq), 0);
    write_check(IRQ_ENABLE, 32'h40);
    check("irq enabled source", 32'(irq), 1);
    write_check(IRQ_STATUS, 32'h40);
    check("irq after clear", 32'(irq), 0);

    // a source in the wait state of the clear keeps its bit
    e = '0;
    e.ecc_uncorrectable = 1'b1;
    write_check(IRQ_ENABLE, 32'h02);
    write_check(IRQ_STATUS, 32'hFF, 1'b0, e);
    read_check(IRQ_STATUS, 32'h02);
    check("irq on event during clear", 32'(irq), 1);
    write_check(IRQ_STATUS, 32'h02);
    check("irq cleared", 32'(irq), 0);

    // fatal and overflow are edge triggered
    write_check(IRQ_ENABLE, 32'hFF);
    @(negedge clk);
    guard_csr_fatal_accounting = 1'b1;
    repeat (2) @(negedge clk);
    check("irq on fatal", 32'(irq), 1);
    read_check(IRQ_STATUS, 32'h20);
    read_check(STATUS, 32'h1);
    write_check(IRQ_STATUS, 32'h20);
    read_check(IRQ_STATUS, 0);
    check("irq with fatal held", 32'(irq), 0);

    @(negedge clk);
    log_set_overflow = 1'b1;
    @(negedge clk);
    log_set_overflow = 1'b0;
    @(negedge clk);
    read_check(IRQ_STATUS, 32'h80);
    read_check(STATUS, 32'h0001_0001);
    write_check(IRQ_STATUS, 32'h80);
    read_check(IRQ_STATUS, 0);
    write_check(ERRLOG_CTRL, 32'h0);
    read_check(STATUS, 32'h0001_0001);
    write_check(ERRLOG_CTRL, 32'h1);
    read_check(STATUS, 32'h0000_0001);
    read_check(IRQ_STATUS, 0);

    // a broken link raises FATAL again while the accounting fault is still held
    @(negedge clk);
    egr_csr_fatal_link = 1'b1;
    repeat (2) @(negedge clk);
    check("irq on fatal link", 32'(irq), 1);
    read_check(IRQ_STATUS, 32'h20);
    read_check(STATUS, 32'h3);
    write_check(IRQ_STATUS, 32'h20);
    read_check(IRQ_STATUS, 0);
    read_check(STATUS, 32'h3);
    check("irq with fatal link held", 32'(irq), 0);
    @(negedge clk);
    egr_csr_fatal_link = 1'b0;
    write_check(IRQ_ENABLE, 0);
  endtask

  task automatic test_error_log();
    err_report_t entry[3];
    int pops_before;

    entry[0] = '{err_type: ERR_PARITY, flow : flow_t'(NUM_FLOWS - 1), info: 16'h000F};
    entry[1] = '{err_type: ERR_XOFF_DISCARD, flow : flow_t'(1), info: 16'hFFFF};
    entry[2] = '{err_type: ERR_ECC_CORRECTED, flow : flow_t'(0), info: 16'h0123};
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      log_push = 1'b1;
      log_push_entry = entry[i];
    end
    @(negedge clk);
    log_push = 1'b0;

    read_check(STATUS, 32'h0000_0301);
    for (int i = 0; i < 3; i++) begin
      read_check(ERRLOG_ENTRY, {entry[i].info, 3'b000, 9'(entry[i].flow), 4'(entry[i].err_type)});
      write_check(ERRLOG_POP, 32'h0);
      read_check(STATUS, 32'(((2 - i) << 8) | 1));
    end
    read_check(ERRLOG_ENTRY, 0);

    pops_before = log_pops;
    write_check(ERRLOG_POP, 32'h1);
    check("pop of empty log", 32'(log_pops), 32'(pops_before));
  endtask

  task automatic test_quanta();
    logic [31:0] value;

    write_check(quantum_addr(0), QUANTUM_MIN - 1, 1'b1);
    write_check(quantum_addr(0), QUANTUM_MAX + 1, 1'b1);
    write_check(quantum_addr(0), 32'h8000_0000 | QUANTUM_MIN, 1'b1);
    read_check(quantum_addr(0), QUANTUM_RESET);
    write_check(quantum_addr(0), QUANTUM_MIN);
    read_check(quantum_addr(0), QUANTUM_MIN);
    write_check(quantum_addr(0), QUANTUM_MAX);
    read_check(quantum_addr(0), QUANTUM_MAX);
    expected_quantum[0] = quantum_t'(QUANTUM_MAX);

    for (int f = 0; f < NUM_FLOWS; f++) begin
      value = 32'(QUANTUM_MIN + (f * 37) % (QUANTUM_MAX - QUANTUM_MIN + 1));
      write_check(quantum_addr(f), value);
      expected_quantum[f] = quantum_t'(value);
    end
    for (int f = 0; f < NUM_FLOWS; f++) begin
      read_check(quantum_addr(f), 32'(expected_quantum[f]));
      check("quantum table", 32'(quantum_table[f]), 32'(expected_quantum[f]));
    end
  endtask

  task automatic test_quarantine();
    int releases;

    // the lowest held flow and its valid bit
    sched_csr_held_valid = 1'b1;
    sched_csr_held_flow  = flow_t'(NUM_FLOWS - 1);
    read_check(QUARANTINE_FLOW, 32'h8000_0000 | (NUM_FLOWS - 1));
    sched_csr_held_flow = '0;
    read_check(QUARANTINE_FLOW, 32'h8000_0000);
    write_check(QUARANTINE_FLOW, 32'hFFFF_FFFF);
    read_check(QUARANTINE_FLOW, 32'h8000_0000);
    sched_csr_held_valid = 1'b0;
    sched_csr_held_flow  = flow_t'(1);
    read_check(QUARANTINE_FLOW, 0);

    // one release pulse per accepted write, none for a flow number out of range
    releases = release_count;
    write_check(QUARANTINE_RELEASE, 32'(NUM_FLOWS - 1));
    check("release pulses", 32'(release_count - releases), 1);
    check("released flow", 32'(release_last), NUM_FLOWS - 1);
    write_check(QUARANTINE_RELEASE, 0);
    check("release pulses", 32'(release_count - releases), 2);
    check("released flow", 32'(release_last), 0);
    write_check(QUARANTINE_RELEASE, NUM_FLOWS, 1'b1);
    write_check(QUARANTINE_RELEASE, 32'h8000_0001, 1'b1);
    check("release pulses after errors", 32'(release_count - releases), 2);
    read_check(QUARANTINE_RELEASE, 0);
    read_check(16'h0058, 0, 1'b1);
    read_check(16'h004C, 0, 1'b1);
  endtask

  // every entry of the cap window, one write pulse per accepted write
  task automatic test_caps();
    int writes;
    logic [31:0] value;

    writes = cap_writes;
    for (int f = 0; f < NUM_FLOWS; f++) begin
      value = 32'((f * 67 + 3) % (BUF_FLITS + 1));
      write_check(cap_addr(f), value);
      expected_cap[f] = count_t'(value);
    end
    check("cap write pulses", 32'(cap_writes - writes), NUM_FLOWS);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      read_check(cap_addr(f), 32'(expected_cap[f]));
      check("cap table", 32'(cap_table[f]), 32'(expected_cap[f]));
    end
    writes = cap_writes;
    write_check(cap_addr(0), BUF_FLITS + 1, 1'b1);
    write_check(cap_addr(0), 32'hFFFF_FFFF, 1'b1);
    check("cap write pulses after errors", 32'(cap_writes - writes), 0);
    write_check(cap_addr(0), 0);
    write_check(cap_addr(0), BUF_FLITS);
    expected_cap[0] = count_t'(BUF_FLITS);
    read_check(cap_addr(0), BUF_FLITS);
  endtask

  task automatic write_strobe_check(input logic [15:0] addr, input logic [31:0] data,
                                    input logic [3:0] strobes, input tm_events_t wait_events = '0);
    pstrb = strobes;
    write_check(addr, data, 1'b1, wait_events);
    pstrb = 4'hF;
  endtask

  // a write without all four byte strobes is refused everywhere and changes nothing
  task automatic test_strobes();
    logic [3:0] partial[5];
    tm_events_t e;
    int pops_before;
    int releases;
    int writes;

    partial = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE};
    foreach (partial[i]) begin
      write_strobe_check(CTRL, 32'h1, partial[i]);
      write_strobe_check(MAX_LEN, 32'h2, partial[i]);
      write_strobe_check(STALL_LIMIT, 32'h0101, partial[i]);
      write_strobe_check(REPLAY_TIMEOUT, 32'h0101, partial[i]);
      write_strobe_check(SCRUB_INTERVAL, 32'h0101, partial[i]);
      write_strobe_check(NAK_LIMIT, 32'h01, partial[i]);
      write_strobe_check(IRQ_ENABLE, 32'hFF, partial[i]);
      write_strobe_check(ID, 32'h0, partial[i]);
      write_strobe_check(STATUS, 32'h0, partial[i]);
      write_strobe_check(16'h000C, 32'h0, partial[i]);
    end
    read_check(CTRL, 0);
    read_check(MAX_LEN, 3);
    read_check(STALL_LIMIT, 32'hFFFF);
    read_check(REPLAY_TIMEOUT, 32'h1234);
    read_check(SCRUB_INTERVAL, 0);
    read_check(NAK_LIMIT, 32'hA5);
    read_check(IRQ_ENABLE, 0);

    // quantum and cap entries
    writes = cap_writes;
    write_check(quantum_addr(2 % NUM_FLOWS), QUANTUM_MIN);
    write_strobe_check(quantum_addr(2 % NUM_FLOWS), QUANTUM_MAX, 4'h1);
    write_strobe_check(quantum_addr(2 % NUM_FLOWS), QUANTUM_MAX, 4'h3);
    read_check(quantum_addr(2 % NUM_FLOWS), QUANTUM_MIN);
    expected_quantum[2%NUM_FLOWS] = quantum_t'(QUANTUM_MIN);
    write_check(cap_addr(2 % NUM_FLOWS), 7);
    write_strobe_check(cap_addr(2 % NUM_FLOWS), 1, 4'h1);
    write_strobe_check(cap_addr(2 % NUM_FLOWS), 1, 4'hE);
    read_check(cap_addr(2 % NUM_FLOWS), 7);
    expected_cap[2%NUM_FLOWS] = count_t'(7);
    check("cap write pulses with strobes", 32'(cap_writes - writes), 1);

    // write-one-to-clear status keeps its bits
    e = '0;
    e.ecc_corrected = 1'b1;
    e.stall_timeout = 1'b1;
    pulse(e);
    read_check(IRQ_STATUS, 32'h09);
    write_strobe_check(IRQ_STATUS, 32'hFF, 4'h1);
    write_strobe_check(IRQ_STATUS, 32'hFF, 4'h0);
    read_check(IRQ_STATUS, 32'h09);
    write_check(IRQ_STATUS, 32'hFF);
    read_check(IRQ_STATUS, 0);

    // a refused counter clear leaves the count, and an event in its wait state still counts
    pulse(single_event(4));
    write_strobe_check(counter_addr(4), 0, 4'h7, single_event(4));
    expected_count[4]++;
    read_check(counter_addr(4), 32'(expected_count[4]));

    // error log pop and overflow clear
    @(negedge clk);
    log_push = 1'b1;
    log_push_entry = '{err_type: ERR_STALL, flow : flow_t'(1), info: 16'h0001};
    log_set_overflow = 1'b1;
    @(negedge clk);
    log_push = 1'b0;
    log_set_overflow = 1'b0;
    pops_before = log_pops;
    write_strobe_check(ERRLOG_POP, 0, 4'h1);
    check("pop with strobes", 32'(log_pops), 32'(pops_before));
    write_strobe_check(ERRLOG_CTRL, 1, 4'h1);
    read_check(STATUS, 32'h0001_0101);
    write_check(ERRLOG_POP, 0);
    write_check(ERRLOG_CTRL, 1);
    read_check(STATUS, 32'h0000_0001);
    write_check(IRQ_STATUS, 32'hFF);

    // release
    releases = release_count;
    write_strobe_check(QUARANTINE_RELEASE, 1, 4'h1);
    check("release with strobes", 32'(release_count - releases), 0);

    // strobes are ignored on reads
    pstrb = 4'h0;
    read_check(ID, ID_VALUE);
    read_check(cap_addr(2 % NUM_FLOWS), 7);
    pstrb = 4'hF;
  endtask

  // one read with a new pwdata and pstrb in its setup cycle and in each access cycle
  task automatic read_changing_data(input logic [15:0] addr, input logic [31:0] data[3],
                                    input logic [3:0] strobes[3], input logic [31:0] expected);
    logic [31:0] read_data;
    logic error;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = 1'b0;
    pwdata = data[0];
    pstrb = strobes[0];
    @(negedge clk);
    penable = 1'b1;
    pwdata = data[1];
    pstrb = strobes[1];
    @(negedge clk);
    pwdata = data[2];
    pstrb = strobes[2];
    if (pready !== 1'b1) begin
      $error("read at %h without pready in its second access cycle", addr);
      errors++;
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pstrb = 4'hF;
    check($sformatf("read %h with changing pwdata", addr), read_data, expected);
    check($sformatf("read %h with changing pwdata error", addr), 32'(error), 0);
  endtask

  // reads with pwdata changing in every cycle return the register and write nothing
  task automatic test_read_pwdata();
    logic [3:0] low[3];
    logic [31:0] status;
    logic error;
    tm_events_t e;
    int pops_before;

    low = '{4'h0, 4'h0, 4'h0};
    read_changing_data(ID, '{32'h1234_5678, 32'h1234_5678, 32'h9ABC_DEF0}, low, ID_VALUE);
    read_changing_data(ID, '{$urandom(), $urandom(), $urandom()}, low, ID_VALUE);

    // a counter is not cleared
    pulse(single_event(2));
    pulse(single_event(2));
    read_changing_data(counter_addr(2), '{32'h0, 32'hFFFF_FFFF, 32'h0}, low,
                       32'(expected_count[2]));
    read_check(counter_addr(2), 32'(expected_count[2]));

    // status, interrupt bit and error log entry stay
    e = '0;
    e.stall_timeout = 1'b1;
    pulse(e);
    @(negedge clk);
    log_push = 1'b1;
    log_push_entry = '{err_type: ERR_STALL, flow : flow_t'(2), info: 16'h0002};
    @(negedge clk);
    log_push = 1'b0;
    apb_transfer(STATUS, 1'b0, '0, '0, status, error);
    check("read STATUS error", 32'(error), 0);
    read_changing_data(STATUS, '{$urandom(), $urandom(), $urandom()}, low, status);
    read_changing_data(IRQ_STATUS, '{32'hFFFF_FFFF, 32'h0000_00FF, 32'hFFFF_FFFF}, low, 32'h08);
    pops_before = log_pops;
    read_changing_data(ERRLOG_POP, '{$urandom(), 32'h0, $urandom()}, low, 0);
    check("pop by a read", 32'(log_pops), 32'(pops_before));
    read_check(STATUS, status);
    read_check(IRQ_STATUS, 32'h08);
    write_check(ERRLOG_POP, 0);
    write_check(IRQ_STATUS, 32'hFF);

    // pstrb changes too, which APB4 does not let a requester do on reads
    read_changing_data(CTRL, '{32'h1, 32'h1, 32'hFFFF_FFFF}, '{4'hF, 4'h1, 4'h8}, 0);
    read_changing_data(cap_addr(2 % NUM_FLOWS), '{$urandom(), $urandom(), 32'h0},
                       '{4'h1, 4'hE, 4'hF}, 32'(expected_cap[2%NUM_FLOWS]));
    read_changing_data(quantum_addr(2 % NUM_FLOWS), '{32'h0, $urandom(), $urandom()},
                       '{4'hF, 4'h0, 4'h5}, 32'(expected_quantum[2%NUM_FLOWS]));
    read_check(CTRL, 0);
    check("cfg quarantine_hold", 32'(cfg.quarantine_hold), 0);
    read_check(cap_addr(2 % NUM_FLOWS), 32'(expected_cap[2%NUM_FLOWS]));
    read_check(quantum_addr(2 % NUM_FLOWS), 32'(expected_quantum[2%NUM_FLOWS]));
  endtask

  // random accesses to configuration registers and quanta against a plain model
  task automatic test_random();
    logic [15:0] limit_addr[4];
    logic [31:0] limit_value[4];
    logic [31:0] limit_mask[4];
    logic [31:0] max_len_value;
    logic [31:0] data;
    logic [31:0] read_data;
    logic error;
    logic bad_value;
    logic write;
    int kind;
    logic [1:0] slot;
    int flow;

    limit_addr = '{STALL_LIMIT, REPLAY_TIMEOUT, SCRUB_INTERVAL, NAK_LIMIT};
    limit_mask = '{32'hFFFF, 32'hFFFF, 32'hFFFF, 32'hFF};
    for (int i = 0; i < 4; i++) begin
      apb_transfer(limit_addr[i], 1'b0, '0, '0, limit_value[i], error);
    end
    apb_transfer(MAX_LEN, 1'b0, '0, '0, max_len_value, error);

    for (int n = 0; n < NUM_RANDOM; n++) begin
      kind  = $urandom_range(0, 4);
      write = 1'(($urandom_range(0, 1)));
      data  = ($urandom_range(0, 3) == 0) ? $urandom() : $urandom_range(0, 2 * BUF_FLITS);
      case (kind)
        0: begin
          slot = 2'($urandom_range(0, 3));
          apb_transfer(limit_addr[slot], write, data, '0, read_data, error);
          if (write) begin
            bad_value = (data & ~limit_mask[slot]) != 0;
            if (limit_addr[slot] == REPLAY_TIMEOUT && data != 0 && data < REPLAY_TIMEOUT_MIN) begin
              bad_value = 1'b1;
            end
            check("random limit error", 32'(error), 32'(bad_value));
            if (!bad_value) limit_value[slot] = data;
          end else begin
            check("random limit", read_data, limit_value[slot]);
          end
        end
        1: begin
          flow  = $urandom_range(0, NUM_FLOWS - 1);
          pstrb = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 14)) : 4'hF;
          apb_transfer(cap_addr(flow), write, data, '0, read_data, error);
          if (write) begin
            bad_value = data > BUF_FLITS || pstrb != 4'hF;
            check("random cap error", 32'(error), 32'(bad_value));
            if (!bad_value) expected_cap[flow] = count_t'(data);
          end else begin
            check("random cap", read_data, 32'(expected_cap[flow]));
            check("random cap read error", 32'(error), 0);
          end
          pstrb = 4'hF;
        end
        2: begin
          data = data % (2 * MAX_PKT_LEN);
          apb_transfer(MAX_LEN, write, data, '0, read_data, error);
          if (write) begin
            check("random length error", 32'(error), 32'(data == 0 || data > MAX_PKT_LEN));
            if (data != 0 && data <= MAX_PKT_LEN) max_len_value = data;
          end else begin
            check("random length", read_data, max_len_value);
          end
        end
        3: begin
          flow = $urandom_range(0, NUM_FLOWS - 1);
          if (data > 32'(QUANTUM_MAX + 2)) data = data % (QUANTUM_MAX + 2);
          apb_transfer(quantum_addr(flow), write, data, '0, read_data, error);
          if (write) begin
            check("random quantum error", 32'(error),
                  32'(data < QUANTUM_MIN || data > QUANTUM_MAX));
            if (data >= QUANTUM_MIN && data <= QUANTUM_MAX) begin
              expected_quantum[flow] = quantum_t'(data);
            end
          end else begin
            check("random quantum", read_data, 32'(expected_quantum[flow]));
          end
        end
        default: begin
          read_check(16'(16'h0200 + 4 * $urandom_range(0, 32'h037F)), 0, 1'b1);
        end
      endcase
    end
    check("cfg max_pkt_len", 32'(cfg.max_pkt_len), max_len_value);
    for (int f = 0; f < NUM_FLOWS; f++) begin
      check("random cap table", 32'(cap_table[f]), 32'(expected_cap[f]));
    end
    check("cfg stall_limit", 32'(cfg.stall_limit), limit_value[0]);
    check("cfg replay_timeout", 32'(cfg.replay_timeout), limit_value[1]);
    check("cfg nak_limit", 32'(cfg.nak_limit), limit_value[3]);
  endtask

  // transfers without an idle cycle between them
  task automatic test_back_to_back();
    logic [31:0] data;
    logic error;

    apb_transfer(cap_addr(NUM_FLOWS - 1), 1'b1, 32'(BUF_FLITS / 2), '0, data, error, 1'b0);
    apb_transfer(cap_addr(NUM_FLOWS - 1), 1'b0, '0, '0, data, error, 1'b0);
    check("back-to-back cap", data, BUF_FLITS / 2);
    apb_transfer(cap_addr(0), 1'b1, 32'(BUF_FLITS / 4), '0, data, error, 1'b0);
    apb_transfer(cap_addr(NUM_FLOWS - 1), 1'b0, '0, '0, data, error, 1'b0);
    check("back-to-back cap of another flow", data, BUF_FLITS / 2);
    apb_transfer(cap_addr(0), 1'b0, '0, '0, data, error, 1'b0);
    check("back-to-back cap after another read", data, BUF_FLITS / 4);
    expected_cap[NUM_FLOWS-1] = count_t'(BUF_FLITS / 2);
    expected_cap[0] = count_t'(BUF_FLITS / 4);
    apb_transfer(quantum_addr(1), 1'b1, 32'(QUANTUM_MIN + 1), '0, data, error, 1'b0);
    apb_transfer(quantum_addr(1), 1'b0, '0, '0, data, error, 1'b0);
    check("back-to-back quantum", data, QUANTUM_MIN + 1);
    apb_transfer(16'h000C, 1'b0, '0, '0, data, error, 1'b0);
    check("back-to-back unmapped error", 32'(error), 1);
    apb_transfer(ID, 1'b0, '0, '0, data, error);
    check("back-to-back id", data, ID_VALUE);
    check("back-to-back id error", 32'(error), 0);
    expected_quantum[1] = quantum_t'(QUANTUM_MIN + 1);
  endtask

  // reset in the wait state of a write, then an access in the first cycle out of reset
  task automatic test_reset_in_access();
    logic [31:0] data;
    logic error;

    write_check(cap_addr(1), 5);
    pulse(single_event(0));
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = cap_addr(1);
    pwrite = 1'b1;
    pwdata = 9;
    @(negedge clk);
    penable = 1'b1;
    #1 rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (pready !== 1'b0) begin
      $error("pready high in reset");
      errors++;
    end
    guard_csr_fatal_accounting = 1'b0;
    egr_csr_fatal_link = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < NUM_COUNTERS; i++) expected_count[i] = 0;
    for (int f = 0; f < NUM_FLOWS; f++) expected_quantum[f] = quantum_t'(QUANTUM_RESET);
    for (int f = 0; f < NUM_FLOWS; f++) expected_cap[f] = count_t'(FLOW_CAP_RESET);

    // the driver starts its setup phase on the first edge after the release
    apb_transfer(cap_addr(1), 1'b0, '0, '0, data, error);
    check("cap after reset", data, BUF_FLITS);
    check("error after reset", 32'(error), 0);
    check_reset_values();

    // a cap write as the first access after a reset
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_transfer(cap_addr(1), 1'b1, 32'd0, '0, data, error, 1'b0);
    check("cap write error after reset", 32'(error), 0);
    apb_transfer(cap_addr(1), 1'b0, '0, '0, data, error);
    check("cap written first after reset", data, 0);
    check("cap table after reset", 32'(cap_table[1]), 0);
    expected_cap[1] = '0;
  endtask

  initial begin
    errors = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    events = '0;
    log_push = 1'b0;
    log_push_entry = '0;
    log_set_overflow = 1'b0;
    guard_csr_fatal_accounting = 1'b0;
    egr_csr_fatal_link = 1'b0;
    sched_csr_held_valid = 1'b0;
    sched_csr_held_flow = '0;

    apply_reset();
    check_reset_values();
    test_read_write();
    test_range_errors();
    test_counters();
    test_irq();
    test_error_log();
    test_quanta();
    test_quarantine();
    test_caps();
    test_strobes();
    test_read_pwdata();
    test_random();
    test_back_to_back();
    test_reset_in_access();

    repeat (4) @(negedge clk);
    if (log_underflow) errors++;
    if (errors == 0) begin
      $display("tb_csr: 1 passed, 0 failed");
    end else begin
      $error("tb_csr: %0d checks failed", errors);
      $display("tb_csr: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
