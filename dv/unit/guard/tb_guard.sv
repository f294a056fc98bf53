module tb_guard;
  import ro_pkg::*;

  localparam int LogCountW = $clog2(ERRLOG_DEPTH + 1);
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegErrlogEntry = 16'h0040;
  localparam logic [15:0] RegErrlogPop = 16'h0044;
  localparam logic [15:0] RegStallCounter = 16'h0100 + 16'(4 * 15);
  localparam int BalancedCycles = 20_000;
  localparam int AddedEnds = 6;
  // the flag is a register behind the compare, so a few cycles are allowed for it to rise
  localparam int FatalLatency = 4;
  localparam int StickyCycles = 200;

  typedef enum int {
    FAULT_NONE,
    FAULT_LOST_FREE,
    FAULT_LONG_PACKET,
    FAULT_SHORT_END,
    FAULT_SHORT_DRAIN
  } fault_e;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the design resets asynchronously while the checkers sample reset on the clock
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // bus
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // guard inputs
  csr_cfg_t cfg;
  count_t fbuf_free_count;
  count_t fbuf_guard_read_count;
  count_t ing_guard_open_count;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;
  logic guard_fbuf_stall_stomp;
  err_report_t no_report;

  // guard to registers
  logic guard_csr_log_valid;
  err_report_t guard_csr_log_entry;
  logic [LogCountW-1:0] guard_csr_log_count;
  logic guard_csr_log_overflow;
  logic csr_guard_log_pop;
  logic csr_guard_log_clear_overflow;
  logic guard_csr_fatal_accounting;
  tm_events_t guard_events;

  // register outputs that this bench leaves open
  logic csr_sched_quantum_write_valid;
  flow_t csr_sched_quantum_write_flow;
  quantum_t csr_sched_quantum_write_value;
  flow_t csr_sched_quantum_read_flow;
  logic csr_ing_cap_write_valid;
  flow_t csr_ing_cap_write_flow;
  count_t csr_ing_cap_write_value;
  flow_t csr_ing_cap_read_flow;
  logic csr_sched_release_valid;
  flow_t csr_sched_release_flow;

  int errors;

  ro_guard u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .fbuf_free_count             (fbuf_free_count),
      .fbuf_guard_read_count       (fbuf_guard_read_count),
      .ing_guard_open_count        (ing_guard_open_count),
      .ing_guard_pkt_in_valid_s1   (ing_guard_pkt_in_valid_s1),
      .ing_guard_pkt_in_s1         (ing_guard_pkt_in_s1),
      .fbuf_pkt_end_s3             (fbuf_pkt_end_s3),
      .fbuf_drain_end              (fbuf_drain_end),
      .fbuf_pkt_end_valid_s3       (fbuf_pkt_end_valid_s3),
      .fbuf_drain_end_valid        (fbuf_drain_end_valid),
      .fbuf_guard_starved          (1'b0),
      .guard_fbuf_stall_stomp      (guard_fbuf_stall_stomp),
      .ing_guard_err_valid         ('0),
      .ing_guard_err               ('{default: no_report}),
      .fbuf_guard_err_valid        ('0),
      .fbuf_guard_err              ('{default: no_report}),
      .sched_guard_err_valid       (1'b0),
      .sched_guard_err             (no_report),
      .egr_guard_err_valid         (1'b0),
      .egr_guard_err               (no_report),
      .guard_csr_log_valid         (guard_csr_log_valid),
      .guard_csr_log_entry         (guard_csr_log_entry),
      .guard_csr_log_count         (guard_csr_log_count),
      .guard_csr_log_overflow      (guard_csr_log_overflow),
      .csr_guard_log_pop           (csr_guard_log_pop),
      .csr_guard_log_clear_overflow(csr_guard_log_clear_overflow),
      .guard_csr_fatal_accounting  (guard_csr_fatal_accounting),
      .guard_events                (guard_events)
  );

  // the register block shows the flag, the log and the interrupt at the bus
  ro_csr u_csr (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .paddr                        (paddr),
      .psel                         (psel),
      .penable                      (penable),
      .pwrite                       (pwrite),
      .pwdata                       (pwdata),
      .pstrb                        (4'hF),
      .pprot                        (3'b000),
      .prdata                       (prdata),
      .pready                       (pready),
      .pslverr                      (pslverr),
      .irq                          (irq),
      .cfg                          (cfg),
      .events                       (guard_events),
      .csr_sched_quantum_write_valid(csr_sched_quantum_write_valid),
      .csr_sched_quantum_write_flow (csr_sched_quantum_write_flow),
      .csr_sched_quantum_write_value(csr_sched_quantum_write_value),
      .csr_sched_quantum_read_flow  (csr_sched_quantum_read_flow),
      .sched_csr_quantum_read_value (quantum_t'(QUANTUM_RESET)),
      .csr_ing_cap_write_valid      (csr_ing_cap_write_valid),
      .csr_ing_cap_write_flow       (csr_ing_cap_write_flow),
      .csr_ing_cap_write_value      (csr_ing_cap_write_value),
      .csr_ing_cap_read_flow        (csr_ing_cap_read_flow),
      .ing_csr_cap_read_value       (count_t'(BUF_FLITS)),
      .csr_sched_release_valid      (csr_sched_release_valid),
      .csr_sched_release_flow       (csr_sched_release_flow),
      .sched_csr_held_valid         (1'b0),
      .sched_csr_held_flow          ('0),
      .guard_csr_log_valid          (guard_csr_log_valid),
      .guard_csr_log_entry          (guard_csr_log_entry),
      .guard_csr_log_count          (guard_csr_log_count),
      .guard_csr_log_overflow       (guard_csr_log_overflow),
      .csr_guard_log_pop            (csr_guard_log_pop),
      .csr_guard_log_clear_overflow (csr_guard_log_clear_overflow),
      .guard_csr_fatal_accounting   (guard_csr_fatal_accounting),
      .egr_csr_fatal_link           (1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A buffer model behind the guard's count inputs. An event strobed in one cycle changes the
  // counts from the next cycle, as the buffer and the intake do, so the free count plus the stored
  // total plus the open packet's flits, less the flits read, stays at BUF_FLITS.
  bit traffic_on;
  int write_percent;
  int read_percent;
  int added_left;
  fault_e fault_kind;
  bit fault_armed;
  longint fault_cycle;
  longint fatal_cycle;
  longint cycle;

  int free_flits;
  int open_flits;
  int read_flits;
  int stored_total;
  int packet_length;
  int lost_free;
  int added_seen;

  function automatic void reset_buffer();
    free_flits = BUF_FLITS;
    open_flits = 0;
    read_flits = 0;
    stored_total = 0;
    packet_length = 1;
    lost_free = 0;
    added_seen = 0;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  // the fault replaces this cycle's event of its kind, once its kind can happen
  function automatic bit fault_now(fault_e kind);
    if (!fault_armed || fault_kind != kind) return 1'b0;
    fault_armed = 1'b0;
    fault_cycle = cycle;
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    int next_free;
    int next_open;
    int next_read;
    int next_total;

    cycle++;
    if (guard_csr_fatal_accounting && fatal_cycle < 0) fatal_cycle = cycle;
    ing_guard_pkt_in_valid_s1 = 1'b0;
    ing_guard_pkt_in_s1 = '0;
    fbuf_pkt_end_valid_s3 = 1'b0;
    fbuf_pkt_end_s3 = '0;
    fbuf_drain_end_valid = 1'b0;
    fbuf_drain_end = '0;
    if (!rst_n) reset_buffer();
    next_free  = free_flits;
    next_open  = open_flits;
    next_read  = read_flits;
    next_total = stored_total;

    if (rst_n && traffic_on) begin
      // a lost free entry, from this cycle on
      if (fault_now(FAULT_LOST_FREE)) lost_free = 1;

      // intake: a flit of the open packet, the tail with its stored packet
      if (free_flits > 0 && chance(write_percent)) begin
        next_free--;
        if (open_flits + 1 >= packet_length) begin
          ing_guard_pkt_in_valid_s1 = 1'b1;
          ing_guard_pkt_in_s1.flow = flow_t'($urandom);
          ing_guard_pkt_in_s1.len = len_t'(open_flits + 1);
          next_total += open_flits + 1;
          next_open = 0;
          packet_length = int'($urandom_range(MAX_PKT_LEN, 1));
          if (fault_now(FAULT_LONG_PACKET)) ing_guard_pkt_in_s1.len = len_t'(open_flits + 2);
        end else begin
          next_open++;
        end
      end

      // reads of stored flits, each freed in its cycle
      if (stored_total - read_flits > 0 && read_flits < MAX_PKT_LEN && chance(read_percent)) begin
        next_free++;
        next_read++;
      end

      // Ends take off the flits read so far. A watchdog end counts its added flit in its length
      // and the guard takes off one flit less.
      if (read_flits > 0 && next_read == read_flits && chance(30)) begin
        next_total -= read_flits;
        next_read = 0;
        if (chance(30)) begin
          fbuf_drain_end_valid = 1'b1;
          fbuf_drain_end.flow = flow_t'($urandom);
          fbuf_drain_end.len = len_t'(read_flits);
          if (read_flits > 1 && fault_now(FAULT_SHORT_DRAIN))
            fbuf_drain_end.len = len_t'(read_flits - 1);
        end else begin
          fbuf_pkt_end_valid_s3 = 1'b1;
          fbuf_pkt_end_s3.flow = flow_t'($urandom);
          fbuf_pkt_end_s3.len = len_t'(read_flits);
          fbuf_pkt_end_s3.stomp = 1'($urandom);
          fbuf_pkt_end_s3.ecc_error = 1'($urandom);
          if (added_left > 0 && read_flits < MAX_PKT_LEN && chance(5)) begin
            added_left--;
            added_seen++;
            fbuf_pkt_end_s3.added = 1'b1;
            fbuf_pkt_end_s3.stomp = 1'b1;
            fbuf_pkt_end_s3.len = len_t'(read_flits + 1);
          end
          if (read_flits > 1 && fault_now(FAULT_SHORT_END))
            fbuf_pkt_end_s3.len = len_t'(read_flits - 1);
        end
      end
    end

    // the counts of this cycle, the events of the cycle before applied
    fbuf_free_count = count_t'(free_flits - lost_free);
    ing_guard_open_count = count_t'(open_flits);
    fbuf_guard_read_count = count_t'(read_flits);
    free_flits = next_free;
    open_flits = next_open;
    read_flits = next_read;
    stored_total = next_total;
  end

  // bus driver, inputs change on the falling edge
  task automatic apb_access(input logic [15:0] address, input bit write, input logic [31:0] data,
                            output logic [31:0] read_data);
    int waits = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = address;
    pwrite = write;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    while (!pready && waits < 4) begin
      waits++;
      @(negedge clk);
    end
    if (!pready || pslverr) begin
      $error("access to %h: pready %0b, pslverr %0b", address, pready, pslverr);
      errors++;
    end
    read_data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] value);
    apb_access(address, 1'b0, '0, value);
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] value);
    logic [31:0] unused;
    apb_access(address, 1'b1, value, unused);
  endtask

  task automatic check(input string what, input longint actual, input longint expected);
    if (actual != expected) begin
      $error("%s: %0d, expected %0d", what, actual, expected);
      errors++;
    end
  endtask

  task automatic apply_reset();
    traffic_on = 1'b0;
    fault_armed = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    reg_write(RegIrqEnable, 32'(1) << IRQ_FATAL);
  endtask

  // every entry left in the error log, popped, by type
  task automatic pop_log(output int by_type[16]);
    logic [31:0] value;
    foreach (by_type[i]) by_type[i] = 0;
    for (int i = 0; i < ERRLOG_DEPTH; i++) begin
      reg_read(RegErrlogEntry, value);
      if (value == 0) break;
      by_type[value[3:0]]++;
      reg_write(RegErrlogPop, 0);
    end
  endtask

  // A balanced run through a full and an empty buffer raises no flag, no accounting entry and no
  // interrupt. The watchdog ends log and count a stall each.
  task automatic test_balanced();
    int by_type[16];
    logic [31:0] value;
    bit raised = 1'b0;
    int fullest = BUF_FLITS;

    apply_reset();
    added_left = AddedEnds;
    traffic_on = 1'b1;
    for (int i = 0; i < BalancedCycles; i++) begin
      if (i % 2000 == 0) begin
        write_percent = chance(50) ? 90 : 40;
        read_percent  = (write_percent == 90) ? 30 : 95;
      end
      @(negedge clk);
      raised |= guard_csr_fatal_accounting || irq;
      if (free_flits < fullest) fullest = free_flits;
    end
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
    $display("tb_guard: balanced run, %0d watchdog ends, fewest free entries %0d", added_seen,
             fullest);
    check("fatal flag or irq in a balanced run", raised, 0);
    check("fewest free entries", fullest, 0);
    reg_read(RegStatus, value);
    check("STATUS.FATAL_ACCOUNTING after a balanced run", value[0], 0);
    reg_read(RegIrqStatus, value);
    check("IRQ_STATUS.FATAL after a balanced run", value[IRQ_FATAL], 0);
    reg_read(RegStallCounter, value);
    check("stall_timeout count", value, added_seen);
    pop_log(by_type);
    check("stall entries", by_type[ERR_STALL], added_seen);
    check("accounting entries", by_type[ERR_ACCOUNTING], 0);
  endtask

  // One imbalance under traffic: the flag rises, STATUS.FATAL_ACCOUNTING and IRQ_STATUS.FATAL are
  // set, irq follows and the oldest log entry is the accounting error. The flag stays after a lost
  // free entry is found again and after IRQ_STATUS.FATAL is cleared, and a reset clears it.
  task automatic test_fault(input fault_e kind);
    int by_type[16];
    logic [31:0] value;
    longint waited;

    apply_reset();
    added_left = 0;
    write_percent = 60;
    read_percent = 60;
    traffic_on = 1'b1;
    repeat (200) @(negedge clk);
    check("fatal flag before the fault", guard_csr_fatal_accounting, 0);
    fault_kind  = kind;
    fatal_cycle = -1;
    fault_armed = 1'b1;
    while (fault_armed) @(negedge clk);
    repeat (100) @(negedge clk);
    waited = fatal_cycle - fault_cycle;
    traffic_on = 1'b0;
    $display("tb_guard: %s, fatal flag %0d cycles after the unbalanced cycle", kind.name(), waited);
    check($sformatf("%s raises the fatal flag", kind.name()), guard_csr_fatal_accounting, 1);
    if (fatal_cycle < 0 || waited > FatalLatency) begin
      $error("%s: fatal flag %0d cycles after the unbalanced cycle", kind.name(), waited);
      errors++;
    end
    check($sformatf("%s irq", kind.name()), irq, 1);
    reg_read(RegStatus, value);
    check($sformatf("%s STATUS.FATAL_ACCOUNTING", kind.name()), value[0], 1);
    check($sformatf("%s STATUS.FATAL_LINK", kind.name()), value[1], 0);
    reg_read(RegIrqStatus, value);
    check($sformatf("%s IRQ_STATUS.FATAL", kind.name()), value[IRQ_FATAL], 1);
    reg_read(RegErrlogEntry, value);
    check($sformatf("%s oldest log entry type", kind.name()), value[3:0], ERR_ACCOUNTING);

    // the lost entry found again, and the interrupt bit cleared
    lost_free = 0;
    reg_write(RegIrqStatus, 32'(1) << IRQ_FATAL);
    repeat (StickyCycles) @(negedge clk);
    check($sformatf("%s fatal flag kept", kind.name()),
          guard_csr_fatal_accounting, 1);
    check($sformatf("%s irq after IRQ_STATUS.FATAL cleared", kind.name()), irq, 0);
    reg_read(RegStatus, value);
    check($sformatf("%s STATUS.FATAL_ACCOUNTING stays", kind.name()), value[0], 1);
    pop_log(by_type);
    if (by_type[ERR_ACCOUNTING] == 0) begin
      $error("%s: no accounting entry in the error log", kind.name());
      errors++;
    end

    rst_n = 1'b0;
    @(negedge clk);
    check($sformatf("%s fatal flag in reset", kind.name()), guard_csr_fatal_accounting, 0);
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    fatal_cycle = -1;
    rst_n = 1'b0;
    fbuf_free_count = count_t'(BUF_FLITS);
    fbuf_guard_read_count = '0;
    ing_guard_open_count = '0;
    ing_guard_pkt_in_valid_s1 = 1'b0;
    ing_guard_pkt_in_s1 = '0;
    fbuf_pkt_end_valid_s3 = 1'b0;
    fbuf_pkt_end_s3 = '0;
    fbuf_drain_end_valid = 1'b0;
    fbuf_drain_end = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    no_report = '0;
    traffic_on = 1'b0;
    fault_armed = 1'b0;
    fault_kind = FAULT_NONE;
    added_left = 0;
    write_percent = 50;
    read_percent = 50;
    reset_buffer();

    test_balanced();
    test_fault(FAULT_LOST_FREE);
    test_fault(FAULT_LONG_PACKET);
    test_fault(FAULT_SHORT_END);
    test_fault(FAULT_SHORT_DRAIN);
    test_balanced();

    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("tb_guard: 1 passed, 0 failed");
    end else begin
      $error("tb_guard: %0d checks failed", errors);
      $display("tb_guard: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
