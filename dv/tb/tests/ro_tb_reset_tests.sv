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
