module ro_guard_checker
  import ro_pkg::*;
#(
    parameter int NUM_SOURCES = NUM_ING_REPORTS + NUM_FBUF_REPORTS + 4,
    parameter int LOG_PTR_W   = $clog2(ERRLOG_DEPTH)
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    guard_csr_log_valid,
    input err_report_t                                             guard_csr_log_entry,
    input logic        [$clog2(ERRLOG_DEPTH+1)-1:0]                guard_csr_log_count,
    input logic                                                    guard_csr_log_overflow,
    input logic                                                    csr_guard_log_pop,
    input logic                                                    csr_guard_log_clear_overflow,
    input logic                                                    guard_csr_fatal_accounting,
    input logic                                                    fatal_set,
    input logic        [               LIMIT_W-1:0]                stall_limit,
    input logic                                                    fbuf_guard_starved,
    input logic                                                    guard_fbuf_stall_stomp,
    input logic        [           NUM_SOURCES-1:0]                source_accept,
    input logic        [           NUM_SOURCES-1:0][LOG_PTR_W-1:0] accept_slot,
    input logic        [           NUM_SOURCES-1:0]                write_valid_q,
    input logic        [           NUM_SOURCES-1:0][LOG_PTR_W-1:0] write_slot_q,
    input logic        [             LOG_PTR_W-1:0]                log_read_ptr_q,
    input logic                                                    log_pop,
    input logic                                                    log_forward_valid
);

  int starved_run_q;
  logic [NUM_SOURCES-1:0] pending_met;
  logic [NUM_SOURCES-1:0] pending_popped;
  logic [ERRLOG_DEPTH-1:0] slot_shared;
  int pending_count;
  logic read_stale;

  // starved cycles in a row, restarted by each stomp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starved_run_q <= 0;
    end else if (!fbuf_guard_starved || guard_fbuf_stall_stomp) begin
      starved_run_q <= int'(fbuf_guard_starved);
    end else begin
      starved_run_q <= starved_run_q + 1;
    end
  end

  // the watchdog fires only after the limit of starved cycles, and never when it is off
  a_stall_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_fbuf_stall_stomp |-> stall_limit != '0 && starved_run_q >= int'(stall_limit));

  a_stall_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_fbuf_stall_stomp |=> !guard_fbuf_stall_stomp);

  // log occupancy
  a_log_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(guard_csr_log_count) <= ERRLOG_DEPTH);

  a_log_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_csr_log_valid == (guard_csr_log_count != '0));

  a_log_empty_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !guard_csr_log_valid |-> guard_csr_log_entry == '0);

  // the register block only pops what it can see
  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) csr_guard_log_pop |-> guard_csr_log_valid);

  // pending writes against this cycle's accepts
  always_comb begin
    for (int pending = 0; pending < NUM_SOURCES; pending++) begin
      pending_met[pending] = 1'b0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (write_valid_q[pending] && source_accept[source]
            && accept_slot[source] == write_slot_q[pending]) begin
          pending_met[pending] = 1'b1;
        end
      end
      pending_popped[pending] = log_pop && write_slot_q[pending] == log_read_ptr_q;
    end
  end

  always_comb begin
    for (int entry = 0; entry < ERRLOG_DEPTH; entry++) begin
      logic [NUM_SOURCES-1:0] slot_pending;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        slot_pending[source] = write_valid_q[source] && write_slot_q[source] == LOG_PTR_W'(entry);
      end
      slot_shared[entry] = !$onehot0(slot_pending);
    end
  end

  // An accept can reuse a pending slot only when the pop of this cycle frees it, and the older
  // write then lands one edge before the newer one.
  a_accept_meets_popped :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_met & ~pending_popped) == '0);

  a_slot_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) slot_shared == '0);

  // The pending writes are the newest entries of the log, so the stored entry at the read pointer
  // is stale exactly when every entry in the log is pending.
  assign pending_count = $countones(write_valid_q);
  assign read_stale = guard_csr_log_valid && int'(guard_csr_log_count) == pending_count;

  a_pending_in_log :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= int'(guard_csr_log_count));

  a_forward_only_stale :
  assert property (@(posedge clk) disable iff (!rst_n) log_forward_valid |-> read_stale);

  a_forward_when_stale :
  assert property (@(posedge clk) disable iff (!rst_n) read_stale |-> log_forward_valid);

  // sticky flags
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_csr_log_overflow && !csr_guard_log_clear_overflow |=> guard_csr_log_overflow);

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_csr_fatal_accounting |=> guard_csr_fatal_accounting);

  a_fatal_once :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_set |-> !guard_csr_fatal_accounting);

endmodule

bind ro_guard ro_guard_checker u_guard_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .guard_csr_log_valid         (guard_csr_log_valid),
    .guard_csr_log_entry         (guard_csr_log_entry),
    .guard_csr_log_count         (guard_csr_log_count),
    .guard_csr_log_overflow      (guard_csr_log_overflow),
    .csr_guard_log_pop           (csr_guard_log_pop),
    .csr_guard_log_clear_overflow(csr_guard_log_clear_overflow),
    .guard_csr_fatal_accounting  (guard_csr_fatal_accounting),
    .fatal_set                   (fatal_set),
    .stall_limit                 (cfg.stall_limit),
    .fbuf_guard_starved          (fbuf_guard_starved),
    .guard_fbuf_stall_stomp      (guard_fbuf_stall_stomp),
    .source_accept               (source_accept),
    .accept_slot                 (write_slot_d),
    .write_valid_q               (write_valid_q),
    .write_slot_q                (write_slot_q),
    .log_read_ptr_q              (log_read_ptr_q),
    .log_pop                     (log_pop),
    .log_forward_valid           (log_forward_valid)
);
