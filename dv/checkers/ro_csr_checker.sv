module ro_csr_checker
  import ro_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic     [       15:0] paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic     [       31:0] pwdata,
    input logic     [        3:0] pstrb,
    input logic     [        2:0] pprot,
    input logic     [       31:0] prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,
    input logic     [NUM_IRQ-1:0] irq_status_q,
    input logic     [NUM_IRQ-1:0] irq_enable_q,
    input logic                   csr_sched_quantum_write_valid,
    input quantum_t               csr_sched_quantum_write_value,
    input logic                   csr_guard_log_pop,
    input logic                   csr_guard_log_clear_overflow,
    input logic                   csr_sched_release_valid,
    input logic                   csr_ing_cap_write_valid,
    input count_t                 csr_ing_cap_write_value,
    input csr_cfg_t               cfg
);

  localparam int REPLAY_TIMEOUT_MIN = 64;

  // bus protocol seen from the requester
  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  property p_access_stable;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=>
      psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pprot);
  endproperty

  // pwdata and pstrb carry nothing on a read, and the requester may change them
  property p_write_data_stable;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready && pwrite |=>
      $stable(pwdata) && $stable(pstrb);
  endproperty

  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty

  property p_access_ends;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable;
  endproperty

  a_setup_then_access :
  assert property (p_setup_then_access)
  else $error("access phase does not follow setup");

  a_access_stable :
  assert property (p_access_stable)
  else $error("address, direction or protection changed in the access phase");

  a_write_data_stable :
  assert property (p_write_data_stable)
  else $error("write data or strobes changed in the access phase of a write");

  a_enable_needs_select :
  assert property (p_enable_needs_select)
  else $error("penable without psel");

  a_access_ends :
  assert property (p_access_ends)
  else $error("penable held after the transfer completed");

  // completer timing, exactly one wait state
  property p_first_access_waits;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready;
  endproperty

  property p_ready_after_wait;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready;
  endproperty

  property p_ready_in_access;
    @(posedge clk) disable iff (!rst_n) pready |-> psel && penable;
  endproperty

  property p_error_with_ready;
    @(posedge clk) disable iff (!rst_n) pslverr |-> pready;
  endproperty

  property p_data_zero_on_error;
    @(posedge clk) disable iff (!rst_n) pready && pslverr && !pwrite |-> prdata == '0;
  endproperty

  a_first_access_waits :
  assert property (p_first_access_waits)
  else $error("pready in the first access cycle");

  a_ready_after_wait :
  assert property (p_ready_after_wait)
  else $error("pready missing after one wait state");

  a_ready_in_access :
  assert property (p_ready_in_access)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (p_error_with_ready)
  else $error("pslverr without pready");

  a_data_zero_on_error :
  assert property (p_data_zero_on_error)
  else $error("failed read returned data");

  // pready must stay low through reset
  // The first edge in reset is skipped: a reset that is already low at time zero gives the
  // simulator no falling edge, so the flops clear only at that edge.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr)
  else $error("pready or pslverr during reset");

  // interrupt and side requests
  property p_irq_matches;
    @(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q);
  endproperty

  property p_quantum_in_range;
    @(posedge clk) disable iff (!rst_n)
      csr_sched_quantum_write_valid |-> 32'(csr_sched_quantum_write_value) >= 32'(QUANTUM_MIN);
  endproperty

  property p_pop_single;
    @(posedge clk) disable iff (!rst_n) csr_guard_log_pop |=> !csr_guard_log_pop;
  endproperty

  property p_clear_single;
    @(posedge clk) disable iff (!rst_n)
      csr_guard_log_clear_overflow |=> !csr_guard_log_clear_overflow;
  endproperty

  // a release leaves with the response of its own write
  property p_release_with_write;
    @(posedge clk) disable iff (!rst_n)
      csr_sched_release_valid |-> pready && pwrite && !pslverr && paddr == 16'h0054;
  endproperty

  a_irq_matches :
  assert property (p_irq_matches)
  else $error("irq does not match status and enable");

  a_quantum_in_range :
  assert property (p_quantum_in_range)
  else $error("quantum write outside the allowed range");

  a_pop_single :
  assert property (p_pop_single)
  else $error("error log popped twice by one transfer");

  a_clear_single :
  assert property (p_clear_single)
  else $error("overflow clear held for two cycles");

  a_release_with_write :
  assert property (p_release_with_write)
  else $error("release without a completed write to QUARANTINE_RELEASE");

  // byte writes are refused
  a_strobe_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready && pwrite && pstrb != 4'b1111 |-> pslverr)
  else $error("write with byte strobes %b accepted", pstrb);

  // a cap write leaves with the response of its own write, and the ingress's register port is free
  // in the next cycle for the check of the written cap
  a_cap_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_cap_write_valid |-> pready && pwrite && !pslverr && paddr[15:12] == 4'h2)
  else $error("cap write without a completed write to the cap window");

  a_cap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_cap_write_valid |-> 32'(csr_ing_cap_write_value) <= BUF_FLITS)
  else $error("cap write of %0d", csr_ing_cap_write_value);

  a_cap_check_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_cap_write_valid |=> !(psel && penable && !pready))
  else $error("access wait state in the cycle of a cap check");

  // replay timer off or at least the acknowledge bound
  a_timeout_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg.replay_timeout == '0 || 32'(cfg.replay_timeout) >= REPLAY_TIMEOUT_MIN)
  else $error("replay timeout %0d below the acknowledge bound", cfg.replay_timeout);

endmodule

bind ro_csr ro_csr_checker u_ro_csr_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .paddr                        (paddr),
    .psel                         (psel),
    .penable                      (penable),
    .pwrite                       (pwrite),
    .pwdata                       (pwdata),
    .pstrb                        (pstrb),
    .pprot                        (pprot),
    .prdata                       (prdata),
    .pready                       (pready),
    .pslverr                      (pslverr),
    .irq                          (irq),
    .irq_status_q                 (irq_status_q),
    .irq_enable_q                 (irq_enable_q),
    .csr_sched_quantum_write_valid(csr_sched_quantum_write_valid),
    .csr_sched_quantum_write_value(csr_sched_quantum_write_value),
    .csr_guard_log_pop            (csr_guard_log_pop),
    .csr_guard_log_clear_overflow (csr_guard_log_clear_overflow),
    .csr_sched_release_valid      (csr_sched_release_valid),
    .csr_ing_cap_write_valid      (csr_ing_cap_write_valid),
    .csr_ing_cap_write_value      (csr_ing_cap_write_value),
    .cfg                          (cfg)
);
