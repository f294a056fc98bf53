`timescale 1ns / 1ps

// the testbench reads parts of registers and flow fields, and passes ints as flow numbers
/* verilator lint_off UNUSEDSIGNAL */
module ro_tm_tb;
  import ro_pkg::*;
  import ro_sample_pkg::*;
  import ro_tb_pkg::*;
  import ro_tb_env_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;

  typedef longint unsigned cycle_t;

  // ports
  logic clk;
  // sampled by the monitor at the falling edge and used as an asynchronous reset by the port
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic xbar_valid;
  xbar_flit_t xbar_flit;
  logic xbar_ready;
  logic [NUM_FLOWS-1:0] xbar_xoff;
  logic link_valid;
  link_flit_t link_flit;
  logic [CREDIT_RETURN_W-1:0] link_credit_return;
  logic ack_valid;
  link_ack_t ack;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ro_tm dut (
      .clk(clk),
      .rst_n(rst_n),
      .xbar_valid(xbar_valid),
      .xbar_flit(xbar_flit),
      .xbar_ready(xbar_ready),
      .xbar_xoff(xbar_xoff),
      .link_valid(link_valid),
      .link_flit(link_flit),
      .link_credit_return(link_credit_return),
      .ack_valid(ack_valid),
      .ack(ack),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  ro_tb_apb apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // components
  tb_context ctx;
  tb_xbar xbar;
  tb_receiver rx;
  tb_scoreboard sb;

  // test control
  string test_name;
  int unsigned seed;
  longint cycle_limit;
  bit started;
  bit random_seeded;

  // clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic void end_test();
    $display("cycles simulated: %0d, link flits %0d of which %0d replayed", ctx.cycle,
             sb.link_flits,
             rx.tx_replayed);
    if (sb.model_on) begin
      sb.model.final_report();
      ctx.errors += int'(sb.model.error_count());
    end else begin
      $display("reference model off in this test");
    end
    if (ctx.errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, ctx.errors);
      $fatal(1, "errors found");
    end
  endfunction

  // state lost with a reset of the port
  function automatic void forget_port_state();
    sb.forget();
    rx.forget();
  endfunction

  // outputs held low in and just after reset
  function automatic void check_reset_outputs();
    if (ctx.since_reset > ResetQuietCycles) return;
    if (xbar_ready !== 1'b0) ctx.error("xbar_ready not low in or just after reset");
    if (link_valid !== 1'b0) ctx.error("link_valid not low in or just after reset");
    if (xbar_xoff !== '0) ctx.error("xbar_xoff not low in or just after reset");
    if (pready !== 1'b0) ctx.error("pready not low in or just after reset");
    if (irq !== 1'b0) ctx.error("irq not low in or just after reset");
  endfunction

  function automatic tm_sample_t take_sample();
    tm_sample_t sample;
    sample.rst_n = rst_n;
    sample.xbar_valid = xbar_valid;
    sample.xbar_flit = xbar_flit;
    sample.xbar_ready = xbar_ready;
    sample.xbar_xoff = xbar_xoff;
    sample.link_valid = link_valid;
    sample.link_flit = link_flit;
    sample.link_credit_return = link_credit_return;
    sample.ack_valid = ack_valid;
    sample.ack = ack;
    sample.apb_done = psel && penable && pready;
    sample.apb_write = pwrite;
    sample.apb_addr = paddr;
    sample.apb_wdata = pwdata;
    sample.apb_rdata = prdata;
    sample.apb_slverr = pslverr;
    sample.irq = irq;
    sample.apb_strb = pstrb;
    return sample;
  endfunction

  // every cycle, at the falling edge where all ports are settled
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (started) begin
      if (!random_seeded) begin
        void'($urandom(int'(seed ^ 32'h6c8e_9cf5)));
        random_seeded = 1'b1;
      end
      ctx.cycle++;
      ctx.port = take_sample();
      if (sb.model_on) begin
        sb.model.sample(cycle_t'(ctx.cycle), ctx.port);
        sb.follow_space_discards();
      end

      xbar.note_xoff(rst_n ? xbar_xoff : '0);
      if (!rst_n) begin
        ctx.since_reset = 0;
        forget_port_state();
      end else if (ctx.since_reset < 1_000_000) begin
        ctx.since_reset++;
      end

      check_reset_outputs();
      apb.monitor();
      sb.monitor_link();
      rx.account_inputs();
      xbar.step();
      rx.step();
      sb.check_xoff_counts();
      sb.check_link_progress();

      if (ctx.cycle > cycle_limit) begin
        ctx.error($sformatf("cycle budget of %0d exceeded", cycle_limit));
        end_test();
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk) begin
    if (started) begin
      xbar_valid <= xbar.next_valid;
      xbar_flit <= xbar.next_flit;
      link_credit_return <= rx.next_credit;
      ack_valid <= rx.next_ack_valid;
      ack <= rx.next_ack;
      rx.clock();
    end
  end

  // runs after the receiver step of the same falling edge
  always @(negedge clk) begin
    if (started) begin
      #(EdgeSkew);
      apb.note_done();
      rx.drive_placed_acks();
    end
  end

  // test thread helpers, each returns just after a rising edge
`include "ro_tb_common.sv"
`include "ro_tb_faults.sv"

  // tests
`include "ro_tb_sched_tests.sv"
`include "ro_tb_error_tests.sv"
`include "ro_tb_link_tests.sv"
`include "ro_tb_register_tests.sv"
`include "ro_tb_reset_tests.sv"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // every component is built ahead of the seed, since a new object may take a random draw
    ctx = new();
    xbar = new(ctx);
    rx = new(ctx);
    sb = new(ctx);
    xbar.sb = sb;
    rx.sb = sb;
    sb.xbar = xbar;
    sb.rx = rx;
    apb.ctx = ctx;
    ctx.verbose = $test$plusargs("VERBOSE");

    void'($urandom(int'(seed)));
    sb.model = new();
    if (ctx.verbose) sb.model.set_verbose(1);
    // early ends that no port event explains are accepted where the buffer RAM is damaged
    if (test_name inside {"ecc_single", "ecc_double", "ecc_double_hold", "ecc_double_arriving",
                          "scrub", "recovery", "ecc_far_list"})
      sb.model.set_fault_injection(1'b1);

    // every port input driven from the start, and a falling reset edge before the first clock edge
    rst_n = 1'b1;
    xbar_valid = 1'b0;
    xbar_flit = '0;
    link_credit_return = '0;
    ack_valid = 1'b0;
    ack = '0;

    cycle_limit = 2_000_000;
    #(EdgeSkew / 3) rst_n = 1'b0;
    started = 1'b1;

    repeat (4) @(posedge clk);
    #(EdgeSkew) rst_n = 1'b1;
    @(posedge clk);
    wait_port_ready();

    case (test_name)
      "smoke": begin
        cycle_limit = 20_000;
        test_smoke();
      end
      "latency": begin
        cycle_limit = 20_000;
        test_latency();
      end
      "random": begin
        cycle_limit = 400_000;
        test_random(1'b0);
      end
      "random_errors": begin
        cycle_limit = 400_000;
        test_random(1'b1);
      end
      "random_link": begin
        cycle_limit = 400_000;
        test_random(1'b0, 1'b1);
      end
      "credit_zero": begin
        cycle_limit = 50_000;
        test_credit_zero();
      end
      "credit_long": begin
        cycle_limit = 50_000;
        test_credit_long();
      end
      "rc_wrap": begin
        cycle_limit = 50_000 * (1 << (RC_W - 5));
        test_rc_wrap();
      end
      "quantum_backlog": begin
        cycle_limit = 100_000;
        test_quantum_backlog();
      end
      "stall_waiting": begin
        cycle_limit = 100_000;
        test_stall_waiting();
      end
      "cut_through": begin
        cycle_limit = 20_000;
        test_cut_through();
      end
      "same_list": begin
        cycle_limit = 100_000;
        test_same_list();
      end
      "single_idle": begin
        cycle_limit = 20_000;
        test_single_idle();
      end
      "xoff": begin
        cycle_limit = 100_000;
        test_xoff();
      end
      "xoff_held": begin
        cycle_limit = 50_000;
        test_xoff_held();
      end
      "parity": begin
        cycle_limit = 20_000;
        test_parity();
      end
      "headless": begin
        cycle_limit = 50_000;
        test_headless();
      end
      "missing_tail": begin
        cycle_limit = 20_000;
        test_missing_tail();
      end
      "missing_tail_room": begin
        cycle_limit = 400_000;
        test_missing_tail_room();
      end
      "missing_tail_dropped": begin
        cycle_limit = 400_000;
        test_missing_tail_dropped();
      end
      "overlength": begin
        cycle_limit = 20_000;
        test_overlength();
      end
      "ack": begin
        cycle_limit = 50_000;
        test_ack();
      end
      "registers": begin
        cycle_limit = 50_000;
        test_registers();
      end
      "reset_traffic": begin
        cycle_limit = 100_000;
        test_reset_traffic();
      end
      "reset_first": begin
        cycle_limit = 20_000;
        test_reset_first();
      end
      "utilization", "utilization_long": begin
        longint window;
        window = (test_name == "utilization") ? 2_000 : 100_000;
        void'($value$plusargs("UTIL_CYCLES=%d", window));
        // fill and drain of a full buffer take a few thousand cycles per shape
        cycle_limit = 20 * (window + 6_000);
        test_utilization(window);
      end
      "fairness": begin
        cycle_limit = 100_000_000;
        test_fairness(50);
      end
      "fairness_long": begin
        cycle_limit = 100_000_000;
        test_fairness(2_000);
      end
      "replay_nak": begin
        cycle_limit = 40_000;
        test_replay_nak();
      end
      "replay_lost_ack": begin
        cycle_limit = 40_000;
        test_replay_ack_outage(1'b0);
      end
      "replay_damaged_ack": begin
        cycle_limit = 40_000;
        test_replay_ack_outage(1'b1);
      end
      "replay_timeout": begin
        cycle_limit = 40_000;
        test_replay_timeout();
      end
      "replay_nak_during": begin
        cycle_limit = 40_000;
        test_replay_nak_during();
      end
      "replay_window_full": begin
        cycle_limit = 40_000;
        test_replay_window_full();
      end
      "replay_broken_copy": begin
        cycle_limit = 40_000;
        test_replay_broken_copy();
      end
      "replay_credits": begin
        cycle_limit = 40_000;
        test_replay_credits();
      end
      "fairness_err": begin
        cycle_limit = 100_000;
        test_fairness_err();
      end
      "held_write": begin
        cycle_limit = 200_000;
        test_held_write();
      end
      "held_tail": begin
        cycle_limit = 400_000;
        test_held_tail();
      end
      "ecc_single": begin
        cycle_limit = 300_000;
        test_ecc_single();
      end
      "ecc_double": begin
        cycle_limit = 60_000;
        test_ecc_double(1'b0);
      end
      "ecc_double_hold": begin
        cycle_limit = 60_000;
        test_ecc_double(1'b1);
      end
      "ecc_double_arriving": begin
        cycle_limit = 100_000;
        test_ecc_double_arriving();
      end
      "poison": begin
        cycle_limit = 40_000;
        test_poison();
      end
      "stall_timeout": begin
        cycle_limit = 40_000;
        test_stall_timeout();
      end
      "nak_limit": begin
        cycle_limit = 20_000;
        test_nak_limit();
      end
      "scrub": begin
        cycle_limit = 40_000;
        test_scrub();
      end
      "recovery": begin
        cycle_limit = 100_000;
        test_recovery();
      end
      "cap_pair": begin
        cycle_limit = 200_000;
        test_cap_pair();
      end
      "cap_random": begin
        cycle_limit = 400_000;
        test_cap_random();
      end
      "cap_lower": begin
        cycle_limit = 20_000;
        test_cap_lower();
      end
      "cap_raise": begin
        cycle_limit = 20_000;
        test_cap_raise();
      end
      "cap_after_reset": begin
        cycle_limit = 20_000;
        test_cap_after_reset();
      end
      "cap_range": begin
        cycle_limit = 20_000;
        test_cap_range();
      end
      "strobes": begin
        cycle_limit = 20_000;
        test_strobes();
      end
      "strobe_release": begin
        cycle_limit = 60_000;
        test_strobe_release();
      end
      "apb_read_pwdata": begin
        cycle_limit = 20_000;
        test_apb_read_pwdata();
      end
      "release_meets_requeue": begin
        cycle_limit = 400_000;
        test_release_meets_requeue();
      end
      "scrub_double": begin
        cycle_limit = 40_000;
        test_scrub_double();
      end
      "ack_timer": begin
        cycle_limit = 40_000;
        test_ack_timer();
      end
      "nak_next_replay": begin
        cycle_limit = 40_000;
        test_nak_next_replay();
      end
      "irq_clear_meet": begin
        cycle_limit = 40_000;
        test_irq_clear_meet();
      end
      "log_pop_meet": begin
        cycle_limit = 40_000;
        test_log_pop_meet();
      end
      "flowtab_parity", "flowtab_parity_ahead": begin
        cycle_limit = 40_000;
        test_flowtab_parity(test_name == "flowtab_parity_ahead");
      end
      "ecc_far_list", "phi_far_list": begin
        cycle_limit = 200_000;
        test_far_list(test_name == "phi_far_list");
      end
      "release_postponed": begin
        cycle_limit = 400_000;
        test_release_postponed();
      end
      "ecc_end_far_list": begin
        cycle_limit = 200_000;
        test_ecc_end_far_list();
      end
      "log_parity_overlength": begin
        cycle_limit = 20_000;
        test_log_parity_overlength();
      end
      "log_report_meetings": begin
        cycle_limit = 40_000;
        test_log_report_meetings();
      end
      "log_ecc_both": begin
        cycle_limit = 40_000;
        test_log_ecc_both();
      end
      default: ctx.error($sformatf("no test named %s", test_name));
    endcase
    end_test();
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
