module ro_guard
  import ro_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the stall limit applies here
    input  csr_cfg_t                                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  count_t                                   fbuf_free_count,
    input  count_t                                   fbuf_guard_read_count,
    input  count_t                                   ing_guard_open_count,
    input  logic                                     ing_guard_pkt_in_valid_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    // the accounting takes lengths only, and a stall report the flow of its packet
    input  pkt_in_t                                  ing_guard_pkt_in_s1,
    input  pkt_end_t                                 fbuf_pkt_end_s3,
    input  pkt_in_t                                  fbuf_drain_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     fbuf_pkt_end_valid_s3,
    input  logic                                     fbuf_drain_end_valid,
    input  logic                                     fbuf_guard_starved,
    output logic                                     guard_fbuf_stall_stomp,
    input  logic        [       NUM_ING_REPORTS-1:0] ing_guard_err_valid,
    input  err_report_t [       NUM_ING_REPORTS-1:0] ing_guard_err,
    input  logic        [      NUM_FBUF_REPORTS-1:0] fbuf_guard_err_valid,
    input  err_report_t [      NUM_FBUF_REPORTS-1:0] fbuf_guard_err,
    input  logic                                     sched_guard_err_valid,
    input  err_report_t                              sched_guard_err,
    input  logic                                     egr_guard_err_valid,
    input  err_report_t                              egr_guard_err,
    output logic                                     guard_csr_log_valid,
    output err_report_t                              guard_csr_log_entry,
    output logic        [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count,
    output logic                                     guard_csr_log_overflow,
    input  logic                                     csr_guard_log_pop,
    input  logic                                     csr_guard_log_clear_overflow,
    output logic                                     guard_csr_fatal_accounting,
    output tm_events_t                               guard_events
);

  localparam int LOG_PTR_W = $clog2(ERRLOG_DEPTH);
  localparam int LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int NUM_SOURCES = NUM_ING_REPORTS + NUM_FBUF_REPORTS + 4;
  localparam int SUM_W = COUNT_W + 2;

  typedef logic [LOG_PTR_W-1:0] log_ptr_t;
  typedef logic [LOG_COUNT_W-1:0] log_count_t;
  typedef logic [SUM_W-1:0] sum_t;

  if ((ERRLOG_DEPTH & (ERRLOG_DEPTH - 1)) != 0) begin : g_depth_check
    $error("ERRLOG_DEPTH must be a power of two");
  end

  count_t queued_total_q;
  count_t queued_total_d;
  logic queued_total_en;
  count_t pkt_end_stored;

  logic [LIMIT_W-1:0] stall_count_q;
  logic [LIMIT_W-1:0] stall_count_d;
  logic stall_fire;
  logic stall_stomp_q;
  logic stall_end;
  err_report_t stall_report;
  tm_events_t events_d;

  sum_t accounting_sum;
  logic accounting_mismatch;
  logic fatal_q;
  logic fatal_set;
  err_report_t accounting_report;

  logic [NUM_SOURCES-1:0] source_valid;
  err_report_t [NUM_SOURCES-1:0] source_report;
  log_count_t [NUM_SOURCES-1:0] source_rank;
  logic [NUM_SOURCES-1:0] source_accept;

  logic [NUM_SOURCES-1:0] write_valid_q;
  logic [NUM_SOURCES-1:0] write_load;
  log_ptr_t [NUM_SOURCES-1:0] write_slot_d;
  log_ptr_t [NUM_SOURCES-1:0] write_slot_q;
  err_report_t [NUM_SOURCES-1:0] write_report_q;

  err_report_t [ERRLOG_DEPTH-1:0] log_entry_q;
  logic [ERRLOG_DEPTH-1:0] log_entry_en;
  err_report_t [ERRLOG_DEPTH-1:0] log_entry_d;

  logic log_forward_valid;
  err_report_t log_forward_report;
  err_report_t log_read_report;

  log_ptr_t log_read_ptr_q;
  log_ptr_t log_write_ptr_q;
  log_count_t log_count_q;
  log_count_t log_count_d;
  log_count_t log_space;
  log_count_t log_push_count;
  logic log_pop;
  logic log_en;

  logic overflow_q;
  logic overflow_d;
  logic overflow_set;
  logic overflow_en;

  // flits in complete packets, an added stomp flit was never stored
  assign pkt_end_stored = count_t'(fbuf_pkt_end_s3.len) - count_t'(fbuf_pkt_end_s3.added);
  assign queued_total_en = ing_guard_pkt_in_valid_s1 || fbuf_pkt_end_valid_s3 ||
      fbuf_drain_end_valid;
  assign queued_total_d = queued_total_q
      + (ing_guard_pkt_in_valid_s1 ? count_t'(ing_guard_pkt_in_s1.len) : '0)
      - (fbuf_pkt_end_valid_s3 ? pkt_end_stored : '0)
      - (fbuf_drain_end_valid ? count_t'(fbuf_drain_end.len) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_total_q <= '0;
    end else if (queued_total_en) begin
      queued_total_q <= queued_total_d;
    end
  end

  // every term is a register that moves at the same edge as the write or read it counts,
  // so the sum is compared without any delay
  assign accounting_sum = sum_t'(fbuf_free_count) + sum_t'(queued_total_q)
      + sum_t'(ing_guard_open_count) - sum_t'(fbuf_guard_read_count);
  assign accounting_mismatch = accounting_sum != sum_t'(BUF_FLITS);
  assign fatal_set = accounting_mismatch && !fatal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (fatal_set) begin
      fatal_q <= 1'b1;
    end
  end

  assign guard_csr_fatal_accounting = fatal_q;

  always_comb begin
    accounting_report = '0;
    accounting_report.err_type = ERR_ACCOUNTING;
    accounting_report.info = 16'(accounting_sum);
  end

  // stall watchdog
  // Only cycles in which the egress would take a flit count, so a blocked link never fires it.
  // The stomp pulse restarts the count, and the buffer stops reporting starvation until the packet
  // has ended.
  assign stall_count_d = fbuf_guard_starved ? stall_count_q + 1'b1 : '0;
  assign stall_fire = fbuf_guard_starved && cfg.stall_limit != '0 &&
      stall_count_d >= cfg.stall_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
      stall_stomp_q <= 1'b0;
    end else begin
      stall_count_q <= stall_fire ? '0 : stall_count_d;
      stall_stomp_q <= stall_fire;
    end
  end

  assign guard_fbuf_stall_stomp = stall_stomp_q;

  // the timeout is counted and logged when the buffer ends the packet with its added flit
  assign stall_end = fbuf_pkt_end_valid_s3 && fbuf_pkt_end_s3.added;

  always_comb begin
    stall_report = '0;
    stall_report.err_type = ERR_STALL;
    stall_report.flow = fbuf_pkt_end_s3.flow;
    stall_report.info = 16'(fbuf_pkt_end_s3.len);
  end

  // reports in rank order, from bit 0
  assign source_valid = {
    fatal_set,
    egr_guard_err_valid,
    sched_guard_err_valid,
    stall_end,
    fbuf_guard_err_valid,
    ing_guard_err_valid
  };
  assign source_report = {
    accounting_report, egr_guard_err, sched_guard_err, stall_report, fbuf_guard_err, ing_guard_err
  };

  assign log_pop = csr_guard_log_pop && (log_count_q != '0);
  assign log_space = log_count_t'(ERRLOG_DEPTH) - log_count_q + log_count_t'(log_pop);

  // the rank counts every earlier report, so only the space check waits for the pop
  always_comb begin
    log_count_t rank;
    rank = '0;
    log_push_count = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      source_rank[source] = rank;
      source_accept[source] = source_valid[source] && (rank < log_space);
      rank = rank + log_count_t'(source_valid[source]);
      log_push_count = log_push_count + log_count_t'(source_accept[source]);
    end
  end

  // accept step
  // The payload registers load with their source's valid rather than its accept bit, which
  // comes late out of the rank chain. The accounting payload loads while the fatal flag is clear
  // instead, because its valid ends the four-term sum. write_valid_q gates every use of a payload.
  assign write_load = {!fatal_q, source_valid[NUM_SOURCES-2:0]};

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      write_slot_d[source] = log_write_ptr_q + log_ptr_t'(source_rank[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= source_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (write_load[source]) begin
        write_slot_q[source]   <= write_slot_d[source];
        write_report_q[source] <= source_report[source];
      end
    end
  end

  // write step, at most one pending source per entry
  always_comb begin
    log_entry_en = '0;
    log_entry_d  = '0;
    for (int entry = 0; entry < ERRLOG_DEPTH; entry++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (write_valid_q[source] && write_slot_q[source] == log_ptr_t'(entry)) begin
          log_entry_en[entry] = 1'b1;
          log_entry_d[entry]  = log_entry_d[entry] | write_report_q[source];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ERRLOG_DEPTH; entry++) begin
      if (log_entry_en[entry]) begin
        log_entry_q[entry] <= log_entry_d[entry];
      end
    end
  end

  // pointers and occupancy
  assign log_en = log_pop || (log_push_count != '0);
  assign log_count_d = log_count_q + log_push_count - log_count_t'(log_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_read_ptr_q <= '0;
      log_write_ptr_q <= '0;
      log_count_q <= '0;
    end else if (log_en) begin
      log_read_ptr_q <= log_read_ptr_q + log_ptr_t'(log_pop);
      log_write_ptr_q <= log_write_ptr_q + log_ptr_t'(log_push_count);
      log_count_q <= log_count_d;
    end
  end

  // overflow flag, a new overflow wins over the clear
  assign overflow_set = |(source_valid & ~source_accept);
  assign overflow_en  = overflow_set || csr_guard_log_clear_overflow;
  assign overflow_d   = overflow_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (overflow_en) begin
      overflow_q <= overflow_d;
    end
  end

  // read at the read pointer
  // A pending write reaches the read pointer only while every entry in the log is pending, and
  // then the stored entry is stale, so the report is taken from the pending write.
  always_comb begin
    log_forward_valid  = 1'b0;
    log_forward_report = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (write_valid_q[source] && write_slot_q[source] == log_read_ptr_q) begin
        log_forward_valid  = 1'b1;
        log_forward_report = log_forward_report | write_report_q[source];
      end
    end
  end

  assign log_read_report = log_forward_valid ? log_forward_report : log_entry_q[log_read_ptr_q];
  assign guard_csr_log_valid = log_count_q != '0;
  assign guard_csr_log_entry = guard_csr_log_valid ? log_read_report : '0;
  assign guard_csr_log_count = log_count_q;
  assign guard_csr_log_overflow = overflow_q;

  always_comb begin
    events_d = '0;
    events_d.stall_timeout = stall_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_events <= '0;
    end else begin
      guard_events <= events_d;
    end
  end

endmodule
