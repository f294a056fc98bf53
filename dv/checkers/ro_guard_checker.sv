module ro_guard_checker
  import ro_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     guard_csr_log_valid,
    input err_report_t                              guard_csr_log_entry,
    input logic        [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count,
    input logic                                     guard_csr_log_overflow,
    input logic                                     csr_guard_log_pop,
    input logic                                     csr_guard_log_clear_overflow,
    input logic                                     guard_csr_fatal_accounting,
    input logic                                     fatal_set,
    input logic        [               LIMIT_W-1:0] stall_limit,
    input logic                                     fbuf_guard_starved,
    input logic                                     guard_fbuf_stall_stomp
);

  int starved_run_q;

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
    .guard_fbuf_stall_stomp      (guard_fbuf_stall_stomp)
);
