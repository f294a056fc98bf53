`timescale 1ns / 1ps

// the testbench reads parts of registers and flow fields, and passes ints as flow numbers
/* verilator lint_off UNUSEDSIGNAL */
module ro_tm_tb;
  import ro_pkg::*;
  import ro_sample_pkg::*;
  import ro_tb_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;
  localparam realtime EdgeSkew = 0.3ns;
  localparam int ErrorsShown = 40;
  localparam int PickWindow = 64;
  localparam int ResetQuietCycles = 3;
  localparam int ApbWaitLimit = 16;
  localparam int AckLoopCycles = 48;
  // the port uses an acknowledge up to 5 cycles after it arrives, the rest of the loop is the receiver's
  localparam int AckDelayDefault = AckLoopCycles - 5;
  localparam int NoPacket = -1;
  localparam int GrfbFlows = 32;
  // a returned credit or an acknowledge is usable 5 cycles later at the latest
  localparam longint ReturnLatency = 5;
  // a flit transferred in t may leave in t + 5, one more cycle and two idle cycles for bank conflicts
  localparam longint ArrivalSlack = 6;
  localparam int StallTolerance = 2;
  // full rate after a link event means this many accepted new flits in a row
  localparam int RecoveryRun = 32;
  localparam longint RecoveryLimit = 200;
  // the progress check rests while a replay may run and for a few cycles after it
  localparam longint ReplayQuietCycles = 8;
  localparam longint AckRepeatCycles = 64;
  localparam longint RecoveryWait = 3000;
  localparam int SlowCreditDelay = 400;
  // the timer expires, the replay starts the cycle after and its first flit leaves 6 cycles later
  localparam longint TimeoutSlack = 10;
  localparam real UtilizationTarget = 0.99;
  // the scheduler sees a head 2 cycles after its transfer and reads 3 cycles ahead of the link,
  // so a link-side GRFB may exceed the theorem by the flits of these 5 cycles
  localparam int GrfbPipelineFlits = 5;
  // watchdog limit of the fault tests, and how far from it the stomp flit may leave
  localparam int StallLimitTest = 40;
  localparam int StallSlack = 8;
  localparam longint StallEarliest = longint'(StallLimitTest) - longint'(StallSlack);
  localparam longint StallLatest = longint'(StallLimitTest) + longint'(StallSlack);
  localparam int RamBitW = $clog2(RamWordW);
  localparam longint IntakeCutWindow = 8;
  localparam int LongReplayTimeout = 256;
  // bits 3 and 40 of one 64-bit word, a double-bit error in the stored copy
  localparam int BrokenCopyBits[2] = '{3, 40};
  localparam int BrokenCopies = 2;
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

  typedef longint unsigned cycle_t;
  // a stored tail is counted in xoff within 3 cycles, a sent one may be uncounted from its read
  localparam int CountLag = 3;
  localparam int HistoryDepth = (XOFF_LAG > CountLag) ? XOFF_LAG : CountLag;
  // a cap written with pready in cycle w is used from w + 2
  localparam longint CapLag = 2;
  localparam logic [3:0] FullStrobe = 4'b1111;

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

  ro_ref_pkg::ro_ref_model model;

  // test control
  string test_name;
  int unsigned seed;
  int errors;
  bit verbose;
  longint cycle;
  longint cycle_limit;
  bit started;
  bit random_seeded;

  // reset tracking, cycles with rst_n high since it last rose
  int since_reset;

  // crossbar model
  tb_packet xbar_pending[$];
  tb_packet xbar_packet;
  int xbar_index;
  int xbar_serial;
  bit xbar_obey_xoff;
  bit xbar_pick_emptiest;
  int xbar_gap_percent;
  bit xbar_next_valid;
  xbar_flit_t xbar_next_flit;
  logic [NUM_FLOWS-1:0] xoff_history[HistoryDepth+1];
  int xbar_flow_pending[NUM_FLOWS];
  longint xbar_transfers;
  longint xbar_head_transfer_cycle;

  // port intake as predicted from the transfers
  bit intake_open;
  bit intake_drop;
  int intake_length;
  tb_expect intake_expect;
  int max_pkt_len_setting;
  bit headless_run;
  int headless_runs;

  // scoreboard and link monitor
  tb_expect expect_queue[NUM_FLOWS][$];
  int expect_outstanding;
  tb_expect link_expect;
  bit link_open;
  int link_flow;
  int link_index;
  longint expected_count[NUM_COUNTERS];
  bit count_known[NUM_COUNTERS];
  // a counter may read up to this many below its expected value
  longint count_slack[NUM_COUNTERS];
  int order_flow[$];
  int order_length[$];
  longint order_cycle[$];
  longint link_flits;
  longint link_last_cycle;
  longint latency_max_seen;
  longint latency_last;

  // receiver model
  int rx_credit_delay;
  int rx_ack_delay;
  int rx_ack_interval;
  int rx_ack_damage_percent;
  int rx_ack_drop_percent;
  int rx_stall_permille;
  int rx_stall_max;
  bit rx_hold;
  longint rx_stall_until;
  longint rx_credit_due[$];
  longint rx_ack_last;
  longint rx_flits;
  longint rx_acked;
  int rx_outstanding;
  bit rx_nak_request;
  logic [CREDIT_RETURN_W-1:0] rx_next_credit;
  bit rx_next_ack_valid;
  link_ack_t rx_next_ack;
  bit rx_next_ack_good;
  longint rx_next_ack_index;
  bit rx_ack_good;
  longint rx_ack_index;
  bit rx_ack_nak;
  bit rx_next_ack_nak;

  // go-back-N receiver, indices count new flits since reset
  longint rx_expected;
  bit rx_nak_pending;
  bit rx_ack_block;
  bit rx_ack_damage_all;
  bit rx_ack_repeat;
  longint rx_ack_repeat_last;
  int rx_corrupt_permille;
  longint rx_corrupt_index[$];
  int rx_corrupt_copy[$];
  string rx_corrupt_event[$];
  int rx_corrupt_hits;
  longint rx_last_ack_taken;
  longint ack_queue_due[$];
  bit ack_queue_nak[$];
  longint ack_queue_index[$];
  longint ack_queue_last_due;
  bit ack_ready_nak[$];
  longint ack_ready_index[$];

  // link flits as the port first sent them
  longint tx_new;
  longint tx_copy_base;
  link_flit_t tx_copy[$];
  int tx_copies_seen[$];
  longint tx_send_cycle[$];
  longint tx_last_index;
  bit tx_seen;
  int tx_new_length;
  bit tx_replay_seen;
  longint tx_first_replay_cycle;
  longint tx_replayed;
  longint replay_quiet_until;
  bit replay_counts_exact;

  // recovery to full rate after a link event
  string recovery_event;
  longint recovery_cycle;
  int full_run;
  longint recovery_worst;

  // per-flow flit counts behind xoff, cumulative, at the current cycle and delayed
  bit xoff_check;
  int cap_setting[NUM_FLOWS];
  int cap_previous[NUM_FLOWS];
  int cap_older[NUM_FLOWS];
  longint cap_changed[NUM_FLOWS];
  longint cap_changed_before[NUM_FLOWS];
  longint stored_now[NUM_FLOWS];
  longint stored_late[NUM_FLOWS];
  longint stored_later[NUM_FLOWS];
  longint sent_now[NUM_FLOWS];
  longint sent_late[NUM_FLOWS];
  longint stored_event_cycle[$];
  int stored_event_flow[$];
  int stored_event_length[$];
  int stored_event_stage[$];
  longint sent_event_cycle[$];
  int sent_event_flow[$];
  int sent_event_length[$];

  // fairness by the reference paper's Definition 2, with rho/C = phi/F
  int grfb_count;
  int grfb_flow[GrfbFlows];
  int grfb_slot[NUM_FLOWS];
  real grfb_weight[GrfbFlows];
  real grfb_service[GrfbFlows];
  real grfb_low[GrfbFlows][GrfbFlows];
  real grfb_worst;
  int flow_backlog[NUM_FLOWS];

  // returns and acknowledges sure to be usable, for the progress check
  longint return_cycle[$];
  int return_count[$];
  longint credits_usable;
  longint ack_cycle[$];
  longint ack_upto[$];
  longint acked_usable;
  int link_idle_run;

  // utilization sweep
  real utilization_worst;
  string utilization_worst_shape;

  // register interface
  int apb_access_cycles;
  logic [3:0] write_strobe;
  bit writer_stop;
  int link_packets[NUM_FLOWS];

  // the reference model follows no injected fault and no early end of a packet
  bit model_on;

  // crossbar source stopped before flit xbar_pause_index of packet xbar_pause_serial
  int xbar_pause_serial;
  int xbar_pause_index;

  // packets that a fault may end early, and the ends seen
  bit poison_exact;
  int ecc_ends_allowed;
  int ecc_ends_seen;
  bit ecc_end_next;
  bit ecc_end_on_tail;
  int ends_while_arriving;
  int ecc_end_flow;
  longint ecc_end_cycle;
  int stall_cuts_allowed;
  int stall_cuts_seen;
  int stall_cut_flow;
  longint stall_cut_cycle;
  longint stall_cut_delay;
  longint link_last_packet_flit;
  string fault_event;
  // the replay copy that the port may send as a stomped tail, those seen, and the rest they cut off
  longint broken_copy_index;
  int broken_copies_seen;
  bit rx_broken_copy;
  bit rx_drop_rest;
  int held_flow;
  bit flipped_entries[int];
  int flips_done;

  // clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // error reporting
  function automatic void tb_error(string message);
    errors++;
    if (errors <= ErrorsShown) $display("%0t cycle %0d ERROR %s", $time, cycle, message);
    if (errors == ErrorsShown) $display("further errors are counted only");
  endfunction

  function automatic void end_test();
    $display("cycles simulated: %0d, link flits %0d of which %0d replayed", cycle, link_flits,
             tx_replayed);
    if (model_on) begin
      model.final_report();
      errors += int'(model.error_count());
    end else begin
      $display("reference model off in this test");
    end
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "errors found");
    end
  endfunction

  function automatic logic [31:0] word(int value);
    return unsigned'(value);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic int random_range(int low, int high);
    return (high <= low) ? low : low + int'($urandom_range(unsigned'(high - low), 0));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  // state lost with a reset of the port
  function automatic void forget_port_state();
    for (int f = 0; f < NUM_FLOWS; f++) expect_queue[f].delete();
    expect_outstanding = 0;
    intake_open = 1'b0;
    intake_drop = 1'b0;
    intake_expect = null;
    headless_run = 1'b0;
    headless_runs = 0;
    link_open = 1'b0;
    link_expect = null;
    rx_drop_rest = 1'b0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      expected_count[i] = 0;
      count_known[i] = 1'b1;
      count_slack[i] = 0;
    end
    max_pkt_len_setting = MAX_PKT_LEN;
    forget_caps();
    for (int f = 0; f < NUM_FLOWS; f++) begin
      flow_backlog[f] = 0;
      stored_now[f] = 0;
      stored_late[f] = 0;
      stored_later[f] = 0;
      sent_now[f] = 0;
      sent_late[f] = 0;
    end
    stored_event_cycle.delete();
    stored_event_flow.delete();
    stored_event_length.delete();
    stored_event_stage.delete();
    sent_event_cycle.delete();
    sent_event_flow.delete();
    sent_event_length.delete();
    return_cycle.delete();
    return_count.delete();
    credits_usable = 0;
    ack_cycle.delete();
    ack_upto.delete();
    acked_usable  = 0;
    link_idle_run = 0;
    rx_credit_due.delete();
    rx_ack_last = -1000;
    rx_flits = 0;
    rx_acked = 0;
    rx_outstanding = 0;
    rx_nak_request = 1'b0;
    rx_stall_until = 0;
    rx_expected = 0;
    rx_nak_pending = 1'b0;
    rx_ack_repeat_last = 0;
    rx_corrupt_index.delete();
    rx_corrupt_copy.delete();
    rx_corrupt_event.delete();
    rx_last_ack_taken = 0;
    ack_queue_due.delete();
    ack_queue_nak.delete();
    ack_queue_index.delete();
    ack_queue_last_due = 0;
    ack_ready_nak.delete();
    ack_ready_index.delete();
    tx_new = 0;
    tx_copy_base = 0;
    tx_copy.delete();
    tx_copies_seen.delete();
    tx_send_cycle.delete();
    tx_seen = 1'b0;
    tx_new_length = 0;
    replay_quiet_until = 0;
    full_run = 0;
  endfunction

  function automatic void receiver_defaults();
    rx_credit_delay = 2;
    rx_ack_delay = AckDelayDefault;
    rx_ack_interval = 4;
    rx_ack_damage_percent = 0;
    rx_ack_drop_percent = 0;
    rx_ack_block = 1'b0;
    rx_ack_damage_all = 1'b0;
    rx_ack_repeat = 1'b1;
    rx_corrupt_permille = 0;
    rx_stall_permille = 0;
    rx_stall_max = 50;
    rx_hold = 1'b0;
`ifdef RO_PROOF_SIZE
    // four replay slots would hold the link to one flit per loop
    rx_ack_delay = 2;
    rx_ack_interval = 1;
`endif
  endfunction

  // outputs held low in and just after reset
  function automatic void check_reset_outputs();
    if (since_reset > ResetQuietCycles) return;
    if (xbar_ready !== 1'b0) tb_error("xbar_ready not low in or just after reset");
    if (link_valid !== 1'b0) tb_error("link_valid not low in or just after reset");
    if (xbar_xoff !== '0) tb_error("xbar_xoff not low in or just after reset");
    if (pready !== 1'b0) tb_error("pready not low in or just after reset");
    if (irq !== 1'b0) tb_error("irq not low in or just after reset");
  endfunction

  function automatic void monitor_apb();
    if (!rst_n || !psel) begin
      apb_access_cycles = 0;
      return;
    end
    if (!penable) begin
      apb_access_cycles = 0;
      return;
    end
    apb_access_cycles++;
    if (pready === 1'b1) begin
      if (apb_access_cycles != 2)
        tb_error($sformatf(
                 "pready after %0d access cycles, one wait state expected", apb_access_cycles));
      apb_access_cycles = 0;
    end
  endfunction

  function automatic void queue_acknowledge(bit nak, longint index);
    // one channel, so a shorter delay set by a test never lets an acknowledge overtake another
    longint due = cycle + longint'(rx_ack_delay);
    if (due < ack_queue_last_due) due = ack_queue_last_due;
    ack_queue_last_due = due;
    ack_queue_due.push_back(due);
    ack_queue_nak.push_back(nak);
    ack_queue_index.push_back(index);
  endfunction

  function automatic bit corrupt_on_wire(longint index, int copy);
    foreach (rx_corrupt_index[k]) begin
      if (rx_corrupt_index[k] == index && rx_corrupt_copy[k] == copy) begin
        if (rx_corrupt_event[k] != "") mark_event(rx_corrupt_event[k]);
        rx_corrupt_hits++;
        rx_corrupt_index.delete(k);
        rx_corrupt_copy.delete(k);
        rx_corrupt_event.delete(k);
        return 1'b1;
      end
    end
    return rx_corrupt_permille > 0 && int'($urandom_range(999, 0)) < rx_corrupt_permille;
  endfunction

  // a new flit carries the next sequence number, a replayed one repeats an earlier flit
  function automatic longint classify_flit(output bit replayed, output bit broken_copy);
    int ahead = int'(seq_t'(link_flit.seq - seq_t'(tx_new)));
    longint index;
    link_flit_t first;
    replayed = 1'b0;
    broken_copy = 1'b0;
    if (ahead == 0) begin
      if (tx_new + 1 - rx_acked > longint'(REPLAY_DEPTH))
        tb_error($sformatf(
                 "%0d flits unacknowledged, at most %0d", tx_new + 1 - rx_acked, REPLAY_DEPTH));
      tx_copy.push_back(link_flit);
      tx_copies_seen.push_back(1);
      tx_send_cycle.push_back(cycle);
      tx_new++;
      return tx_new - 1;
    end
    index = tx_new - longint'(1 << SEQ_W) + longint'(ahead);
    if (ahead < (1 << SEQ_W) - REPLAY_DEPTH || index < tx_copy_base) begin
      tb_error($sformatf(
               "link seq %0d is neither the next new flit %0d nor a recent one",
               link_flit.seq,
               seq_t'(tx_new)
               ));
      return -1;
    end
    replayed = 1'b1;
    first = tx_copy[index-tx_copy_base];
    tx_copies_seen[index-tx_copy_base]++;
    // an uncorrectable copy leaves as a stomped tail of zero data with the stored flow and head
    if (index == broken_copy_index && link_flit !== first && link_flit.data === '0 &&
        link_flit.tail && link_flit.stomp && link_flit.seq === first.seq &&
        link_flit.flow === first.flow && link_flit.head === first.head) begin
      broken_copy = 1'b1;
      broken_copies_seen++;
      expected_count[CntEccUncorrectable]++;
      $display("%0d copy of seq %0d sent as a stomped tail", cycle, link_flit.seq);
    end else if (link_flit !== first) begin
      tb_error($sformatf("replayed flit seq %0d differs from its first transmission", link_flit.seq
               ));
    end
    return index;
  endfunction

  // receiver side checks of one link flit, returns 1 for a flit that the receiver accepts
  function automatic bit receive_flit(output bit replayed);
    bit damaged;
    int behind;
    longint index;

    // every flit slot returns its credit, accepted or not
    rx_outstanding++;
    if (rx_outstanding > LINK_CREDITS)
      tb_error($sformatf("%0d flits held downstream, only %0d credits", rx_outstanding, LINK_CREDITS
               ));
    rx_credit_due.push_back(cycle + longint'(rx_credit_delay));
    rx_flits++;

    index = classify_flit(replayed, rx_broken_copy);
    if (index < 0) return 1'b0;

    // after the previous flit: the next one, a replay start, or a jump over acknowledged flits
    if (tx_seen && index != tx_last_index + 1 && index > tx_last_index && index > rx_acked)
      tb_error(
          $sformatf(
          "seq %0d follows seq %0d over unacknowledged flits", link_flit.seq, seq_t'(tx_last_index)
          ));
    if (tx_seen && index < tx_last_index - longint'(REPLAY_DEPTH))
      tb_error($sformatf("seq %0d is too far behind seq %0d", link_flit.seq, seq_t'(tx_last_index)
               ));
    tx_seen = 1'b1;
    tx_last_index = index;
    if (replayed) begin
      tx_replayed++;
      replay_quiet_until = cycle + ReplayQuietCycles;
      if (!tx_replay_seen) tx_first_replay_cycle = cycle;
      tx_replay_seen = 1'b1;
    end else begin
      note_new_flit();
    end

    damaged = corrupt_on_wire(index, tx_copies_seen[index-tx_copy_base]);
    if (link_flit.crc !== link_crc(link_flit))
      tb_error($sformatf(
               "link crc %08h, expected %08h (seq %0d)",
               link_flit.crc,
               link_crc(
                   link_flit
               ),
               link_flit.seq
               ));

    // the receiver's rules
    behind = int'(seq_t'(seq_t'(rx_expected) - link_flit.seq));
    if (damaged) begin
      replay_quiet_until = cycle + ReplayQuietCycles;
      if (!rx_nak_pending) queue_acknowledge(1'b1, rx_expected);
      rx_nak_pending = 1'b1;
      return 1'b0;
    end
    if (behind == 0) begin
      rx_expected++;
      rx_nak_pending = 1'b0;
      queue_acknowledge(1'b0, rx_expected - 1);
      return 1'b1;
    end
    replay_quiet_until = cycle + ReplayQuietCycles;
    if (behind > (1 << SEQ_W) - REPLAY_DEPTH) begin
      if (!rx_nak_pending) queue_acknowledge(1'b1, rx_expected);
      rx_nak_pending = 1'b1;
    end else if (behind <= REPLAY_DEPTH) begin
      if (rx_expected > 0) queue_acknowledge(1'b0, rx_expected - 1);
    end else begin
      tb_error(
          $sformatf(
          "seq %0d with a good crc while seq %0d is expected", link_flit.seq, seq_t'(rx_expected)));
    end
    return 1'b0;
  endfunction

  // the port uncounts a packet from its flow when its tail is first read, replays do not count
  function automatic void note_new_flit();
    tx_new_length++;
    if (link_flit.tail) begin
      sent_now[link_flit.flow] += longint'(tx_new_length);
      sent_event_cycle.push_back(cycle);
      sent_event_flow.push_back(int'(link_flit.flow));
      sent_event_length.push_back(tx_new_length);
      tx_new_length = 0;
    end
    while (tx_copy_base < rx_acked - longint'(REPLAY_DEPTH)) begin
      void'(tx_copy.pop_front());
      void'(tx_copies_seen.pop_front());
      void'(tx_send_cycle.pop_front());
      tx_copy_base++;
    end
  endfunction

  // a packet ended on the link before its tail, whose rest is discarded at intake if still arriving
  function automatic void close_early();
    // the freed rest leaves the flow's count at a time the testbench does not follow
    xoff_check = 1'b0;
    if (fault_event != "") begin
      mark_event(fault_event);
      fault_event = "";
    end
    // the port may have cut the intake a few cycles before the end reached the link
    if (link_expect.arrival.size() > 0 && link_expect.arrival[$] + IntakeCutWindow > cycle) begin
      count_known[CntFlitIn] = 1'b0;
      count_known[CntPktIn]  = 1'b0;
    end
    // an over-length flit that came after the read of the end is discarded, not counted
    if (link_expect.overlength_cycle >= 0 && link_expect.overlength_cycle + IntakeCutWindow > cycle)
      count_slack[CntOverlength]++;
    if (intake_expect != link_expect || !intake_open || intake_drop) return;
    ends_while_arriving++;
    intake_drop   = 1'b1;
    intake_expect = null;
  endfunction

  function automatic void note_ecc_end(int flow, string how);
    ecc_ends_allowed--;
    ecc_ends_seen++;
    ecc_end_flow  = flow;
    ecc_end_cycle = cycle;
    expected_count[CntEccUncorrectable]++;
    if (fault_event != "") begin
      mark_event(fault_event);
      fault_event = "";
    end
    $display("%0d double-bit fault on flit %0d of %0d, flow %0d packet %0d, %s", cycle, link_index,
             link_expect.data.size(), flow, link_expect.serial, how);
  endfunction

  // early ends of the watchdog and of a double-bit error, judged before the normal checks
  function automatic bit fault_end_flit(int flow);
    bit in_packet = link_index < link_expect.data.size() &&
        !(link_expect.loose_from >= 0 && link_index >= link_expect.loose_from);

    // flit k+1 ends the packet, and a stored tail there keeps its charge
    if (ecc_end_next) begin
      ecc_end_next = 1'b0;
      ecc_end_on_tail = link_expect.complete && link_index == link_expect.data.size() - 1;
      if (!(link_flit.tail && link_flit.stomp))
        tb_error($sformatf(
                 "flow %0d packet %0d: flit %0d after a damaged flit without tail and stomp",
                 flow,
                 link_expect.serial,
                 link_index
                 ));
      else close_early();
      return 1'b1;
    end

    // the added flit after the last one that arrived
    if (stall_cuts_allowed > 0 && !link_expect.complete && link_index == link_expect.data.size()
        && link_flit.tail && link_flit.stomp) begin
      stall_cuts_allowed--;
      stall_cuts_seen++;
      stall_cut_flow  = flow;
      stall_cut_delay = cycle - link_last_packet_flit;
      stall_cut_cycle = cycle;
      expected_count[CntStallTimeout]++;
      if (link_flit.data !== '0)
        tb_error($sformatf("flow %0d packet %0d: watchdog flit with data", flow, link_expect.serial
                 ));
      close_early();
      return 1'b1;
    end
    if (ecc_ends_allowed == 0 || !in_packet) return 1'b0;

    // the damaged flit ends the packet itself with tail and stomp
    if (link_flit.stomp && !link_expect.stomp[link_index]) begin
      ecc_end_on_tail = link_expect.complete && link_index == link_expect.data.size() - 1;
      if (link_flit.tail) begin
        note_ecc_end(flow, "ends the packet");
        close_early();
      end else begin
        tb_error($sformatf(
                 "flow %0d packet %0d: flit %0d stomped without tail",
                 flow,
                 link_expect.serial,
                 link_index
                 ));
        note_ecc_end(flow, "the next flit ends it");
        ecc_end_next = 1'b1;
      end
      return 1'b1;
    end

    // the damaged flit leaves as it is and the next one ends the packet
    if (!link_flit.stomp && !link_flit.tail && link_flit.data !== link_expect.data[link_index]) begin
      note_ecc_end(flow, "the next flit ends it");
      ecc_end_next = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // scoreboard check of one link flit against what the crossbar delivered
  function automatic void score_flit();
    int flow = int'(link_flit.flow);
    bit loose;
    bit last;

    // the receiver drops the head-less flits of a packet that a broken copy ended
    if (rx_drop_rest && !link_flit.head) return;
    rx_drop_rest = 1'b0;

    if (link_flit.head) begin
      if (flow == held_flow)
        tb_error($sformatf("packet of the quarantined flow %0d left before its release", flow));
      if (link_open)
        tb_error($sformatf("head of flow %0d inside a packet of flow %0d", flow, link_flow));
      link_open  = 1'b1;
      link_flow  = flow;
      link_index = 0;
      if (expect_queue[flow].size() == 0) begin
        tb_error($sformatf("packet of flow %0d that the crossbar did not deliver", flow));
        link_expect = null;
      end else begin
        link_expect = expect_queue[flow].pop_front();
        expect_outstanding--;
        latency_last = cycle - link_expect.head_cycle;
        if (latency_last > latency_max_seen) latency_max_seen = latency_last;
      end
    end else begin
      if (!link_open) begin
        tb_error($sformatf("flit of flow %0d outside a packet", flow));
        return;
      end
      if (flow != link_flow)
        tb_error($sformatf("flit of flow %0d inside a packet of flow %0d", flow, link_flow));
    end

    if (rx_broken_copy) begin
      rx_drop_rest = 1'b1;
    end else if (link_expect != null && fault_end_flit(flow)) begin
      // judged as an early end
    end else if (link_expect != null) begin
      if (link_index >= link_expect.data.size()) begin
        tb_error($sformatf(
                 "flow %0d packet %0d: link flit %0d not delivered by the crossbar",
                 flow,
                 link_expect.serial,
                 link_index
                 ));
      end else begin
        loose = link_expect.loose_from >= 0 && link_index >= link_expect.loose_from;
        last  = link_expect.complete && link_index == link_expect.data.size() - 1;
        if (loose) begin
          if (link_index == link_expect.loose_from && !link_flit.stomp)
            tb_error($sformatf(
                     "flow %0d packet %0d: flit %0d with a parity error sent without stomp",
                     flow,
                     link_expect.serial,
                     link_index
                     ));
          if (poison_exact && link_index == link_expect.loose_from) begin
            if (!link_flit.tail)
              tb_error($sformatf(
                       "flow %0d packet %0d: poisoned flit %0d does not end the packet",
                       flow,
                       link_expect.serial,
                       link_index
                       ));
            else close_early();
          end
        end else if (link_flit.stomp !== link_expect.stomp[link_index]) begin
          tb_error($sformatf(
                   "flow %0d packet %0d: flit %0d stomp %0b, expected %0b",
                   flow,
                   link_expect.serial,
                   link_index,
                   link_flit.stomp,
                   link_expect.stomp[link_index]
                   ));
        end
        if (!link_flit.stomp && link_flit.data !== link_expect.data[link_index])
          tb_error(
              $sformatf(
              "flow %0d packet %0d: flit %0d data differs", flow, link_expect.serial, link_index));
        if (link_flit.tail && !last && !(loose && link_flit.stomp))
          tb_error($sformatf(
                   "flow %0d packet %0d: tail on flit %0d of %0d",
                   flow,
                   link_expect.serial,
                   link_index,
                   link_expect.data.size()
                   ));
        if (!link_flit.tail && last)
          tb_error($sformatf(
                   "flow %0d packet %0d: no tail on its last flit %0d",
                   flow,
                   link_expect.serial,
                   link_index
                   ));
      end
    end
    link_index++;
    link_last_packet_flit = cycle;
    grfb_flit(flow);

    if (link_flit.tail) begin
      if (flow_backlog[flow] > 0) flow_backlog[flow]--;
      link_open = 1'b0;
      order_flow.push_back(flow);
      order_length.push_back(link_index);
      order_cycle.push_back(cycle);
      link_packets[flow]++;
      if (verbose) $display("%0d link packet flow %0d length %0d", cycle, flow, link_index);
    end
  endfunction

  function automatic void monitor_link();
    bit replayed;
    if (!rst_n) return;
    if (link_valid !== 1'b1) begin
      if (link_flit !== '0) tb_error("link fields not zero while link_valid is low");
      // the proof size cannot send every cycle, so there a run only needs accepted new flits
      if (link_saturable()) full_run = 0;
      return;
    end
    link_flits++;
    link_last_cycle = cycle;
    expected_count[CntFlitSent]++;
    if (link_flit.tail) expected_count[CntPktSent]++;
    if (link_flit.tail && link_flit.stomp) expected_count[CntStompSent]++;
    if (receive_flit(replayed)) begin
      score_flit();
      full_run = replayed ? 0 : full_run + 1;
    end else begin
      full_run = 0;
    end
    check_recovery();
  endfunction

  function automatic void check_recovery();
    longint recovery;
    if (recovery_event == "" || full_run < RecoveryRun) return;
    recovery = cycle - longint'(RecoveryRun) + 1 - recovery_cycle;
    $display("MEASURE recovery %0d event %s", recovery, recovery_event);
    if (recovery > recovery_worst) recovery_worst = recovery;
    if (link_saturable() && recovery > RecoveryLimit)
      tb_error($sformatf(
               "full rate returned %0d cycles after the %s, limit %0d",
               recovery,
               recovery_event,
               RecoveryLimit
               ));
    recovery_event = "";
  endfunction

  function automatic bit link_saturable();
    return longint'(LINK_CREDITS) > 2 * ReturnLatency;
  endfunction

  function automatic void mark_event(string name);
    if (recovery_event != "")
      tb_error($sformatf("no full rate between the %s and the %s", recovery_event, name));
    recovery_event = name;
    recovery_cycle = cycle;
    full_run = 0;
  endfunction

  // credits and acknowledges driven in this cycle
  function automatic void account_receiver_inputs();
    if (!rst_n) return;
    rx_outstanding -= int'(link_credit_return);
    if (link_credit_return != 0) begin
      return_cycle.push_back(cycle);
      return_count.push_back(int'(link_credit_return));
    end
    // an ACK covers its own flit, a NAK only the flits before it
    if (ack_valid && rx_ack_good && rx_ack_index + (rx_ack_nak ? 0 : 1) > rx_acked) begin
      rx_acked = rx_ack_index + (rx_ack_nak ? 0 : 1);
      rx_last_ack_taken = cycle;
      ack_cycle.push_back(cycle);
      ack_upto.push_back(rx_acked);
    end
  endfunction

  // mid-packet, the link may idle only for want of a flit, a credit or a replay slot
  function automatic void check_link_progress();
    bit waiting;
    while (return_cycle.size() > 0 && return_cycle[0] + ReturnLatency < cycle) begin
      void'(return_cycle.pop_front());
      credits_usable += longint'(return_count.pop_front());
    end
    while (ack_cycle.size() > 0 && ack_cycle[0] + ReturnLatency < cycle) begin
      void'(ack_cycle.pop_front());
      acked_usable = ack_upto.pop_front();
    end
    waiting = rst_n && !link_valid && link_open && link_expect != null &&
        link_index < link_expect.arrival.size() &&
        link_expect.arrival[link_index] + ArrivalSlack < cycle &&
        longint'(LINK_CREDITS) - rx_flits + credits_usable > 0 &&
        tx_new - acked_usable < longint'(REPLAY_DEPTH) && tx_new == rx_expected &&
        cycle > replay_quiet_until;
    link_idle_run = waiting ? link_idle_run + 1 : 0;
    if (link_idle_run == StallTolerance + 1)
      tb_error($sformatf(
               "flow %0d packet %0d: flit %0d held with a credit and a replay slot",
               link_flow,
               link_expect.serial,
               link_index
               ));
  endfunction

  function automatic void receiver_step();
    longint next = cycle + 1;
    int credits = 0;
    rx_next_credit = '0;
    rx_next_ack_valid = 1'b0;
    rx_next_ack = '0;
    rx_next_ack_good = 1'b0;
    rx_next_ack_index = 0;
    rx_next_ack_nak = 1'b0;
    if (!rst_n || since_reset <= ResetQuietCycles) return;

    // credits
    if (!rx_hold && next >= rx_stall_until) begin
      if (rx_stall_permille > 0 && int'($urandom_range(999, 0)) < rx_stall_permille) begin
        rx_stall_until = next + longint'(random_range(1, rx_stall_max));
      end else begin
        while (rx_credit_due.size() > 0 && rx_credit_due[0] <= next && credits < 3) begin
          void'(rx_credit_due.pop_front());
          credits++;
        end
      end
    end
    rx_next_credit = CREDIT_RETURN_W'(unsigned'(credits));

    // acknowledges in the order they were queued, ACKs that are due merged into one
    if (rx_nak_request && tx_new > rx_acked) begin
      rx_nak_request = 1'b0;
      queue_acknowledge(1'b1, tx_new - 1);
      // an ACK already on its way may cover the flit and make the NAK a stale one
      count_known[CntReplay] = 1'b0;
    end
    // the last ACK is repeated while the port has not taken it, so a lost one costs no timeout
    if (rx_ack_repeat && rx_expected > rx_acked && ack_queue_due.size() == 0 &&
        ack_ready_nak.size() == 0 && !rx_nak_pending && next - rx_ack_repeat_last >= AckRepeatCycles
        ) begin
      queue_acknowledge(1'b0, rx_expected - 1);
      rx_ack_repeat_last = next;
    end
    while (ack_queue_due.size() > 0 && ack_queue_due[0] <= next) begin
      void'(ack_queue_due.pop_front());
      ack_ready_nak.push_back(ack_queue_nak.pop_front());
      ack_ready_index.push_back(ack_queue_index.pop_front());
    end
    if (ack_ready_nak.size() == 0) return;
    if (ack_ready_nak[0]) begin
      rx_next_ack_nak   = 1'b1;
      rx_next_ack_index = ack_ready_index.pop_front();
      void'(ack_ready_nak.pop_front());
    end else if (next - rx_ack_last >= longint'(rx_ack_interval)) begin
      rx_next_ack_nak = 1'b0;
      while (ack_ready_nak.size() > 0 && !ack_ready_nak[0]) begin
        rx_next_ack_index = ack_ready_index.pop_front();
        void'(ack_ready_nak.pop_front());
      end
    end else begin
      return;
    end
    rx_ack_last = next;
    rx_next_ack.nak = rx_next_ack_nak;
    rx_next_ack.seq = seq_t'(rx_next_ack_index);
    rx_next_ack.check = ack_check(rx_next_ack_nak, rx_next_ack.seq);
    if (rx_ack_block || chance(rx_ack_drop_percent)) begin
      lost_acknowledge(rx_next_ack_nak);
      return;
    end
    rx_next_ack_valid = 1'b1;
    if (rx_ack_damage_all || chance(rx_ack_damage_percent)) begin
      rx_next_ack.check ^= ACK_CHECK_W'(1'b1) << $urandom_range(ACK_CHECK_W - 1, 0);
      expected_count[CntAckDamaged]++;
      lost_acknowledge(rx_next_ack_nak);
    end else begin
      rx_next_ack_good = 1'b1;
      if (rx_next_ack_nak) begin
        expected_count[CntNak]++;
        if (replay_counts_exact) expected_count[CntReplay]++;
      end
    end
  endfunction

  // a lost NAK, or a lost last ACK that is not repeated, leaves the port to its replay timer
  // the ACK repeat comes too late for a replay timeout near its reset value
  function automatic void lost_acknowledge(bit nak);
    if (replay_counts_exact) return;
    count_known[CntReplay] = 1'b0;
    count_known[CntReplayTimeout] = 1'b0;
  endfunction

  // crossbar flit of a packet
  function automatic xbar_flit_t make_flit(tb_packet packet, int index);
    xbar_flit_t flit;
    flit.data   = packet.data[index];
    flit.head   = packet.has_head && index == 0;
    flit.tail   = packet.has_tail && index == packet.data.size() - 1;
    flit.flow   = flit.head ? flow_t'(packet.flow) : flow_t'($urandom);
    flit.parity = even_parity(flit.data);
    if (index == packet.bad_parity_flit)
      flit.parity ^= NUM_WORDS'(1'b1) << $urandom_range(NUM_WORDS - 1, 0);
    return flit;
  endfunction

  // the first packet that may go, or the one of the flow holding the fewest flits
  function automatic tb_packet pick_packet();
    bit seen[int];
    int chosen = NoPacket;
    longint fewest = 0;
    tb_packet packet;
    for (int i = 0; i < xbar_pending.size() && i < PickWindow; i++) begin
      packet = xbar_pending[i];
      if (!packet.has_head) begin
        if (i == 0) chosen = 0;
        break;
      end
      if (seen.exists(packet.flow)) continue;
      seen[packet.flow] = 1'b1;
      if (xbar_obey_xoff && xoff_history[XOFF_LAG-1][packet.flow]) continue;
      if (chosen == NoPacket || stored_now[packet.flow] - sent_now[packet.flow] < fewest) begin
        chosen = i;
        fewest = stored_now[packet.flow] - sent_now[packet.flow];
      end
      if (!xbar_pick_emptiest) break;
    end
    if (chosen == NoPacket) return null;
    packet = xbar_pending[chosen];
    xbar_pending.delete(chosen);
    if (packet.has_head) xbar_flow_pending[packet.flow]--;
    return packet;
  endfunction

  // what the port must store of a transferred flit
  function automatic void intake_flit(tb_packet packet, int index, xbar_flit_t flit);
    bit bad_parity = index == packet.bad_parity_flit;
    if (flit.head) begin
      xbar_head_transfer_cycle = cycle;
      headless_run = 1'b0;
      if (intake_open && intake_drop) begin
        // a head ending a discarded or cut packet may or may not count as a missing tail
        count_known[CntMissingTail] = 1'b0;
      end else if (intake_open) begin
        expected_count[CntMissingTail]++;
        count_known[CntFlitIn] = 1'b0;
        count_known[CntPktIn] = 1'b0;
        // the added stomp flit may be counted on both sides or on neither
        xoff_check = 1'b0;
        if (intake_expect != null) begin
          intake_expect.data.push_back('0);
          intake_expect.arrival.push_back(cycle);
          intake_expect.stomp.push_back(1'b1);
          intake_expect.complete = 1'b1;
          note_stored(intake_expect.flow, intake_expect.data.size());
        end
      end
      intake_open   = 1'b1;
      intake_length = 1;
      intake_expect = null;
      if (packet.predicted_discard) begin
        intake_drop = 1'b1;
        intake_open = !flit.tail;
        expected_count[CntDiscardXoff]++;
      end else begin
        intake_drop = 1'b0;
        intake_expect = new();
        intake_expect.flow = int'(flit.flow);
        intake_expect.serial = packet.serial;
        intake_expect.head_cycle = cycle;
        expect_queue[intake_expect.flow].push_back(intake_expect);
        expect_outstanding++;
        grfb_backlog_start(intake_expect.flow);
        store_flit(flit, bad_parity);
      end
    end else if (!intake_open) begin
      expected_count[CntDiscardHeadless]++;
      if (!headless_run) headless_runs++;
      headless_run = 1'b1;
      if (bad_parity) count_known[CntParityError] = 1'b0;
    end else if (intake_drop) begin
      if (flit.tail) intake_open = 1'b0;
    end else begin
      intake_length++;
      store_flit(flit, bad_parity);
    end
  endfunction

  function automatic void store_flit(xbar_flit_t flit, bit bad_parity);
    intake_expect.data.push_back(flit.data);
    intake_expect.arrival.push_back(cycle);
    intake_expect.stomp.push_back(1'b0);
    expected_count[CntFlitIn]++;
    if (bad_parity) begin
      xoff_check = 1'b0;
      expected_count[CntParityError]++;
      if (intake_expect.loose_from < 0) intake_expect.loose_from = intake_expect.data.size() - 1;
    end
    if (flit.tail) begin
      expected_count[CntPktIn]++;
      intake_expect.complete = 1'b1;
      intake_open = 1'b0;
      note_stored(intake_expect.flow, intake_expect.data.size());
    end else if (intake_length >= max_pkt_len_setting) begin
      expected_count[CntOverlength]++;
      intake_expect.overlength_cycle = cycle;
      expected_count[CntPktIn]++;
      intake_expect.stomp[intake_expect.stomp.size()-1] = 1'b1;
      intake_expect.complete = 1'b1;
      intake_drop = 1'b1;
      note_stored(intake_expect.flow, intake_expect.data.size());
    end
  endfunction

  function automatic void note_stored(int flow, int length);
    stored_now[flow] += longint'(length);
    stored_event_cycle.push_back(cycle);
    stored_event_flow.push_back(flow);
    stored_event_length.push_back(length);
    stored_event_stage.push_back(0);
  endfunction

  // xoff in cycle k = cycle - CountLag against the count bounds of that cycle
  function automatic void check_xoff_counts();
    longint low;
    longint high;
    for (int i = 0; i < stored_event_cycle.size(); i++) begin
      int flow = stored_event_flow[i];
      if (stored_event_stage[i] == 0 && stored_event_cycle[i] <= cycle - longint'(CountLag)) begin
        stored_late[flow] += longint'(stored_event_length[i]);
        stored_event_stage[i] = 1;
      end
      if (stored_event_stage[i] == 1 && stored_event_cycle[i] <= cycle - longint'(2 * CountLag)) begin
        stored_later[flow] += longint'(stored_event_length[i]);
        stored_event_stage[i] = 2;
      end
    end
    while (stored_event_stage.size() > 0 && stored_event_stage[0] == 2) begin
      void'(stored_event_cycle.pop_front());
      void'(stored_event_flow.pop_front());
      void'(stored_event_length.pop_front());
      void'(stored_event_stage.pop_front());
    end
    while (sent_event_cycle.size() > 0 && sent_event_cycle[0] <= cycle - longint'(CountLag)) begin
      sent_late[sent_event_flow[0]] += longint'(sent_event_length[0]);
      void'(sent_event_cycle.pop_front());
      void'(sent_event_flow.pop_front());
      void'(sent_event_length.pop_front());
    end
    if (!xoff_check || since_reset < 4 * CountLag) return;
    for (int f = 0; f < NUM_FLOWS; f++) begin
      longint cap = longint'(cap_in_effect(f, cycle - longint'(CountLag)));
      high = stored_late[f] - sent_late[f];
      low  = stored_later[f] - sent_now[f];
      if (xoff_history[CountLag][f] && high < cap)
        tb_error($sformatf(
                 "xoff[%0d] high in cycle %0d with at most %0d flits held, cap %0d",
                 f,
                 cycle - longint'(CountLag),
                 high,
                 cap
                 ));
      if (!xoff_history[CountLag][f] && low >= cap)
        tb_error($sformatf(
                 "xoff[%0d] low in cycle %0d with at least %0d flits held, cap %0d",
                 f,
                 cycle - longint'(CountLag),
                 low,
                 cap
                 ));
    end
  endfunction

  // per-flow caps, each with the two values before it since checks run 3 cycles late
  function automatic void forget_caps();
    for (int f = 0; f < NUM_FLOWS; f++) begin
      cap_setting[f] = BUF_FLITS;
      cap_previous[f] = BUF_FLITS;
      cap_older[f] = BUF_FLITS;
      cap_changed[f] = -100_000;
      cap_changed_before[f] = -100_000;
    end
  endfunction

  function automatic void note_cap_write(int flow, int value);
    cap_older[flow] = cap_previous[flow];
    cap_previous[flow] = cap_setting[flow];
    cap_setting[flow] = value;
    cap_changed_before[flow] = cap_changed[flow];
    cap_changed[flow] = cycle;
  endfunction

  function automatic int cap_in_effect(int flow, longint at);
    if (at >= cap_changed[flow] + CapLag) return cap_setting[flow];
    if (at >= cap_changed_before[flow] + CapLag) return cap_previous[flow];
    return cap_older[flow];
  endfunction

  function automatic void crossbar_step();
    bit transfer = rst_n && xbar_valid && xbar_ready;

    // discard rule of a head first presented in this cycle
    if (xbar_valid && xbar_packet != null && xbar_index == 0 && xbar_packet.first_cycle == cycle
        && xbar_packet.has_head) begin
      bit all_high = 1'b1;
      for (int k = 0; k <= XOFF_LAG; k++) all_high &= xoff_history[k][xbar_packet.flow];
      xbar_packet.predicted_discard = all_high;
      if (all_high && xbar_packet.picked_obeying)
        tb_error($sformatf(
                 "crossbar presented a head of flow %0d against its xoff", xbar_packet.flow));
    end

    if (verbose && (xbar_valid || xbar_transfers == 0))
      $display(
          "%0d xbar valid %0b ready %0b head %0b tail %0b flow %0d",
          cycle,
          xbar_valid,
          xbar_ready,
          xbar_flit.head,
          xbar_flit.tail,
          xbar_flit.flow
      );
    if (transfer) begin
      xbar_transfers++;
      intake_flit(xbar_packet, xbar_index, xbar_flit);
      xbar_index++;
      if (xbar_index == xbar_packet.data.size()) xbar_packet = null;
    end

    // presentation in the next cycle
    if (xbar_valid && !transfer) begin
      xbar_next_valid = 1'b1;
      xbar_next_flit  = xbar_flit;
    end else begin
      xbar_next_valid = 1'b0;
      xbar_next_flit = xbar_flit;
      xbar_next_flit.head = 1'($urandom);
      xbar_next_flit.tail = 1'($urandom);
      if (!chance(xbar_gap_percent) && !xbar_paused()) begin
        if (xbar_packet == null) begin
          xbar_packet = pick_packet();
          if (xbar_packet != null) begin
            xbar_index = 0;
            xbar_packet.first_cycle = cycle + 1;
            xbar_packet.picked_obeying = xbar_obey_xoff;
          end
        end
        if (xbar_packet != null) begin
          xbar_next_valid = 1'b1;
          xbar_next_flit  = make_flit(xbar_packet, xbar_index);
        end
      end
    end
  endfunction

  function automatic bit xbar_paused();
    return xbar_packet != null && xbar_packet.serial == xbar_pause_serial &&
        xbar_index == xbar_pause_index;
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
      cycle++;
      if (model_on) model.sample(cycle_t'(cycle), take_sample());

      for (int k = HistoryDepth; k > 0; k--) xoff_history[k] = xoff_history[k-1];
      xoff_history[0] = rst_n ? xbar_xoff : '0;
      if (!rst_n) begin
        since_reset = 0;
        forget_port_state();
      end else if (since_reset < 1_000_000) begin
        since_reset++;
      end

      check_reset_outputs();
      monitor_apb();
      monitor_link();
      account_receiver_inputs();
      crossbar_step();
      receiver_step();
      check_xoff_counts();
      check_link_progress();

      if (cycle > cycle_limit) begin
        tb_error($sformatf("cycle budget of %0d exceeded", cycle_limit));
        end_test();
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk) begin
    if (started) begin
      xbar_valid <= xbar_next_valid;
      xbar_flit <= xbar_next_flit;
      link_credit_return <= rx_next_credit;
      ack_valid <= rx_next_ack_valid;
      ack <= rx_next_ack;
      rx_ack_good <= rx_next_ack_good;
      rx_ack_index <= rx_next_ack_index;
      rx_ack_nak <= rx_next_ack_nak;
    end
  end

  // test thread helpers, each returns just after a rising edge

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
    while (!(rst_n && since_reset > ResetQuietCycles)) @(posedge clk);
  endtask

  // drives after the edge, two nonblocking writes of psel in one step were seen to lose the later one
  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    #(EdgeSkew);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? wdata : $urandom;
    pstrb = 4'($urandom);
    if (write) pstrb = write_strobe;
    pprot = 3'($urandom);
    @(posedge clk);
    #(EdgeSkew);
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      if (++waits > ApbWaitLimit) begin
        tb_error($sformatf("no pready for the access to %04h", address));
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    if (verbose)
      $display(
          "%0d apb %s %04h %08h%s",
          cycle,
          write ? "write" : "read",
          address,
          write ? wdata : rdata,
          slverr ? " pslverr" : ""
      );
    @(posedge clk);
    #(EdgeSkew);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(logic [15:0] address, logic [31:0] value, bit expect_error = 1'b0);
    logic [31:0] unused_rdata;
    bit slverr;
    apb_access(1'b1, address, value, unused_rdata, slverr);
    if (slverr !== expect_error)
      tb_error($sformatf(
               "write %08h to %04h: pslverr %0b, expected %0b", value, address, slverr, expect_error
               ));
    if (address == RegMaxPktLen && !slverr) max_pkt_len_setting = int'(value);
    if (address >= RegCapBase && address < cap_addr(NUM_FLOWS) && !expect_error &&
        write_strobe == FullStrobe)
      note_cap_write(int'(address - RegCapBase) / 4, int'(value));
  endtask

  task automatic reg_read(logic [15:0] address, output logic [31:0] value,
                          input bit expect_error = 1'b0);
    bit slverr;
    apb_access(1'b0, address, '0, value, slverr);
    if (slverr !== expect_error)
      tb_error($sformatf("read of %04h: pslverr %0b, expected %0b", address, slverr, expect_error));
  endtask

  task automatic reg_check(logic [15:0] address, logic [31:0] expected, string name);
    logic [31:0] value;
    reg_read(address, value);
    if (value !== expected)
      tb_error($sformatf("%s (%04h) reads %08h, expected %08h", name, address, value, expected));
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
    write_strobe = strobe;
    reg_write(address, value, 1'b1);
    write_strobe = FullStrobe;
  endtask

  function automatic tb_packet new_packet(int flow, int length);
    tb_packet packet = new();
    packet.flow   = flow;
    packet.serial = xbar_serial++;
    for (int i = 0; i < length; i++) packet.data.push_back(random_data());
    return packet;
  endfunction

  function automatic void queue_packet(tb_packet packet);
    xbar_pending.push_back(packet);
    if (packet.has_head) xbar_flow_pending[packet.flow]++;
  endfunction

  function automatic void send(int flow, int length);
    queue_packet(new_packet(flow, length));
  endfunction

  function automatic bit crossbar_idle();
    return xbar_pending.size() == 0 && xbar_packet == null && !xbar_valid;
  endfunction

  task automatic wait_pending(int limit);
    while (xbar_pending.size() > limit) @(posedge clk);
  endtask

  task automatic wait_crossbar_idle();
    while (!crossbar_idle()) @(posedge clk);
  endtask

  // every flit acknowledged, after the replay timer if the last ACK was lost
  task automatic wait_link_settled();
    longint start = cycle;
    while (rx_acked < tx_new && cycle < start + 4 * longint'(REPLAY_TIMEOUT_RESET)) @(posedge clk);
    if (rx_acked < tx_new) tb_error($sformatf("%0d flits never acknowledged", tx_new - rx_acked));
    wait_drain();
  endtask

  // everything delivered and the link quiet
  task automatic wait_drain(int quiet = 16);
    int idle = 0;
    while (idle < quiet) begin
      @(posedge clk);
      if (crossbar_idle() && expect_outstanding == 0 && !link_open && !link_valid) idle++;
      else idle = 0;
    end
  endtask

  task automatic check_counters();
    logic [31:0] value;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (!count_known[i]) continue;
      reg_read(counter_addr(i), value);
      if (value > 32'(unsigned'(expected_count[i])) ||
          longint'(value) < expected_count[i] - count_slack[i] || $isunknown(value))
        tb_error($sformatf("COUNTER[%0d] is %0d, expected %0d", i, value, expected_count[i]));
    end
  endtask

  function automatic void grfb_set_flows(int flows[$], int quanta[$]);
    int total = 0;
    foreach (quanta[k]) total += quanta[k];
    for (int f = 0; f < NUM_FLOWS; f++) grfb_slot[f] = NoPacket;
    grfb_count = flows.size();
    grfb_worst = 0.0;
    foreach (flows[k]) begin
      grfb_flow[k] = flows[k];
      grfb_slot[flows[k]] = k;
      grfb_weight[k] = real'(total) / real'(quanta[k]);
      grfb_service[k] = 0.0;
    end
    for (int a = 0; a < grfb_count; a++) for (int b = 0; b < grfb_count; b++) grfb_low[a][b] = 0.0;
  endfunction

  function automatic void grfb_backlog_start(int flow);
    int j = grfb_slot[flow];
    flow_backlog[flow]++;
    if (j == NoPacket || flow_backlog[flow] != 1) return;
    for (int i = 0; i < grfb_count; i++) grfb_low[i][j] = grfb_service[i] - grfb_service[j];
  endfunction

  // a flit of i raises W_i - W_j, a flit of j lowers it, over intervals where j stays backlogged
  function automatic void grfb_flit(int flow);
    int  k = grfb_slot[flow];
    real difference;
    if (k == NoPacket) return;
    grfb_service[k] += grfb_weight[k];
    for (int other = 0; other < grfb_count; other++) begin
      if (other == k) continue;
      if (flow_backlog[grfb_flow[other]] > 0) begin
        difference = grfb_service[k] - grfb_service[other];
        if (difference - grfb_low[k][other] > grfb_worst)
          grfb_worst = difference - grfb_low[k][other];
      end
      difference = grfb_service[other] - grfb_service[k];
      if (difference < grfb_low[other][k]) grfb_low[other][k] = difference;
    end
  endfunction

  // packets between two link packets of one flow, counted by flow
  function automatic int order_find(int flow, int nth);
    int seen = 0;
    foreach (order_flow[i]) begin
      if (order_flow[i] == flow) begin
        if (seen == nth) return i;
        seen++;
      end
    end
    return NoPacket;
  endfunction

  function automatic int order_count_between(int first, int last, int flow);
    int count = 0;
    for (int i = first + 1; i < last; i++) if (order_flow[i] == flow) count++;
    return count;
  endfunction

  function automatic int order_longest_run(int flow, int first, int last);
    int run = 0;
    int longest = 0;
    for (int i = first; i < last && i < order_flow.size(); i++) begin
      run = (order_flow[i] == flow) ? run + 1 : 0;
      if (run > longest) longest = run;
    end
    return longest;
  endfunction

  function automatic int clamp_quantum(int quantum);
    return (quantum < QUANTUM_MIN) ? QUANTUM_MIN : (quantum > QUANTUM_MAX) ? QUANTUM_MAX : quantum;
  endfunction

  function automatic int max_length(int limit);
    return (limit < MAX_PKT_LEN) ? limit : MAX_PKT_LEN;
  endfunction

  function automatic int random_length();
    return chance(50) ? random_range(1, max_length(8)) : random_range(1, MAX_PKT_LEN);
  endfunction

  // tests

  task automatic test_smoke();
    for (int i = 0; i < 12; i++) send(i % 4, random_range(1, max_length(8)));
    wait_drain();
    check_counters();
  endtask

  task automatic test_latency();
    longint worst = 0;
    for (int i = 0; i < 4; i++) begin
      wait_drain();
      wait_cycles(20);
      send(i % NUM_FLOWS, (i == 0) ? 1 : random_range(1, max_length(6)));
      wait_drain();
      if (latency_last > 6)
        tb_error($sformatf("head at an idle port left after %0d cycles", latency_last));
      if (latency_last > worst) worst = latency_last;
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
    xbar_gap_percent = random_range(0, 30);
    rx_credit_delay = random_range(1, 20);
    rx_ack_interval = random_range(1, 8);
    rx_stall_permille = random_range(0, 8);
    rx_ack_drop_percent = random_range(0, 5);
    rx_ack_damage_percent = random_range(0, 5);
    if (link_errors) begin
      // replays from NAKs and the timer are not predicted here, only their delivery is checked
      rx_corrupt_permille = random_range(1, 8);
      rx_ack_repeat = chance(50);
      count_known[CntReplay] = 1'b0;
      count_known[CntReplayTimeout] = 1'b0;
    end
    if (chance(50)) set_caps(first, flows, random_range(MAX_PKT_LEN, BUF_FLITS));
    if (with_errors) begin
      rx_stall_permille = random_range(5, 20);
      rx_stall_max = random_range(50, 400);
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
          packet = new_packet(first + random_range(0, flows - 1), random_length());
          if (with_errors) begin
            if (chance(3)) packet.bad_parity_flit = random_range(0, packet.data.size() - 1);
            if (chance(2)) packet.has_head = 1'b0;
            if (i % 50 == 0) xbar_obey_xoff = chance(70);
          end
          queue_packet(packet);
          if (xbar_pending.size() > 32) wait_pending(16);
        end
        wait_crossbar_idle();
        writer_stop = 1'b1;
      end
      quantum_writer(1'b1);
    join
    xbar_obey_xoff = 1'b1;
    rx_stall_permille = 0;
    rx_ack_drop_percent = 0;
    rx_ack_damage_percent = 0;
    rx_corrupt_permille = 0;
    wait_drain();
    wait_link_settled();
    check_counters();
  endtask

  // blocks the link so that what the crossbar sends next is queued before any of it is scheduled
  task automatic freeze_link(int blocker_flow);
    rx_hold = 1'b1;
    send(blocker_flow, (LINK_CREDITS < MAX_PKT_LEN) ? LINK_CREDITS + MAX_PKT_LEN / 4 : MAX_PKT_LEN);
  endtask

  task automatic thaw_link();
    int held = 0;
    while (!crossbar_idle() && held < 20) begin
      @(posedge clk);
      held = (xbar_valid && !xbar_ready) ? held + 1 : 0;
    end
    wait_cycles(8);
    rx_hold = 1'b0;
  endtask

  task automatic test_credit_zero();
    int a = 1;
    int b = 2;
    int first;
    int second;
    set_quantum(a, QUANTUM_MIN);
    set_quantum(b, QUANTUM_MIN);
    freeze_link(0);
    send(a, QUANTUM_MIN);
    send(a, 1);
    for (int i = 0; i < QUANTUM_MIN + 3; i++) send(b, 1);
    thaw_link();
    wait_drain();
    first  = order_find(a, 0);
    second = order_find(a, 1);
    if (first == NoPacket || second == NoPacket) tb_error("packets of the charged flow missing");
    else if (order_count_between(first, second, b) != QUANTUM_MIN)
      tb_error($sformatf(
               "C reached 0: %0d packets of the other flow before the next round, expected %0d",
               order_count_between(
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
      order_flow.delete();
      freeze_link(3);
      send(a, QUANTUM_MIN - 1);
      send(a, 1);
      for (int i = 0; i < QUANTUM_MIN + 3; i++) send(b, 1);
      thaw_link();
      wait_drain();
      first  = order_find(a, 0);
      second = order_find(a, 1);
      if (first == NoPacket || second == NoPacket) tb_error("packets of the charged flow missing");
      else if (order_count_between(first, second, b) != 1)
        tb_error($sformatf(
                 "C = 1: %0d packets of the other flow in between, expected 1",
                 order_count_between(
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
    send(a, phi - 1);
    send(a, MAX_PKT_LEN);
    send(a, 1);
    for (int i = 0; i < expected + 8; i++) send(b, 1);
    thaw_link();
    wait_drain();
    for (int i = 0; i < 3; i++) index[i] = order_find(a, i);
    if (index[2] == NoPacket) begin
      tb_error("packets of the long flow missing");
    end else begin
      if (order_count_between(index[0], index[1], b) != 1)
        tb_error($sformatf(
                 "C = 1 before the long packet: %0d packets of the other flow, expected 1",
                 order_count_between(
                     index[0], index[1], b
                 )
                 ));
      if (order_count_between(index[1], index[2], b) != expected)
        tb_error($sformatf(
                 "after the long packet: %0d packets of the other flow, expected %0d",
                 order_count_between(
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
    send(a, MAX_PKT_LEN);
    wait_drain();

    // reactivated within its round: the debt is kept
    order_flow.delete();
    freeze_link(0);
    for (int i = 0; i < (rounds + 1) * phi; i++) send(b, 1);
    send(a, 1);
    thaw_link();
    wait_drain();
    between = order_count_between(order_find(0, 0), order_find(a, 0), b);
    if (order_find(a, 0) == NoPacket) tb_error("packet of the indebted flow missing");
    else if (between != rounds * phi)
      tb_error($sformatf(
               "indebted flow served after %0d packets of a fresh flow, expected %0d",
               between,
               rounds * phi
               ));

    // b alone moves RC by one round per quantum of 1-flit packets
    for (int i = 0; i < (half + half / 2 + 2) * phi; i++) begin
      send(b, 1);
      if (xbar_pending.size() > 16) wait_pending(8);
    end
    wait_drain();
    wait_cycles(4096 + 64);

    // idle across the wrap: a fresh quantum, served in the current round
    order_flow.delete();
    freeze_link(0);
    for (int i = 0; i < 4 * phi; i++) send(b, 1);
    send(a, 1);
    thaw_link();
    wait_drain();
    between = order_count_between(order_find(0, 0), order_find(a, 0), b);
    if (order_find(a, 0) == NoPacket) tb_error("packet of the stale flow missing");
    else if (between > phi)
      tb_error(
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
        send(a, 1);
        sent_a++;
      end else begin
        send(b, 1);
        sent_b++;
      end
      if (xbar_pending.size() > 24) wait_pending(12);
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
    run = order_longest_run(a, 0, order_flow.size());
    if (all_queued && run > 2)
      tb_error($sformatf("quantum rewritten while backlogged took effect (run of %0d)", run));

    // activated again after going idle
    order_flow.delete();
    freeze_link(0);
    interleave(a, b, 4 * phi_new, 4 * phi_old);
    thaw_link();
    wait_drain();
    run = order_longest_run(a, 0, order_flow.size());
    if (run < phi_new - phi_old)
      tb_error($sformatf("new quantum not applied at the next activation (longest run %0d)", run));

    // rewritten between activation and first selection
    set_quantum(a, phi_old);
    wait_drain();
    order_flow.delete();
    freeze_link(0);
    send(a, 1);
    wait_crossbar_idle();
    wait_cycles(6);
    set_quantum(a, phi_new);
    interleave(a, b, count - 1, count);
    thaw_link();
    wait_drain();
    run = order_longest_run(a, 0, order_flow.size());
    if (all_queued && run > 2)
      tb_error($sformatf("quantum written after activation took effect (run of %0d)", run));
    check_counters();
  endtask

  task automatic test_stall_waiting();
    longint sent;
    freeze_link(0);
    for (int f = 1; f < NUM_FLOWS; f++) begin
      send(f, 1);
      if (xbar_pending.size() > 32) wait_pending(16);
    end
    wait_crossbar_idle();
    wait_cycles(20);
    sent = link_flits;
    wait_cycles(STALL_LIMIT_RESET + 500);
    if (link_flits != sent) tb_error("flits left the port without credits");
    if (link_open !== 1'b1 && LINK_CREDITS < MAX_PKT_LEN)
      tb_error("the stall did not hold a packet open");
    rx_hold = 1'b0;
    wait_drain();
    if (order_flow.size() != NUM_FLOWS)
      tb_error($sformatf("%0d packets delivered, expected %0d", order_flow.size(), NUM_FLOWS));
    check_counters();
  endtask

  task automatic test_cut_through();
    longint first_cycle;
    longint first_flits;
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    first_flits = link_flits;
    for (int i = 0; i < 300; i++) send(1, 1 + (i % 2));
    while (link_flits == first_flits) @(posedge clk);
    first_cycle = cycle;
    wait_drain();
    $display("link idle cycles in the run: %0d",
             (link_last_cycle - first_cycle + 1) - (link_flits - first_flits));
    check_counters();
  endtask

  // the charge of flow 1 and the arrival of flow 2 are swept across each other
  task automatic test_same_list();
    for (int offset = -10; offset <= 8; offset++) begin
      rx_hold = 1'b1;
      send(0, LINK_CREDITS - 1);
      send(1, 3);
      send(1, 1);
      wait_crossbar_idle();
      wait_cycles(10);
      if (offset < 0) begin
        rx_hold = 1'b0;
        wait_cycles(-offset);
        send(2, 1);
      end else begin
        send(2, 1);
        wait_cycles(offset);
        rx_hold = 1'b0;
      end
      wait_drain();
    end
    check_counters();
  endtask

  task automatic test_single_idle();
    for (int gap = 0; gap < 10; gap++) begin
      wait_drain();
      wait_cycles(10);
      send(1, 1);
      if (gap > 0) begin
        wait_crossbar_idle();
        wait_cycles(gap - 1);
      end
      send(2, random_range(1, 2));
      wait_drain();
      if (latency_max_seen > 6)
        tb_error($sformatf("latency %0d at an idle port", latency_max_seen));
    end
    check_counters();
  endtask

  task automatic xoff_traffic(int rounds);
    for (int r = 0; r < rounds; r++) begin
      freeze_link(0);
      for (int i = 0; i < 24; i++) send(1 + (i % 3), random_range(1, max_length(4)));
      wait_cycles(random_range(40, 120));
      rx_hold = 1'b0;
      wait_cycles(random_range(10, 60));
    end
    wait_crossbar_idle();
    wait_drain();
  endtask

  task automatic test_xoff();
    logic [31:0] value;
    set_caps(0, 4, max_length(8));
    xbar_obey_xoff = 1'b1;
    xoff_traffic(12);
    reg_read(counter_addr(CntDiscardXoff), value);
    if (value != 0) tb_error($sformatf("%0d discards of a crossbar that obeys xoff", value));
    check_counters();
    xbar_obey_xoff = 1'b0;
    xoff_traffic(12);
    if (expected_count[CntDiscardXoff] == 0) tb_error("no head was sent against xoff");
    $display("heads discarded for xoff: %0d", expected_count[CntDiscardXoff]);
    check_counters();
    xbar_obey_xoff = 1'b1;
  endtask

  task automatic test_xoff_held();
    int target = 1;
    int filler = 2;
    int tries = 0;
    freeze_link(0);
    send(target, max_length(4));
    wait_crossbar_idle();
    while (tries < 40) begin
      send(filler, MAX_PKT_LEN);
      filler = (filler + 1 < NUM_FLOWS) ? filler + 1 : 2;
      wait_crossbar_idle();
      wait_cycles(6);
      tries++;
      if (!xbar_ready) break;
    end
    send(target, max_length(3));
    wait_cycles(20);
    if (!(xbar_valid && !xbar_ready)) tb_error("the head was not held by backpressure");
    set_cap(target, 1);
    wait_cycles(NUM_FLOWS + 8);
    if (!xbar_xoff[target]) tb_error("xoff did not rise while the head was held");
    if (!(xbar_valid && !xbar_ready)) tb_error("the head was not held until xoff rose");
    rx_hold = 1'b0;
    wait_drain();
    if (expected_count[CntDiscardXoff] != 0) tb_error("the held head was predicted as discarded");
    set_cap(target, BUF_FLITS);
    check_counters();
  endtask

  task automatic check_log_entry(err_type_e kind, int flow);
    logic [31:0] value;
    reg_read(RegErrlogEntry, value);
    if (err_type_e'(value[3:0]) != kind)
      tb_error($sformatf("error log type %0d, expected %0d", value[3:0], kind));
    else if (flow >= 0 && value[4+:FLOW_W] != flow_t'(flow))
      tb_error($sformatf("error log flow %0d, expected %0d", value[4+:FLOW_W], flow));
    reg_write(RegErrlogPop, $urandom);
  endtask

  task automatic test_parity();
    tb_packet packet;
    int flows[$];
    reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
    for (int i = 0; i < 6; i++) begin
      int length = random_range(1, max_length(6));
      packet = new_packet(1 + i % 3, length);
      packet.bad_parity_flit = (i == 0) ? length - 1 : random_range(0, length - 1);
      flows.push_back(packet.flow);
      queue_packet(packet);
      send(3 - i % 3, random_range(1, max_length(6)));
      wait_drain();
    end
    if (irq !== 1'b1) tb_error("irq not raised by a parity error");
    foreach (flows[i]) check_log_entry(ERR_PARITY, flows[i]);
    reg_write(RegIrqStatus, word(1 << IRQ_INGRESS));
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq still high after IRQ_STATUS was cleared");
    check_counters();
  endtask

  task automatic test_headless();
    tb_packet packet;
    logic [31:0] value;

    // runs of head-less flits at an idle port
    for (int run = 0; run < 3; run++) begin
      packet = new_packet(0, random_range(1, 5));
      packet.has_head = 1'b0;
      queue_packet(packet);
      send(1 + run % 2, random_range(1, max_length(4)));
      wait_drain();
    end
    for (int run = 0; run < 3; run++) check_log_entry(ERR_HEADLESS, -1);
    check_counters();

    // the rest of a packet cut by a reset arrives head-less
    for (int round = 0; round < 3; round++) begin
      int cut = 1 + round % (MAX_PKT_LEN - 2);
      send(2, MAX_PKT_LEN);
      send(3, 2);
      while (!(xbar_packet != null && xbar_packet.flow == 2 && xbar_index >= cut)) @(posedge clk);
      reset_port(2);
      wait_port_ready();
      wait_crossbar_idle();
      wait_drain();
      if (expected_count[CntDiscardHeadless] == 0) tb_error("no head-less flit after the reset");
      reg_read(RegStatus, value);
      if (value[12:8] != 5'(unsigned'(headless_runs)))
        tb_error($sformatf("error log holds %0d entries, expected %0d", value[12:8], headless_runs
                 ));
      check_log_entry(ERR_HEADLESS, -1);
      check_counters();
    end
  endtask

  task automatic test_missing_tail();
    tb_packet packet;
    for (int i = 0; i < 4; i++) begin
      packet = new_packet(1 + i % 2, random_range(1, max_length(6) - 1));
      packet.has_tail = 1'b0;
      queue_packet(packet);
      send((i < 2) ? 3 : packet.flow, random_range(1, max_length(4)));
      wait_drain();
    end
    for (int i = 0; i < 4; i++) check_log_entry(ERR_MISSING_TAIL, 1 + i % 2);
    check_counters();
  endtask

  task automatic test_overlength();
    int limit = max_length(8) / 2 + 1;
    reg_write(RegMaxPktLen, word(limit));
    send(1, limit + 3);
    send(2, limit);
    send(1, limit - 1);
    send(3, limit + 1);
    send(2, 1);
    wait_drain();
    check_log_entry(ERR_OVERLENGTH, 1);
    check_log_entry(ERR_OVERLENGTH, 3);
    reg_write(RegMaxPktLen, 32'd1);
    send(1, 3);
    send(2, 1);
    wait_drain();
    check_log_entry(ERR_OVERLENGTH, 1);
    reg_write(RegMaxPktLen, MAX_PKT_LEN);
    send(1, MAX_PKT_LEN);
    wait_drain();
    check_counters();
  endtask

  task automatic test_ack();
    logic [31:0] value;
    reg_write(RegIrqEnable, word(1 << IRQ_LINK));
    rx_ack_damage_percent = 30;
    rx_ack_drop_percent   = 10;
    for (int i = 0; i < 60; i++) begin
      send(random_range(0, 3), random_range(1, max_length(16)));
      if (i == 30) rx_nak_request = 1'b1;
    end
    wait_crossbar_idle();
    wait_drain();
    rx_ack_damage_percent = 0;
    rx_ack_drop_percent   = 0;
    wait_cycles(rx_ack_delay + 16);
    if (expected_count[CntAckDamaged] == 0) tb_error("no damaged acknowledge was sent");
    if (irq !== 1'b1) tb_error("irq not raised by a damaged acknowledge");
    reg_read(RegErrlogEntry, value);
    if (value[3:0] != ERR_ACK_DAMAGED && value[3:0] != ERR_NAK)
      tb_error($sformatf("error log type %0d after a damaged acknowledge", value[3:0]));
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
    if (xbar_xoff !== '1) tb_error("a cap of 0 did not raise every xoff");
    set_caps(0, NUM_FLOWS, BUF_FLITS);
    reg_check(cap_addr(0), BUF_FLITS, "CAP");
    if (xbar_xoff !== '0) tb_error("xoff still high after the cap was raised");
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
      if (value !== 0) tb_error($sformatf("unmapped %04h reads %08h", unmapped[i], value));
    end

    // counters count and clear on write
    for (int i = 0; i < 5; i++) send(1, 2);
    wait_drain();
    check_counters();
    reg_write(counter_addr(CntFlitIn), $urandom);
    reg_write(counter_addr(CntFlitSent), 0);
    expected_count[CntFlitIn]   = 0;
    expected_count[CntFlitSent] = 0;
    check_counters();

    // cleared under traffic, a clear may act from the first access cycle on
    for (int i = 0; i < 200; i++) send(2, 1);
    wait_cycles(60);
    reg_write(counter_addr(CntFlitSent), 0);
    expected_count[CntFlitSent] = 0;
    wait_drain();
    count_known[CntFlitSent] = 1'b0;
    check_counters();
    count_known[CntFlitSent] = 1'b1;
    reg_read(counter_addr(CntFlitSent), value);
    if (longint'(value) < expected_count[CntFlitSent] ||
        longint'(value) > expected_count[CntFlitSent] + 1)
      tb_error($sformatf(
               "COUNTER[%0d] cleared under traffic reads %0d, expected %0d",
               CntFlitSent,
               value,
               expected_count[CntFlitSent]
               ));
    expected_count[CntFlitSent] = longint'(value);

    // error log, status, irq and W1C
    reg_write(RegIrqEnable, word(1 << IRQ_INGRESS) | word(1 << IRQ_ERRLOG_OVERFLOW));
    for (int i = 0; i < ERRLOG_DEPTH + 2; i++) begin
      tb_packet packet = new_packet(0, 1);
      packet.has_head = 1'b0;
      queue_packet(packet);
      send(i % NUM_FLOWS, 1);
    end
    wait_drain();
    wait_cycles(2);
    reg_read(RegStatus, value);
    if (value[12:8] != 5'(unsigned'(ERRLOG_DEPTH)) || !value[16])
      tb_error($sformatf(
               "STATUS %08h after %0d errors, log of %0d", value, ERRLOG_DEPTH + 2, ERRLOG_DEPTH));
    reg_read(RegIrqStatus, value);
    if (value != (word(1 << IRQ_INGRESS) | word(1 << IRQ_ERRLOG_OVERFLOW)))
      tb_error($sformatf("IRQ_STATUS %08h", value));
    if (irq !== 1'b1) tb_error("irq low with enabled status bits");
    reg_write(RegIrqStatus, word(1 << IRQ_INGRESS));
    reg_check(RegIrqStatus, word(1 << IRQ_ERRLOG_OVERFLOW), "IRQ_STATUS");
    if (irq !== 1'b1) tb_error("irq low with the overflow bit set");
    reg_write(RegIrqEnable, word(1 << IRQ_INGRESS));
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq high with no enabled status bit");
    reg_write(RegErrlogCtrl, 1);
    reg_read(RegStatus, value);
    if (value[16]) tb_error("overflow flag not cleared by ERRLOG_CTRL");
    for (int i = 0; i < ERRLOG_DEPTH; i++) check_log_entry(ERR_HEADLESS, -1);
    reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
    reg_check(RegStatus, 0, "STATUS");
    reg_write(RegIrqStatus, 32'hFF);
    reg_check(RegIrqStatus, 0, "IRQ_STATUS");
    check_counters();
  endtask

  task automatic test_reset_traffic();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 40; i++) send(random_range(0, NUM_FLOWS - 1), random_length());
      wait_cycles(random_range(50, 400));
      reset_port(random_range(1, 5));
      xbar_pending.delete();
      for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
      wait_port_ready();
    end
    for (int i = 0; i < 40; i++) send(random_range(0, NUM_FLOWS - 1), random_length());
    wait_drain();
    check_counters();
  endtask

  task automatic test_reset_first();
    logic [31:0] value;
    bit slverr;
    for (int round = 0; round < 2; round++) begin
      send(1, 2);
      wait_drain();
      #(EdgeSkew) rst_n = 1'b0;
      send(2, 3);
      wait_cycles(3);
      #(EdgeSkew) rst_n = 1'b1;
      wait_cycles(3);
      if (since_reset != ResetQuietCycles) tb_error("reset bookkeeping out of step");
      if (round == 0) apb_access(1'b0, RegId, '0, value, slverr);
      else apb_access(1'b1, quantum_addr(1), QUANTUM_MIN, value, slverr);
      if (slverr || (round == 0 && value !== IdValue))
        tb_error($sformatf("first access after reset: %08h, pslverr %0b", value, slverr));
      if (xbar_head_transfer_cycle != cycle - 2)
        tb_error($sformatf(
                 "the held head was not taken in the first cycle after reset (%0d, %0d)",
                 xbar_head_transfer_cycle,
                 cycle
                 ));
      wait_drain();
    end
    reg_check(quantum_addr(1), QUANTUM_MIN, "QUANTUM");
    check_counters();
  endtask

  // link layer tests run under a load that keeps the link at full rate
  bit feeding;

  task automatic feeder(int flows);
    int next_flow = 0;
    while (feeding) begin
      while (xbar_pending.size() < 16) begin
        send(1 + next_flow % (NUM_FLOWS - 1), random_range(1, max_length(3)));
        next_flow = (next_flow + 1) % flows;
      end
      @(posedge clk);
    end
  endtask

  task automatic start_load();
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    xbar_gap_percent = 0;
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

  function automatic void corrupt(longint index, int copy, string event_name);
    rx_corrupt_index.push_back(index);
    rx_corrupt_copy.push_back(copy);
    rx_corrupt_event.push_back(event_name);
  endfunction

  task automatic wait_recovered();
    longint start = cycle;
    while (recovery_event != "" && cycle < start + RecoveryWait) @(posedge clk);
    if (recovery_event != "") begin
      tb_error($sformatf("no full rate %0d cycles after the %s", RecoveryWait, recovery_event));
      recovery_event = "";
    end
  endtask

  task automatic wait_first_replay();
    longint start = cycle;
    while (!tx_replay_seen && cycle < start + RecoveryWait) @(posedge clk);
    if (!tx_replay_seen) tb_error("no replayed flit on the link");
  endtask

  function automatic void expect_replay(bit timeout);
    expected_count[CntReplay]++;
    if (timeout) expected_count[CntReplayTimeout]++;
  endfunction

  task automatic test_replay_nak();
    logic [31:0] value;
    replay_counts_exact = 1'b1;
    start_load();
    for (int i = 0; i < 4; i++) begin
      rx_corrupt_hits = 0;
      corrupt(tx_new + 8 + longint'(i), 1, "nak");
      wait_corrupt_hits(1);
      wait_recovered();
      wait_cycles(50);
    end
    stop_load();
    reg_read(RegErrlogEntry, value);
    if (value[3:0] != ERR_NAK) tb_error($sformatf("error log type %0d after a NAK", value[3:0]));
    check_counters();
  endtask

  task automatic ack_outage(bit damage, int length);
    if (damage) rx_ack_damage_all = 1'b1;
    else rx_ack_block = 1'b1;
    wait_cycles(length);
    rx_ack_damage_all = 1'b0;
    rx_ack_block = 1'b0;
    mark_event(damage ? "damaged_ack" : "lost_ack");
    wait_recovered();
    wait_cycles(50);
  endtask

  task automatic test_replay_ack_outage(bit damage);
    int lengths[$] = '{1, 20, 60, 120};
    replay_counts_exact = 1'b1;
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
    replay_counts_exact = 1'b1;
    rx_ack_repeat = 1'b0;
    foreach (timeouts[i]) begin
      if (timeouts[i] != REPLAY_TIMEOUT_RESET) reg_write(RegReplayTimeout, word(timeouts[i]));
      for (int k = 0; k < 6; k++) send(1 + k % 3, random_range(1, max_length(4)));
      wait_crossbar_idle();
      while (expect_outstanding > 0 || link_open) @(posedge clk);
      rx_ack_block   = 1'b1;
      tx_replay_seen = 1'b0;
      wait_cycles(2);
      // the timer runs from the last accepted acknowledge or the oldest unacknowledged flit
      base = tx_send_cycle[rx_acked-tx_copy_base];
      if (rx_last_ack_taken > base) base = rx_last_ack_taken;
      while (!tx_replay_seen && cycle < base + longint'(2 * timeouts[i])) @(posedge clk);
      rx_ack_block = 1'b0;
      if (!tx_replay_seen) begin
        tb_error($sformatf("no replay %0d cycles after the last acknowledge", 2 * timeouts[i]));
        continue;
      end
      waited = tx_first_replay_cycle - base;
      $display("MEASURE replay_timeout %0d setting %0d", waited, timeouts[i]);
      if (waited < longint'(timeouts[i]) || waited > longint'(timeouts[i]) + TimeoutSlack)
        tb_error($sformatf(
                 "replay %0d cycles after the last acknowledge, timeout %0d", waited, timeouts[i]));
      expect_replay(1'b1);
      mark_event("timeout");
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
    rx_credit_delay = SlowCreditDelay;
  endfunction

  function automatic void fast_credits();
    rx_credit_delay = 1;
    foreach (rx_credit_due[k]) if (rx_credit_due[k] > cycle + 1) rx_credit_due[k] = cycle + 1;
  endfunction

  task automatic wait_corrupt_hits(int count);
    longint start = cycle;
    while (rx_corrupt_hits < count && cycle < start + RecoveryWait) @(posedge clk);
    if (rx_corrupt_hits < count) tb_error("a flit chosen for corruption never came");
  endtask

  // the NAK of a replayed flit arrives while that replay waits for credits
  task automatic test_replay_nak_during();
    replay_counts_exact = 1'b1;
    start_load();
    for (int i = 0; i < 3; i++) begin
      slow_credits();
      wait_cycles(SlowCreditDelay);
      rx_corrupt_hits = 0;
      corrupt(tx_new + 4, 1, "");
      corrupt(tx_new + 5 + longint'(i), 2, "");
      wait_corrupt_hits(2);
      rx_hold = 1'b1;
      wait_cycles(AckLoopCycles + rx_ack_delay + 20);
      rx_hold = 1'b0;
      fast_credits();
      mark_event("nak_during_replay");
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
    int normal_delay = rx_ack_delay;
    replay_counts_exact = 1'b1;
    // late ACKs must not start the timer
    reg_write(RegReplayTimeout, LongReplayTimeout);
    rx_ack_delay = 3 * AckLoopCycles;
    start_load();
    for (int i = 0; i < 2; i++) begin
      wait_cycles(2 * rx_ack_delay);
      target = tx_new + 2;
      tx_replay_seen = 1'b0;
      replayed_before = tx_replayed;
      corrupt(target, 1, "");
      wait_first_replay();
      rx_ack_delay = normal_delay;
      sent_before  = tx_new;
      mark_event("window_full");
      while (tx_new == sent_before && cycle < tx_first_replay_cycle + RecoveryWait) @(posedge clk);
      $display("MEASURE replay_window %0d replayed of %0d sent", tx_replayed - replayed_before,
               sent_before - target);
      if (tx_replayed - replayed_before != sent_before - target)
        tb_error($sformatf(
                 "%0d flits replayed from seq %0d, %0d were sent",
                 tx_replayed - replayed_before,
                 seq_t'(target),
                 sent_before - target
                 ));
      wait_recovered();
      rx_ack_delay = 3 * AckLoopCycles;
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
    replay_counts_exact = 1'b1;
    model.set_replay_faults(1'b1);
    start_load();
    for (int i = 0; i < BrokenCopies; i++) begin
      target = tx_new + 8 + longint'(3 * i);
      rx_corrupt_hits = 0;
      broken_copy_index = target;
      corrupt(target, 1, "nak");
      while (tx_new <= target) @(posedge clk);
      flip_replay_bit(target, BrokenCopyBits[0]);
      flip_replay_bit(target, BrokenCopyBits[1]);
      wait_corrupt_hits(1);
      wait_recovered();
      wait_cycles(50);
      broken_copy_index = -1;
    end
    stop_load();
    if (broken_copies_seen != BrokenCopies)
      tb_error($sformatf("%0d copies sent as stomped tails, expected %0d", broken_copies_seen,
                         BrokenCopies));
    check_counters();
    check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");
    for (int i = 0; i < ERRLOG_DEPTH; i++) begin
      reg_read(RegErrlogEntry, value);
      if (value == 0) break;
      if (err_type_e'(value[3:0]) != ERR_NAK)
        tb_error($sformatf("error log type %0d after broken replay copies", value[3:0]));
      reg_write(RegErrlogPop, 0);
    end
  endtask

  task automatic test_replay_credits();
    replay_counts_exact = 1'b1;
    start_load();
    for (int i = 0; i < 2; i++) begin
      slow_credits();
      wait_cycles(SlowCreditDelay);
      tx_replay_seen = 1'b0;
      corrupt(tx_new + 4, 1, "");
      wait_first_replay();
      wait_cycles(i);
      rx_hold = 1'b1;
      wait_cycles(REPLAY_TIMEOUT_RESET + 100);
      rx_hold = 1'b0;
      fast_credits();
      mark_event("credits");
      wait_recovered();
      wait_cycles(50);
    end
    stop_load();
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
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    xbar_gap_percent = 0;
    rx_hold = 1'b1;

    while (release_cycle < 0 || cycle < release_cycle + window) begin
      if (xbar_pending.size() < 32) begin
        send(next_flow, random_range(min_length, max_length_setting));
        next_flow = (next_flow + 1) % flows;
        continue;
      end
      @(posedge clk);
      if (rx_hold && xbar_valid && !xbar_ready) begin
        rx_hold = 1'b0;
        release_cycle = cycle;
        cycles_before = model.util_cycles;
        busy_before = model.util_busy;
      end
    end

    // cycles with a waiting flit, a credit and a replay slot, as the reference model counts them
    counted = model.util_cycles - cycles_before;
    utilization = real'(model.util_busy - busy_before) / real'((counted > 0) ? counted : 1);
    $display("MEASURE utilization %0.4f shape %s", utilization, shape);
    // four credits cannot cover the return loop, so the proof size link is never saturated
    if (longint'(LINK_CREDITS) > 2 * ReturnLatency && longint'(counted) < window / 2)
      tb_error($sformatf("%s: only %0d of %0d cycles counted as saturated", shape, counted, window
               ));
    if (utilization < UtilizationTarget)
      tb_error($sformatf("%s: utilization %0.4f below %0.2f", shape, utilization, UtilizationTarget
               ));
    if (utilization < utilization_worst || utilization_worst_shape == "none") begin
      utilization_worst = utilization;
      utilization_worst_shape = shape;
    end

    xbar_pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
    wait_drain();
  endtask

  task automatic test_utilization(longint window);
    int flow_counts[$] = '{1, 2, 8, 64, 512};
    int last_flows = 0;
    utilization_worst = 1.0;
    utilization_worst_shape = "none";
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
    $display("MEASURE utilization_worst %0.4f shape %s", utilization_worst,
             utilization_worst_shape);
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
    $display("MEASURE grfb %0.1f bound %0d theorem %0.0f load %s", grfb_worst,
             2 * total + 2 * longest, theorem, load);
    $display("reference model grfb %0.1f", model.grfb_max_all());
    // the target 2F + 2L is known to be missed, the theorem bound must hold
    if (grfb_worst > limit)
      tb_error($sformatf(
               "GRFB %0.1f above the Fairness Theorem bound %0.1f and the pipeline %0.1f",
               grfb_worst,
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
    model.set_grfb_flows(flows);
    grfb_set_flows(flows, quanta);
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    xbar_pick_emptiest = 1'b1;

    // the crossbar and the link run at one rate, so the backlog is built with the link held
    rx_hold = 1'b1;
    end_cycle = cycle + longint'(rounds) * longint'(total);
    while (cycle < end_cycle) begin
      foreach (flows[i]) begin
        if (xbar_flow_pending[flows[i]] < 2) send(flows[i], random_range(1, MAX_PKT_LEN));
      end
      @(posedge clk);
      if (rx_hold && xbar_valid && !xbar_ready) begin
        end_cycle = cycle + longint'(rounds) * longint'(total);
        rx_hold   = 1'b0;
      end
    end
    xbar_pending.delete();
    foreach (flows[i]) xbar_flow_pending[flows[i]] = 0;
    wait_drain();
    report_grfb("section5", quanta, MAX_PKT_LEN);
    check_counters();
  endtask

  // the ERR counterexample, a 9 and 10 flit pair after each idle gap against 1-flit packets
  task automatic test_fairness_err();
    int flows[$] = '{1, 2};
    int quanta[$] = '{quantum_low(), quantum_low()};
    int longest = max_length(10);
    model.set_grfb_flows(flows);
    grfb_set_flows(flows, quanta);
    set_quantum(1, quantum_low());
    set_quantum(2, quantum_low());
    set_caps(1, 2, max_length(16));
    rx_hold = 1'b1;
    while (stored_now[2] - sent_now[2] < longint'(max_length(
        16
    ))) begin
      if (xbar_flow_pending[2] < 4) send(2, 1);
      @(posedge clk);
    end
    rx_hold = 1'b0;
    for (int round = 0; round < 200; round++) begin
      int done = link_packets[1] + 2;
      send(1, longest - 1);
      send(1, longest);
      while (link_packets[1] < done) begin
        if (xbar_flow_pending[2] < 4) send(2, 1);
        @(posedge clk);
      end
      for (int gap = random_range(2, 12); gap > 0; gap--) begin
        if (xbar_flow_pending[2] < 4) send(2, 1);
        @(posedge clk);
      end
    end
    wait_drain();
    report_grfb("err_counterexample", quanta, longest);
    set_caps(1, 2, BUF_FLITS);
    check_counters();
  endtask

  // fault injection through the bank RAM models, an entry's fault lasts until it is written again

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
    if (verbose) $display("%0d single-bit fault in entry %0d", cycle, entry);
    flip_ram_bit(entry, code_bit(random_range(0, NUM_WORDS - 1), random_range(0, CodeBits - 1)));
    flips_done++;
  endfunction

  function automatic void inject_double();
    int entry = pick_entry();
    int word_index = random_range(0, NUM_WORDS - 1);
    int first = random_range(0, CodeBits - 1);
    int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
    if (verbose) $display("%0d double-bit fault in entry %0d", cycle, entry);
    flip_ram_bit(entry, code_bit(word_index, first));
    flip_ram_bit(entry, code_bit(word_index, second));
    flips_done++;
    model.note_double_fault();
  endfunction

  function automatic longint buffered_flits();
    longint total = 0;
    for (int f = 0; f < NUM_FLOWS; f++) total += stored_now[f] - sent_now[f];
    return total;
  endfunction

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
          tb_error($sformatf(
                   "error log type %0d with flow %0d, expected %0d", kind, value[4+:FLOW_W], flow));
        reg_write(RegErrlogPop, 0);
        return;
      end
      reg_write(RegErrlogPop, 0);
    end
    tb_error($sformatf("no error log entry of type %0d", kind));
  endtask

  task automatic check_irq_bit(int irq_bit, string name);
    logic [31:0] value;
    reg_read(RegIrqStatus, value);
    if (!value[irq_bit]) tb_error($sformatf("IRQ_STATUS.%s not set", name));
    wait_cycles(2);
    if (irq !== 1'b1) tb_error($sformatf("irq low with IRQ_STATUS.%s enabled", name));
  endtask

  // the link is held until the crossbar has been refused for a while, so the buffer is full
  task automatic fill_buffer(int first_flow, int flows, int min_length);
    int held = 0;
    int next_flow = 0;
    rx_hold = 1'b1;
    while (held < 20) begin
      if (xbar_pending.size() < 4) begin
        send(first_flow + next_flow, random_range(min_length, MAX_PKT_LEN));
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
    rx_hold = 1'b1;
    send(HeldWriteLongFlow, LINK_CREDITS);
    while (expect_outstanding != 0 || link_open) @(posedge clk);

    while (held < 20) begin
      if (xbar_pending.size() < 2) begin
        send(HeldWriteShortFlow, 1);
        send(HeldWriteLongFlow, max_length(3));
      end
      @(posedge clk);
      held = (xbar_valid && !xbar_ready) ? held + 1 : 0;
    end
  endtask

  function automatic bit held_writes_seen();
    return model.heads_behind_held_writes() >= HeldWriteHeads &&
        model.flows_behind_held_writes() >= 2;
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
    rx_credit_delay = 1;
    xbar_gap_percent = 0;
    for (int round = 0; round < HeldWriteRounds && !held_writes_seen(); round++) begin
      for (int i = 0; i < others; i++) send(2 + i, MAX_PKT_LEN);
      wait_drain();
      fill_banks_behind_held_link();
      for (int i = 0; i < BANK_DEPTH; i++) send(2 + i % others, random_range(1, max_length(4)));
      while (!crossbar_idle()) begin
        rx_hold = chance(HeldWriteCreditHold);
        @(posedge clk);
      end
      rx_hold = 1'b0;
      wait_drain();
    end
    $display("MEASURE held_write %0d heads of %0d flows behind held writes",
             model.heads_behind_held_writes(), model.flows_behind_held_writes());
    if (!held_writes_seen())
      tb_error($sformatf("%0d heads of %0d flows arrived behind a held write, %0d wanted",
                         model.heads_behind_held_writes(), model.flows_behind_held_writes(),
                         HeldWriteHeads));
    check_counters();
  endtask

  // at the proof size no write is held, so only lows after a tail for lack of room are seen
  function automatic bit tail_cases_seen();
    for (int kind = 0; kind < ro_ref_pkg::TAIL_CASES; kind++) begin
      if (HeldTailSmall && kind != ro_ref_pkg::TAIL_CASE_SAME) continue;
      if (model.decisive_at_tail_case(kind) < HeldTailDecisive) return 1'b0;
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
    rx_credit_delay = 1;
    xbar_gap_percent = 0;
    for (int round = 0; round < HeldTailRounds; round++) begin
      if (!HeldTailSmall && tail_cases_seen()) break;
      fill_banks_behind_held_link();
      for (int i = 0; i < BANK_DEPTH; i++) begin
        if (chance(10)) send(HeldWriteShortFlow, 1);
        send(2 + i % others, random_range(1, HeldTailLongest));
        if (singles > 0 && chance(60)) begin
          send(2 + others + next_single, random_range(1, HeldTailLongest));
          next_single = (next_single + 1) % singles;
        end
      end
      while (!crossbar_idle()) begin
        rx_hold = chance(HeldTailCreditHold);
        @(posedge clk);
      end
      rx_hold = 1'b0;
      wait_drain();
    end
    $display("MEASURE held_tail heads before/same/after a tail: %0d/%0d/%0d, decisive %0d/%0d/%0d",
             model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
             model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
             model.heads_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER),
             model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
             model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
             model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER));
    $display("MEASURE held_tail %0d heads of %0d flows behind held writes",
             model.heads_behind_held_writes(), model.flows_behind_held_writes());
    if (!tail_cases_seen())
      tb_error($sformatf("decisive arrivals before/same/after a tail: %0d/%0d/%0d, %0d wanted",
                         model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_BEFORE),
                         model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_SAME),
                         model.decisive_at_tail_case(ro_ref_pkg::TAIL_CASE_AFTER),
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
    rx_credit_delay = random_range(1, 8);
    rx_stall_permille = 10;
    rx_stall_max = 300;
    xbar_gap_percent = 5;
    next_flip = tx_new + longint'(random_range(500, 1500));
    fork
      begin
        for (int i = 0; i < packets; i++) begin
          send(random_range(0, flows - 1), random_length());
          if (xbar_pending.size() > 32) wait_pending(16);
        end
        wait_crossbar_idle();
        done = 1'b1;
      end
      begin
        // about one fault per 1,000 reads, placed while the buffer holds enough to be hit
        while (!done) begin
          @(posedge clk);
          if (tx_new >= next_flip && buffered_flits() > FaultFillLevel) begin
            inject_single();
            next_flip = tx_new + longint'(random_range(500, 1500));
          end
        end
      end
    join
    rx_stall_permille = 0;
    wait_drain();
    wait_link_settled();
    count_known[CntEccCorrected] = 1'b0;
    check_counters();
    read_counter(CntEccCorrected, corrected);
    $display("MEASURE ecc_corrected %0d faults %0d reads %0d", corrected, flips_done, tx_new);
    if (corrected == 0 || corrected > 2 * longint'(flips_done))
      tb_error($sformatf("%0d corrected errors for %0d single-bit faults", corrected, flips_done));
    if (corrected > 0) begin
      check_irq_bit(IRQ_ECC_CORRECTED, "ECC_CORRECTED");
      find_log_entry(ERR_ECC_CORRECTED, -1);
    end
  endtask

  // one double-bit fault into a full buffer, repeated while it lands in a free entry
  task automatic ecc_double_hit(int first_flow, int flows, int attempts, string event_name);
    int seen = ecc_ends_seen;
    for (int attempt = 0; attempt < attempts && ecc_ends_seen == seen; attempt++) begin
      fill_buffer(first_flow, flows, MAX_PKT_LEN / 4 + 1);
      ecc_ends_allowed = 1;
      fault_event = event_name;
      inject_double();
      rx_hold = 1'b0;
      while (ecc_ends_seen == seen && !(crossbar_idle() && expect_outstanding == 0 && !link_open))
      @(posedge clk);
      while (ecc_end_next) @(posedge clk);
      ecc_ends_allowed = 0;
      fault_event = "";
    end
    if (ecc_ends_seen == seen)
      tb_error($sformatf("no packet ended by a double-bit fault in %0d tries", attempts));
  endtask

  function automatic bit only_flow_pending(int flow);
    if (xbar_packet != null && xbar_packet.flow != flow) return 1'b0;
    foreach (xbar_pending[i]) if (xbar_pending[i].flow != flow) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_ecc_double(bit hold);
    int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
    int flow;
    longint value;
    reg_write(RegScrubInterval, 0);
    reg_write(RegIrqEnable, word(1 << IRQ_ECC_UNCORRECTABLE));
    if (hold) reg_write(RegCtrl, 1);
    rx_credit_delay = 1;
    rx_ack_interval = 1;

    // a fault on the stored tail keeps the charge and holds nothing, so the hold test tries again
    for (int attempt = 0; attempt < 4; attempt++) begin
      int seen = ecc_ends_seen;
      ecc_double_hit(1, flows, 6, hold ? "" : "ecc_double");
      if (ecc_ends_seen == seen) return;
      flow = ecc_end_flow;
      if (!hold || !ecc_end_on_tail) break;
      wait_drain();
    end
    if (hold && !ecc_end_on_tail) held_flow = flow;

    // a held flow keeps taking arrivals and may pass its cap by a few packets, so the cap is low
    if (held_flow != NoPacket) set_cap(held_flow, BUF_FLITS / 4);

    // full rate behind the stomp, then later packets of the damaged flow
    for (int i = 0; i < 40; i++) begin
      int other = 1 + i % flows;
      if (other != held_flow) send(other, random_range(1, max_length(3)));
    end
    for (int i = 0; i < 3; i++) send(flow, random_range(1, max_length(8)));
    if (held_flow == NoPacket) begin
      if (!hold) wait_recovered();
      wait_drain();
    end else begin
      // every other flow drains while the damaged one waits, its xoff may stop the crossbar
      while (!only_flow_pending(
          flow
      ) || expect_outstanding != expect_queue[flow].size() || link_open)
      @(posedge clk);
      wait_cycles(200);
      if (expect_queue[flow].size() == 0) tb_error("no packet of the quarantined flow was held");
      reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
      held_flow = NoPacket;
      reg_write(RegQuarantineRelease, word(flow));
      reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
      wait_drain();
    end
    read_counter(CntEccUncorrectable, value);
    if (value != longint'(ecc_ends_seen))
      tb_error(
          $sformatf(
          "COUNTER[%0d] is %0d after %0d double-bit ends", CntEccUncorrectable, value, ecc_ends_seen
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
    rx_credit_delay = 1;
    for (int attempt = 0; attempt < 40 && ends_while_arriving == 0; attempt++) begin
      freeze_link(0);
      packet = new_packet(1, MAX_PKT_LEN);
      xbar_pause_serial = packet.serial;
      xbar_pause_index = pause_at;
      queue_packet(packet);
      while (!(xbar_paused() && !xbar_valid)) @(posedge clk);
      wait_cycles(4);
      ecc_ends_allowed = faults;
      for (int i = 0; i < faults; i++) inject_double();
      rx_hold = 1'b0;
      wait_cycles(2 * MAX_PKT_LEN + LINK_CREDITS + 40);
      xbar_pause_serial = -1;
      send(1, random_range(1, max_length(4)));
      send(2, random_range(1, max_length(4)));
      wait_drain();
      ecc_ends_allowed = 0;
      flipped_entries.delete();
    end
    $display("MEASURE ecc_double_arriving %0d ends, %0d while the packet arrived", ecc_ends_seen,
             ends_while_arriving);
    if (ends_while_arriving == 0) tb_error("no double-bit fault hit a packet that was arriving");
    for (int i = 0; i < 4; i++) send(1 + i % 2, random_range(1, max_length(8)));
    wait_drain();
    wait_link_settled();

    // a fault on the flit that ends the packet anyway is counted without showing on the link
    count_known[CntEccUncorrectable] = 1'b0;
    check_counters();
    read_counter(CntEccUncorrectable, value);
    if (value < longint'(ecc_ends_seen) || value > longint'(flips_done))
      tb_error($sformatf(
               "COUNTER[%0d] is %0d for %0d double-bit ends and %0d faults",
               CntEccUncorrectable,
               value,
               ecc_ends_seen,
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
        packet = new_packet(1 + i, length);
        packet.bad_parity_flit = (round == 0) ? i % length : random_range(0, length - 1);
        queue_packet(packet);
        send(1 + i, random_range(1, max_length(6)));
      end
      send(2, 1);
      thaw_link();
      wait_drain();
    end
    check_counters();

    // cut through, the flits behind the poisoned one are still arriving
    for (int round = 0; round < 3; round++) begin
      int length = max_length(24);
      packet = new_packet(1, length);
      packet.bad_parity_flit = random_range(0, length / 4);
      xbar_pause_serial = packet.serial;
      xbar_pause_index = packet.bad_parity_flit + 1;
      queue_packet(packet);
      send(1, random_range(1, max_length(4)));
      send(2, random_range(1, max_length(4)));
      while (!(xbar_paused() && !xbar_valid)) @(posedge clk);
      wait_cycles(20);
      xbar_pause_serial = -1;
      wait_drain();
    end
    check_irq_bit(IRQ_INGRESS, "INGRESS");
    find_log_entry(ERR_PARITY, 1);
    check_counters();
  endtask

  // a flow stores cap - 1 flits behind a held link with its xoff low, one more raises it
  task automatic probe_flow_count(int flow, int cap);
    freeze_link(0);
    send(flow, cap - 1);
    wait_crossbar_idle();
    wait_cycles(8);
    if (xbar_xoff[flow])
      tb_error($sformatf("xoff[%0d] high with %0d flits, cap %0d", flow, cap - 1, cap));
    send(flow, 1);
    wait_crossbar_idle();
    wait_cycles(8);
    if (!xbar_xoff[flow])
      tb_error($sformatf("xoff[%0d] low with %0d flits, cap %0d", flow, cap, cap));
    rx_hold = 1'b0;
    wait_drain();
  endtask

  task automatic stall_source(int flow, int length, int cut, int resume_delay);
    tb_packet packet = new_packet(flow, length);
    int seen = stall_cuts_seen;
    longint start;
    xbar_pause_serial  = packet.serial;
    xbar_pause_index   = cut;
    stall_cuts_allowed = 1;
    queue_packet(packet);
    send(flow, random_range(1, max_length(4)));
    start = cycle;
    while (stall_cuts_seen == seen && cycle < start + 20 * StallLimitTest + 2000) @(posedge clk);
    if (stall_cuts_seen == seen) tb_error("no watchdog stomp after the source stopped");
    else
      $display(
          "MEASURE stall_timeout %0d cycles after the last flit, limit %0d",
          stall_cut_delay,
          StallLimitTest
      );
    if (stall_cuts_seen != seen && (stall_cut_delay < StallEarliest ||
                                    stall_cut_delay > StallLatest))
      tb_error($sformatf(
               "watchdog stomp %0d cycles after the last flit, limit %0d",
               stall_cut_delay,
               StallLimitTest
               ));
    stall_cuts_allowed = 0;
    wait_cycles(resume_delay);
    xbar_pause_serial = -1;
  endtask

  task automatic test_stall_timeout();
    int cap = max_length(8);
    longint sent;
    reg_write(RegStallLimit, StallLimitTest);
    reg_write(RegIrqEnable, word(1 << IRQ_STALL));
    set_cap(1, cap);
    // the cut packet's count is checked by the probe below
    xoff_check = 1'b0;
    for (int round = 0; round < 4; round++) begin
      int length = max_length(24);
      send(2, random_range(1, max_length(6)));
      stall_source(1, length, random_range(1, length - 1), random_range(0, 30));
      send(3, random_range(1, max_length(6)));
      wait_drain();
      probe_flow_count(1, cap);
    end
    check_irq_bit(IRQ_STALL, "STALL");
    find_log_entry(ERR_STALL, 1);

    // a link without credits holds the packet and never fires the watchdog
    set_cap(1, BUF_FLITS);
    rx_hold = 1'b1;
    send(0, 2);
    send(0, MAX_PKT_LEN);
    wait_crossbar_idle();
    wait_cycles(20);
    sent = link_flits;
    wait_cycles(20 * StallLimitTest);
    if (link_flits != sent) tb_error("flits left the port without credits");
    rx_hold = 1'b0;
    wait_drain();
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
    for (int i = 0; i < 4; i++) send(1 + i % 3, random_range(1, max_length(4)));
    wait_drain();
    target = tx_new + 6;
    for (int copy = 1; copy <= limit + 4; copy++) corrupt(target, copy, "");
    // one NAK replay and limit - 1 timer replays start, the refused expiry still counts
    expected_count[CntReplay] += longint'(limit);
    expected_count[CntReplayTimeout] += longint'(limit);
    for (int i = 0; i < 24; i++) send(1 + i % 3, random_range(1, max_length(4)));
    wait_corrupt_hits(1);

    // silent once the copies run out, however long the traffic waits
    last_flit = cycle;
    while (cycle < last_flit + longint'(4 * timeout)) begin
      @(posedge clk);
      if (link_valid) last_flit = cycle;
    end
    if (target >= tx_copy_base && target < tx_copy_base + longint'(tx_copy.size())) begin
      int copies = tx_copies_seen[target-tx_copy_base];
      $display("MEASURE nak_limit copies %0d limit %0d", copies, limit);
      if (copies != limit + 1)
        tb_error($sformatf("flit sent %0d times before the link ended, NAK_LIMIT %0d", copies, limit
                 ));
    end
    if (expect_outstanding == 0) tb_error("every packet was delivered through a broken link");
    reg_read(RegStatus, value);
    if (!value[1]) tb_error($sformatf("STATUS %08h without FATAL_LINK", value));
    check_irq_bit(IRQ_FATAL, "FATAL");
    find_log_entry(ERR_NAK_LIMIT, -1);
    check_counters();

    // a reset brings the link back, what the crossbar still holds is dropped
    xbar_pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
    reset_port(2);
    wait_port_ready();
    reg_check(RegStatus, 0, "STATUS");
    for (int i = 0; i < 12; i++) send(1 + i % 3, random_range(1, max_length(6)));
    wait_drain();
    wait_link_settled();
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
    if (at_hold == at_fill) tb_error("the scrub corrected nothing while the packets were held");
    if (at_hold - at_fill > longint'(faults))
      tb_error($sformatf("%0d corrections for %0d faults", at_hold - at_fill, faults));
    check_irq_bit(IRQ_ECC_CORRECTED, "ECC_CORRECTED");
    rx_hold = 1'b0;
    wait_drain();
    wait_link_settled();
    read_counter(CntEccCorrected, at_end);
    $display("MEASURE scrub corrected %0d more while the held packets left", at_end - at_hold);
    // the write-backs went through while the link was held, so the reads find nothing
    if (at_end != at_hold)
      tb_error($sformatf("%0d errors left for the reads after the scrub", at_end - at_hold));
    count_known[CntEccCorrected] = 1'b0;
    check_counters();
  endtask

  // each event under a load that keeps the link at full rate
  task automatic test_recovery();
    int cut_length = max_length(16);
    reg_write(RegScrubInterval, 0);
    reg_write(RegStallLimit, StallLimitTest);
    replay_counts_exact = 1'b1;
    start_load();

    rx_corrupt_hits = 0;
    corrupt(tx_new + 8, 1, "nak");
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
    fault_event = "stall_timeout";
    stall_source(1, cut_length, cut_length / 4, 0);
    fault_event = "";
    wait_recovered();
    stop_load();
    check_counters();
  endtask

  // per-flow caps, byte strobes and scrub reports

  // xbar_xoff[flow] in cycles w+1 and w+2 of a cap write that completed in w
  task automatic check_cap_edge(int flow, bit old_value, bit new_value);
    @(negedge clk);
    if (xbar_xoff[flow] !== old_value)
      tb_error($sformatf("xoff[%0d] %0b in the cycle after the cap write, expected %0b", flow,
                         xbar_xoff[flow], old_value));
    @(negedge clk);
    if (xbar_xoff[flow] !== new_value)
      tb_error($sformatf("xoff[%0d] %0b two cycles after the cap write, expected %0b", flow,
                         xbar_xoff[flow], new_value));
  endtask

  function automatic longint held_flits(int flow);
    return stored_now[flow] - sent_now[flow];
  endfunction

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
    xbar_obey_xoff = 1'b1;
    rx_credit_delay = 1;
    for (int round = 0; round < 3; round++) begin
      longint transfers = xbar_transfers;
      int idle = 0;
      rx_hold = 1'b1;
      while (idle < 64) begin
        foreach (flows[i])
          if (xbar_flow_pending[flows[i]] < 4) send(flows[i], random_range(1, max_length(32)));
        @(posedge clk);
        foreach (flows[i]) begin
          if (held_flits(flows[i]) > most[i]) most[i] = held_flits(flows[i]);
          if (xbar_xoff[flows[i]]) seen_high[i] = 1'b1;
        end
        idle = (xbar_transfers == transfers) ? idle + 1 : 0;
        transfers = xbar_transfers;
      end
      foreach (flows[i]) begin
        $display("MEASURE cap_pair round %0d flow %0d cap %0d holds %0d", round, flows[i], caps[i],
                 held_flits(flows[i]));
        if (xbar_xoff[flows[i]] !== (held_flits(flows[i]) >= longint'(caps[i])))
          tb_error($sformatf("xoff[%0d] %0b with %0d flits held, cap %0d", flows[i],
                             xbar_xoff[flows[i]], held_flits(flows[i]), caps[i]));
      end
      if (!others_xoff_low(flows[0], flows[1])) tb_error("xoff high for a flow that holds nothing");

      // the load goes on while the link drains
      rx_hold = 1'b0;
      for (int k = 0; k < 40 * MAX_PKT_LEN; k++) begin
        foreach (flows[i])
          if (xbar_flow_pending[flows[i]] < 4) send(flows[i], random_range(1, max_length(32)));
        @(posedge clk);
        foreach (flows[i]) if (held_flits(flows[i]) > most[i]) most[i] = held_flits(flows[i]);
      end
    end
    wait_crossbar_idle();
    wait_drain();
    foreach (flows[i]) begin
      $display("MEASURE cap_pair flow %0d cap %0d most held %0d", flows[i], caps[i], most[i]);
      if (!seen_high[i]) tb_error($sformatf("xoff[%0d] never rose, cap %0d", flows[i], caps[i]));
      if (most[i] > longint'(caps[i]) + bound)
        tb_error($sformatf("flow %0d held %0d flits, cap %0d", flows[i], most[i], caps[i]));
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
    xbar_gap_percent = random_range(0, 20);
    rx_credit_delay = random_range(1, 20);
    rx_stall_permille = random_range(0, 8);
    writer_stop = 1'b0;
    fork
      begin
        for (int i = 0; i < packets; i++) begin
          if (i % 40 == 0) xbar_obey_xoff = chance(70);
          send(first + random_range(0, flows - 1), random_length());
          if (xbar_pending.size() > 32) wait_pending(16);
        end
        writer_stop = 1'b1;
      end
      cap_writer(first, flows);
    join
    xbar_obey_xoff = 1'b1;
    set_caps(first, flows, BUF_FLITS);
    wait_crossbar_idle();
    rx_stall_permille = 0;
    wait_drain();
    wait_link_settled();
    $display("MEASURE cap_random heads discarded for xoff: %0d", expected_count[CntDiscardXoff]);
    check_counters();
  endtask

  // a cap lowered below the count with stored packets and an open one, none of them lost
  task automatic test_cap_lower();
    int flow = 1;
    int length = max_length(16);
    int low_cap = max_length(8) / 2;
    tb_packet packet;
    freeze_link(0);
    for (int i = 0; i < 2; i++) send(flow, length);
    packet = new_packet(flow, length);
    xbar_pause_serial = packet.serial;
    xbar_pause_index = length / 2;
    queue_packet(packet);
    while (!(xbar_paused() && !xbar_valid)) @(posedge clk);
    wait_cycles(8);
    if (xbar_xoff[flow]) tb_error($sformatf("xoff[%0d] high before the cap was lowered", flow));
    set_cap(flow, low_cap);
    check_cap_edge(flow, 1'b0, held_flits(flow) >= longint'(low_cap));

    // the open packet ends, the next one waits for the count to fall
    xbar_pause_serial = -1;
    send(flow, length);
    send(2 % NUM_FLOWS, length);
    wait_cycles(40);
    if (!xbar_xoff[flow]) tb_error($sformatf("xoff[%0d] fell while the link was held", flow));
    if (xbar_flow_pending[flow] == 0)
      tb_error($sformatf("a head of flow %0d went against its xoff", flow));
    rx_hold = 1'b0;
    wait_crossbar_idle();
    wait_drain();
    if (expected_count[CntDiscardXoff] != 0) tb_error("a packet was discarded for the lowered cap");
    set_cap(flow, BUF_FLITS);
    check_counters();
  endtask

  // a cap raised while xoff is high, after a head sent against it was discarded
  task automatic test_cap_raise();
    int flow = 1;
    int cap = max_length(8) / 2;
    set_cap(flow, cap);
    freeze_link(0);
    send(flow, max_length(8));
    wait_crossbar_idle();
    wait_cycles(8);
    if (!xbar_xoff[flow])
      tb_error($sformatf("xoff[%0d] low with %0d flits, cap %0d", flow, held_flits(flow), cap));
    xbar_obey_xoff = 1'b0;
    send(flow, 2);
    wait_crossbar_idle();
    xbar_obey_xoff = 1'b1;
    if (expected_count[CntDiscardXoff] != 1) tb_error("the head sent against xoff was kept");
    send(flow, max_length(4));
    wait_cycles(20);
    if (xbar_flow_pending[flow] == 0)
      tb_error($sformatf("a head of flow %0d went against its xoff", flow));
    set_cap(flow, BUF_FLITS);
    check_cap_edge(flow, 1'b1, 1'b0);
    wait_crossbar_idle();
    rx_hold = 1'b0;
    wait_drain();
    check_counters();
  endtask

  // a cap of 0 written by the first access that can complete after reset
  task automatic test_cap_after_reset();
    int flow = 3 % NUM_FLOWS;
    logic [31:0] value;
    bit slverr;
    send(1, 2);
    wait_drain();
    #(EdgeSkew) rst_n = 1'b0;
    wait_cycles(3);
    #(EdgeSkew) rst_n = 1'b1;
    @(posedge clk);
    apb_access(1'b1, cap_addr(flow), 0, value, slverr);
    if (since_reset != ResetQuietCycles + 1)
      tb_error($sformatf("the first access completed %0d cycles after reset", since_reset));
    if (slverr) tb_error("the first cap write after reset got pslverr");
    else note_cap_write(flow, 0);
    check_cap_edge(flow, 1'b0, 1'b1);
    if (!others_xoff_low(flow, flow)) tb_error("a cap of one flow raised another xoff");
    reg_check(cap_addr(flow), 0, "CAP");

    // heads sent against it are discarded until the cap is raised
    xbar_obey_xoff = 1'b0;
    send(flow, 2);
    wait_crossbar_idle();
    xbar_obey_xoff = 1'b1;
    if (expected_count[CntDiscardXoff] != 1) tb_error("the head sent against xoff was kept");
    set_cap(flow, BUF_FLITS);
    check_cap_edge(flow, 1'b1, 1'b0);
    send(flow, 2);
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
    send(flow, cap - 1);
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
    if (xbar_xoff !== '0) tb_error("xoff high after refused cap writes");
    rx_hold = 1'b0;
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
    send(flow, 2);
    wait_crossbar_idle();
    wait_cycles(8);
    strobe_write(cap_addr(flow), 0, 4'b0011);
    check_cap_edge(flow, 1'b0, 1'b0);
    strobe_write(cap_addr(flow), 0, 4'b1110);
    check_cap_edge(flow, 1'b0, 1'b0);
    reg_check(cap_addr(flow), BUF_FLITS, "CAP");
    rx_hold = 1'b0;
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
      tb_packet packet = new_packet(1, 1);
      packet.has_head = 1'b0;
      queue_packet(packet);
      send(2, 1);
    end
    wait_drain();
    wait_cycles(2);
    strobe_write(RegIrqStatus, 32'hFF, 4'b0001);
    strobe_write(RegIrqStatus, 32'hFF, 4'b1110);
    reg_read(RegIrqStatus, value);
    if (!value[IRQ_INGRESS]) tb_error("IRQ_STATUS.INGRESS cleared by a refused write");
    if (irq !== 1'b1) tb_error("irq low after a refused IRQ_STATUS write");
    strobe_write(RegErrlogPop, 0, 4'b0111);
    reg_read(RegStatus, status);
    if (status[12:8] != 5'd1)
      tb_error($sformatf("error log holds %0d entries after a refused pop", status[12:8]));
    check_log_entry(ERR_HEADLESS, -1);
    reg_write(RegIrqStatus, 32'hFF);
    reg_check(RegIrqStatus, 0, "IRQ_STATUS");

    // the overflow flag stays
    for (int i = 0; i < ERRLOG_DEPTH + 1; i++) begin
      tb_packet packet = new_packet(0, 1);
      packet.has_head = 1'b0;
      queue_packet(packet);
      send(1 + i % 3, 1);
    end
    wait_drain();
    strobe_write(RegErrlogCtrl, 1, 4'b1101);
    reg_read(RegStatus, status);
    if (!status[16]) tb_error("error log overflow cleared by a refused ERRLOG_CTRL write");
    reg_write(RegErrlogCtrl, 1);
    for (int i = 0; i < ERRLOG_DEPTH; i++) reg_write(RegErrlogPop, 0);
    reg_write(RegIrqStatus, 32'hFF);

    // counters keep counting
    for (int i = 0; i < 4; i++) send(1 + i % 3, random_range(1, max_length(6)));
    wait_drain();
    strobe_write(counter_addr(CntFlitIn), 0, 4'b1110);
    strobe_write(counter_addr(CntPktSent), 0, 4'b0000);
    check_counters();
  endtask

  // a held flow stays held through a release written with a byte strobe low
  task automatic test_strobe_release();
    int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
    int flow = NoPacket;
    model.set_fault_injection(1'b1);
    reg_write(RegScrubInterval, 0);
    reg_write(RegCtrl, 1);
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    // a fault on the stored tail or on the flit before it holds nothing, so it is tried again
    for (int attempt = 0; attempt < 10 && flow == NoPacket; attempt++) begin
      int seen = ecc_ends_seen;
      ecc_double_hit(1, flows, 6, "");
      if (ecc_ends_seen == seen) return;
      if (!ecc_end_on_tail) flow = ecc_end_flow;
      else wait_drain();
    end
    if (flow == NoPacket) begin
      tb_error("no flow was held to try the release on");
      return;
    end
    held_flow = flow;
    set_cap(flow, BUF_FLITS / 4);
    for (int i = 0; i < 2; i++) send(flow, random_range(1, max_length(8)));
    while (!only_flow_pending(flow) || expect_outstanding != expect_queue[flow].size() || link_open)
      @(posedge clk);
    wait_cycles(200);
    reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
    strobe_write(RegQuarantineRelease, word(flow), 4'b0001);
    strobe_write(RegQuarantineRelease, word(flow), 4'b0111);
    wait_cycles(100);
    reg_check(RegQuarantineFlow, word(flow) | 32'h8000_0000, "QUARANTINE_FLOW");
    if (expect_queue[flow].size() == 0) tb_error("the held flow was sent after a refused release");
    held_flow = NoPacket;
    reg_write(RegQuarantineRelease, word(flow));
    reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
    wait_drain();
    wait_link_settled();
    set_cap(flow, BUF_FLITS);
    check_counters();
  endtask

  // a double-bit fault off the stored tail holds the damaged flow, one on the tail holds nothing
  task automatic hold_one_flow(output int flow);
    int flows = (NUM_FLOWS < 8) ? NUM_FLOWS - 1 : 8;
    flow = NoPacket;
    for (int attempt = 0; attempt < 10 && flow == NoPacket; attempt++) begin
      int seen = ecc_ends_seen;
      ecc_double_hit(1, flows, 6, "");
      if (ecc_ends_seen == seen) return;
      if (!ecc_end_on_tail) flow = ecc_end_flow;
      else wait_drain();
    end
  endtask

  // Every flit sent has been acknowledged and only the held flow's packets are left. Its later
  // packets can wait at the crossbar behind its xoff while it is held.
  task automatic wait_held_only(int flow);
    longint start = cycle;
    int idle = 0;
    while (idle < 16 && cycle < start + RecoveryWait) begin
      @(posedge clk);
      if (only_flow_pending(flow) && xbar_packet == null && !xbar_valid &&
          expect_outstanding == expect_queue[flow].size() && !link_open && !link_valid &&
          rx_acked >= tx_new)
        idle++;
      else idle = 0;
    end
    if (idle < 16)
      tb_error($sformatf("port not quiet behind held flow %0d, %0d of %0d packets stored for it",
                         flow, expect_queue[flow].size(), expect_outstanding));
    if (expect_queue[flow].size() == 0)
      tb_error($sformatf("no packet of held flow %0d stored", flow));
  endtask

  function automatic string link_order();
    string text = "";
    foreach (order_flow[i]) text = {text, $sformatf(" %0d", order_flow[i])};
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
      tb_error("no flow was held to release");
      return;
    end
    held_flow = held;
    set_cap(held, BUF_FLITS / 4);
    for (int i = 0; i < 2; i++) send(held, random_range(1, max_length(4)));
    wait_held_only(held);
    reg_check(RegQuarantineFlow, word(held) | 32'h8000_0000, "QUARANTINE_FLOW");

    // timing of the packets alone
    order_flow.delete();
    order_length.delete();
    order_cycle.delete();
    start = cycle;
    repeat (burst) send(0, 1);
    while (order_flow.size() < burst && cycle < start + RecoveryWait) @(posedge clk);
    if (order_flow.size() < burst) begin
      tb_error($sformatf("%0d of %0d packets of flow 0 sent", order_flow.size(), burst));
      return;
    end
    lag = requeue ? order_cycle[0] - 3 - start : xbar_head_transfer_cycle + 2 - start;
    wait_held_only(held);

    // the same packets with the release, applied in the second cycle after pready
    order_flow.delete();
    order_length.delete();
    order_cycle.delete();
    earlier = requeue ? model.releases_with_requeue() : model.releases_with_activation();
    start = cycle + 8;
    aim = start + lag - 2 + longint'(offset);
    held_flow = NoPacket;
    fork
      begin
        wait_until(start);
        repeat (burst) send(0, 1);
      end
      write_at(aim, RegQuarantineRelease, word(held));
    join
    wait_drain();
    met = (requeue ? model.releases_with_requeue() : model.releases_with_activation()) > earlier;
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
    model.set_fault_injection(1'b1);
    reg_write(RegScrubInterval, 0);
    reg_write(RegCtrl, 1);
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    for (int f = 0; f <= flows; f++) set_quantum(f, QUANTUM_MAX);

    for (int kind = 1; kind >= 0; kind--) begin
      bit met = 1'b0;
      for (int attempt = 0; attempt < offsets.size() && !met && errors == 0; attempt++)
        release_meet(kind[0], offsets[attempt], met);
    end
    $display("MEASURE release_meets_requeue %0d releases with a requeue, %0d with an activation",
             model.releases_with_requeue(), model.releases_with_activation());
    if (model.releases_with_requeue() == 0)
      tb_error("no release met a requeue into the current list");
    if (model.releases_with_activation() == 0)
      tb_error("no release met an activation into the current list");
    reg_write(RegCtrl, 0);
    check_counters();
  endtask

  function automatic void damage_entry(int entry);
    int word_index = random_range(0, NUM_WORDS - 1);
    int first = random_range(0, CodeBits - 1);
    int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
    $display("%0d double-bit fault in entry %0d", cycle, entry);
    flip_ram_bit(entry, code_bit(word_index, first));
    flip_ram_bit(entry, code_bit(word_index, second));
    flips_done++;
    model.note_double_fault();
  endfunction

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
    model.set_fault_injection(1'b1);
    reg_write(RegScrubInterval, 0);
    reg_write(RegIrqEnable, word(1 << IRQ_ECC_UNCORRECTABLE));
    rx_credit_delay = 1;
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
        tb_error($sformatf("%0d scrub reports for one damaged entry in one pass", value - base));
      if (value != base) break;
    end
    if (entry == NoPacket) begin
      tb_error("the scrub reported none of the damaged entries");
      return;
    end
    expected_count[CntEccUncorrectable]++;

    // the address is in the information field, with either bank order
    reg_read(RegErrlogEntry, raw);
    address = int'(raw[31:16]);
    if (err_type_e'(raw[3:0]) != ERR_ECC_UNCORRECTABLE || raw[4+:FLOW_W] != '0)
      tb_error($sformatf("scrub log entry %08h, expected type %0d with flow 0", raw,
                         ERR_ECC_UNCORRECTABLE));
    if (address != entry &&
        address != (entry % BANK_DEPTH) * NUM_BANKS + entry / BANK_DEPTH)
      tb_error($sformatf("scrub log entry for address %0d, entry %0d was damaged", address, entry));
    reg_write(RegErrlogPop, 0);
    reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
    check_irq_bit(IRQ_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE");

    // two more passes add nothing
    wait_cycles(2 * pass + margin);
    read_counter(CntEccUncorrectable, value);
    $display("MEASURE scrub_double %0d reports over three passes", value - base);
    if (value != base + 1)
      tb_error($sformatf("%0d scrub reports over three passes of one damaged word", value - base));
    reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");

    // the read reports it again with its flow and ends the packet
    seen = ecc_ends_seen;
    ecc_ends_allowed = 1;
    rx_hold = 1'b0;
    while (ecc_ends_seen == seen && !(crossbar_idle() && expect_outstanding == 0 && !link_open))
      @(posedge clk);
    while (ecc_end_next) @(posedge clk);
    ecc_ends_allowed = 0;
    if (ecc_ends_seen == seen) tb_error("the damaged flit ended no packet when it was read");
    else find_log_entry(ERR_ECC_UNCORRECTABLE, ecc_end_flow);
    wait_drain();
    wait_link_settled();
    check_counters();
  endtask

  // acknowledges placed by a test in a chosen cycle, in place of the receiver's own
  typedef struct {
    longint cycle;
    bit nak;
    seq_t seq;
    longint index;
    bit taken;
    bit damaged;
  } placed_ack_t;

  localparam int CntFlowtabParity = 14;
  // the access phase of an APB write started after a rising edge completes 3 cycles later
  localparam longint ApbDoneLag = 3;
  localparam longint MeetSettle = 24;

  placed_ack_t placed_acks[$];
  longint apb_done_cycle;

  // runs after the receiver step of the same falling edge
  always @(negedge clk) begin
    if (started) begin
      #(EdgeSkew);
      if (psel && penable && pready) apb_done_cycle = cycle;
      while (placed_acks.size() > 0 && placed_acks[0].cycle <= cycle) begin
        tb_error($sformatf("acknowledge placed for cycle %0d was not driven", placed_acks[0].cycle));
        void'(placed_acks.pop_front());
      end
      if (placed_acks.size() > 0 && placed_acks[0].cycle == cycle + 1) drive_placed_ack();
    end
  end

  function automatic void drive_placed_ack();
    placed_ack_t placed = placed_acks.pop_front();
    rx_next_ack_valid = 1'b1;
    rx_next_ack.nak = placed.nak;
    rx_next_ack.seq = placed.seq;
    rx_next_ack.check = ack_check(placed.nak, placed.seq);
    rx_next_ack_nak = placed.nak;
    rx_next_ack_index = placed.index;
    rx_next_ack_good = placed.taken && !placed.damaged;
    if (placed.damaged) begin
      rx_next_ack.check ^= ACK_CHECK_W'(1);
      expected_count[CntAckDamaged]++;
    end else if (placed.nak) begin
      expected_count[CntNak]++;
    end
  endfunction

  // an ACK (nak 0) or NAK of the flit with the given index, accepted by the port
  function automatic void place_ack(longint at, bit nak, longint index);
    placed_ack_t placed;
    placed.cycle = at;
    placed.nak = nak;
    placed.seq = seq_t'(index);
    placed.index = index;
    placed.taken = 1'b1;
    placed.damaged = 1'b0;
    placed_acks.push_back(placed);
  endfunction

  // a NAK of a number outside o .. n, counted and logged but ignored, or a damaged acknowledge
  function automatic void place_stray_ack(longint at, seq_t seq, bit damaged);
    placed_ack_t placed;
    placed.cycle = at;
    placed.nak = 1'b1;
    placed.seq = seq;
    placed.index = 0;
    placed.taken = 1'b0;
    placed.damaged = damaged;
    placed_acks.push_back(placed);
  endfunction

  function automatic seq_t stray_seq();
    return seq_t'(tx_new + 1 + longint'($urandom_range(REPLAY_DEPTH - 1, 0)));
  endfunction

  task automatic wait_until(longint at);
    while (cycle < at) @(posedge clk);
  endtask

  task automatic wait_flits_sent(longint count);
    longint start = cycle;
    while (tx_new < count && cycle < start + RecoveryWait) @(posedge clk);
    if (tx_new < count) tb_error($sformatf("%0d of %0d flits sent", tx_new, count));
  endtask

  // a register write whose access completes in the cycle the caller gave
  task automatic write_at(longint at, logic [15:0] address, logic [31:0] value);
    wait_until(at - ApbDoneLag);
    reg_write(address, value);
    if (apb_done_cycle != at)
      tb_error($sformatf("write to %04h completed in cycle %0d, planned for %0d", address,
                         apb_done_cycle, at));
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
    replay_counts_exact = 1'b1;
    rx_ack_repeat = 1'b0;
    foreach (offsets[i]) begin
      rx_ack_block = 1'b1;
      first = tx_new;
      send(1 + i, length);
      wait_flits_sent(first + longint'(length));
      wait_cycles(4);

      // every flit but the last acknowledged, which restarts the timer
      base = cycle + 2;
      place_ack(base, 1'b0, tx_new - 2);
      read_counter(CntReplayTimeout, timeouts_before);
      place_ack(base + longint'(timeout) + 1 + longint'(offsets[i]), 1'b0, tx_new - 1);
      wait_until(base + longint'(timeout) + MeetSettle);
      if (rx_last_ack_taken != base + longint'(timeout) + 1 + longint'(offsets[i]))
        tb_error($sformatf("last ACK taken in cycle %0d", rx_last_ack_taken));
      wait_drain();
      read_counter(CntReplayTimeout, value);
      $display("MEASURE ack_timer offset %0d timer replays %0d", offsets[i], value - timeouts_before);
      if (value - timeouts_before != longint'(offsets[i] > 0))
        tb_error($sformatf("ACK %0d cycles after the expiry: %0d timer replays, expected %0d",
                           offsets[i], value - timeouts_before, offsets[i] > 0));
      if (offsets[i] > 0) begin
        expect_replay(1'b1);
        find_log_entry(ERR_REPLAY_TIMEOUT, -1);
      end
      rx_ack_block = 1'b0;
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
    replay_counts_exact = 1'b1;
    rx_ack_repeat = 1'b0;
    // the timer would start a replay of its own while every ACK is held
    reg_write(RegReplayTimeout, 0);
    for (int round = 0; round < 2; round++) begin
      rx_ack_block = 1'b1;
      rx_hold = 1'b1;
      first = tx_new;
      burst = longint'(LINK_CREDITS);
      for (int k = 0; k < LINK_CREDITS / length; k++) send(1 + k % 3, length);
      wait_flits_sent(first + burst);
      wait_cycles(8);

      // replay from o with no credit left
      place_ack(cycle + 2, 1'b1, first + longint'(round));
      expected_count[CntReplay]++;
      wait_cycles(12);
      replayed_before = tx_replayed;
      place_ack(cycle + 2, 1'b1, tx_new);
      wait_cycles(12);
      if (rx_acked != tx_new) tb_error($sformatf("%0d flits left unacknowledged", tx_new - rx_acked));

      rx_hold = 1'b0;
      rx_ack_block = 1'b0;
      for (int k = 0; k < 4; k++) send(1 + k % 3, random_range(1, length));
      wait_crossbar_idle();
      wait_drain();
      wait_link_settled();
      $display("MEASURE nak_next_replay %0d replayed flits after the NAK of n",
               tx_replayed - replayed_before);
      if (tx_replayed - replayed_before > 2)
        tb_error($sformatf("%0d flits replayed after the NAK of n", tx_replayed - replayed_before));
    end
    find_log_entry(ERR_NAK, -1);
    reg_write(RegReplayTimeout, REPLAY_TIMEOUT_RESET);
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
      place_stray_ack(cycle + 2, stray_seq(), 1'b0);
      wait_cycles(MeetSettle);
      reg_read(RegIrqStatus, value);
      if (!value[IRQ_LINK]) tb_error("IRQ_STATUS.LINK not set by a NAK");

      done = cycle + MeetSettle;
      place_stray_ack(done + longint'(offsets[i]), stray_seq(), 1'b0);
      write_at(done, RegIrqStatus, word(1 << IRQ_LINK));
      wait_cycles(MeetSettle);
      reg_read(RegIrqStatus, value);
      $display("MEASURE irq_clear offset %0d link bit %0d", offsets[i], value[IRQ_LINK]);
      if (offsets[i] >= 0 && !value[IRQ_LINK])
        tb_error($sformatf("IRQ_STATUS.LINK cleared by a write %0d cycles before a NAK", offsets[i]));
      if (offsets[i] <= -16 && value[IRQ_LINK])
        tb_error($sformatf("IRQ_STATUS.LINK kept by a write %0d cycles after a NAK", -offsets[i]));
      if (value[IRQ_LINK] !== irq) tb_error("irq does not follow IRQ_STATUS.LINK");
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
      place_stray_ack(cycle + 2, stray_seq(), 1'b1);
      wait_cycles(MeetSettle);

      done = cycle + MeetSettle;
      seq = stray_seq();
      place_stray_ack(done + longint'(offsets[i]), seq, 1'b0);
      write_at(done, RegErrlogPop, $urandom);
      wait_cycles(MeetSettle);
      reg_read(RegStatus, value);
      if (value[12:8] != 5'd1 || value[16])
        tb_error($sformatf("STATUS %08h after a pop near a NAK, expected one entry", value));
      reg_read(RegErrlogEntry, value);
      if (err_type_e'(value[3:0]) != ERR_NAK || value[31:16] != 16'(seq))
        tb_error($sformatf("error log entry %08h after a pop %0d cycles before a NAK of %0d", value,
                           offsets[i], seq));
      reg_write(RegErrlogPop, 0);
      reg_check(RegErrlogEntry, 0, "ERRLOG_ENTRY");
    end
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
      send(flow, length);
      wait_crossbar_idle();
      wait_drain();
      model.note_credit_fault(flow);
      dut.u_flowtab.u_credit_ram.flip_bit(flow, round);
      dut.u_flowtab.u_ec_ram.flip_bit(flow, RC_W + 1 + round);
      dut.u_alist.damage_words(flow, 1'b1, 1'b0);
      expected_count[CntFlowtabParity]++;

      // both flows backlogged behind a packet that holds the link, in 1-flit packets
      freeze_link(blocker_flow);
      for (int k = 0; k < quantum + 2; k++) begin
        send(flow, 1);
        send(other_flow, 1);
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

  // the buffer entry that takes a watched flit, seen on the bank RAM ports before the write edge
  data_t watch_data;
  bit watch_armed;
  int watch_entry;

  function automatic void watch_bank(int bank, logic enable, logic write, int index, data_t data);
    if (!watch_armed || !enable || !write || data !== watch_data) return;
    watch_entry = bank * BANK_DEPTH + index;
    watch_armed = 1'b0;
  endfunction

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

  localparam int FarBlocker = 0;
  localparam int FarA = 1;
  localparam int FarB = 2;
  localparam int FarAdvance = 3;
  localparam int FarAttempts = 3;
  // the damaged flit, unless a later one is needed to make the charge reach the other list
  localparam int FarFaultFlit = (MAX_PKT_LEN * 25 / 32 < MAX_PKT_LEN - 2) ?
      MAX_PKT_LEN * 25 / 32 : MAX_PKT_LEN - 2;

  function automatic int charge_rounds(int credit, int flits, int quantum);
    return (credit - flits <= 0) ? 1 + (flits - credit) / quantum : 0;
  endfunction

  function automatic string flows_since(int first);
    string text = "";
    for (int i = first; i < order_flow.size(); i++)
      text = {text, $sformatf("%s%0d/%0d", i == first ? "" : " ", order_flow[i], order_length[i])};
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
    int ends_before = ecc_ends_seen;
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
      tb_error($sformatf("%0d flits from credit %0d do not reach list RC+%0d", length_b, credit_b,
                         distance));

    // a clean start, and RC moved on by a random number of rounds
    reset_port(2);
    xbar_pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
    wait_port_ready();
    reg_write(RegScrubInterval, 0);
    set_quantum(FarA, quantum);
    set_quantum(FarB, quantum);
    set_quantum(FarAdvance, quantum);
    if (chance(50)) begin
      send(FarAdvance, random_range(quantum, MAX_PKT_LEN));
      send(FarAdvance, 1);
      wait_drain();
    end

    // credit 1 without a fresh quantum at the next activation
    if (credit_b == 1) send(FarB, quantum - 1);
    if (credit_a == 1) send(FarA, quantum - 1);
    wait_drain();

    first_order = order_flow.size();
    freeze_link(FarBlocker);
    packet_a = new_packet(FarA, MAX_PKT_LEN);
    send(FarB, length_b);
    queue_packet(packet_a);
    send(FarB, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
    send(FarA, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
    if (!phi_fault) begin
      watch_data  = packet_a.data[fault_flit-1];
      watch_entry = -1;
      watch_armed = 1'b1;
    end
    wait_crossbar_idle();
    wait_cycles(8);

    if (phi_fault) begin
      dut.u_flowtab.u_phi_ram.flip_bit(FarA, 0);
      dut.u_flowtab.u_phi_release_ram.flip_bit(FarA, 0);
      dut.u_alist.damage_words(FarA, 1'b0, 1'b1);
      dut.u_ebrr.damage_service(FarA);
      model.note_phi_fault(FarA);
      expected_count[CntFlowtabParity]++;
    end else if (watch_entry < 0) begin
      tb_error($sformatf("flit %0d of flow %0d never reached the buffer RAM", fault_flit, FarA));
      watch_armed = 1'b0;
    end else begin
      int word_index = random_range(0, NUM_WORDS - 1);
      int first = random_range(0, CodeBits - 1);
      int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
      flip_ram_bit(watch_entry, code_bit(word_index, first));
      flip_ram_bit(watch_entry, code_bit(word_index, second));
      flips_done++;
      model.note_double_fault();
      ecc_ends_allowed = 1;
    end
    $display("%0d far list RC+%0d, %s: B sends %0d from C %0d, A sends %0d from C %0d%s", cycle,
             distance, phi_fault ? "damaged phi" : "double-bit error", length_b, credit_b,
             MAX_PKT_LEN, credit_a,
             phi_fault ? "" : $sformatf(", flit %0d damaged", fault_flit));

    thaw_link();
    wait_drain();
    while (ecc_end_next) @(posedge clk);
    ecc_ends_allowed = 0;
    wait_link_settled();
    $display("MEASURE far_list RC+%0d packets flow/length: %s", distance, flows_since(first_order));
    if (phi_fault) begin
      find_log_entry(ERR_FLOWTAB_PARITY, FarA);
    end else begin
      if (ecc_ends_seen == ends_before)
        tb_error($sformatf("no packet ended by the double-bit error for list RC+%0d", distance));
      find_log_entry(ERR_ECC_UNCORRECTABLE, FarA);
    end
    check_counters();
  endtask

  // every distance that one charge can reach from a credit of 1, at least once each
  task automatic test_far_list(bit phi_fault);
    int farthest = 1 + (MAX_PKT_LEN - 1) / QUANTUM_MIN;
    if (farthest > NUM_LISTS - 1) farthest = NUM_LISTS - 1;
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    for (int distance = 1; distance <= farthest; distance++) begin
      int found = model.far_end_count(distance);
      for (int attempt = 0; attempt < FarAttempts && model.far_end_count(distance) == found;
           attempt++)
        far_list_attempt(distance, phi_fault);
      $display("MEASURE far_list RC+%0d cases %0d: %s", distance,
               model.far_end_count(distance) - found, model.far_end_text);
      if (model.far_end_count(distance) == found)
        tb_error($sformatf("no fresh end with the next list at RC+%0d in %0d attempts", distance,
                           FarAttempts));
    end
  endtask

  // credits returned later than any test runs, until the test dates them
  localparam int CreditParked = 1_000_000;

  // flows of release_postponed: Y is read from a backlog of 1-flit packets, X arrives idle
  localparam int PostponeY = 0;
  localparam int PostponeFillFlows = (NUM_FLOWS < 8) ? 2 : 8;
  localparam int PostponeX = PostponeFillFlows + 1;
  // Y's packets after the credits are used up: one to time a read, one charged in the meeting and
  // one left queued behind it
  localparam int PostponeBacklog = 3;

  // One release of a held flow H, due in the cycle in which X's head arrives at the scheduler while
  // Y is charged for a 1-flit packet and requeued. The release must wait for the next cycle with a
  // free list port. X leads the current list with Y behind it and H goes in behind Y, so exactly
  // one packet of Y leaves between X and H. Y is held on parked credits with its next packet
  // selected, and one credit is returned at a time. The first return times the read that follows a
  // return, and the second is placed so that Y's read meets the arrival and the release.
  task automatic postponed_release_attempt(output bit met);
    int held = NoPacket;
    int earlier;
    int x_at;
    int h_at;
    longint sent_before;
    longint credit_cycle;
    longint read_lag;
    longint meet_cycle;
    longint held_stored;
    longint limit;
    met = 1'b0;

    // a clean start, every flow stale
    reset_port(2);
    xbar_pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
    wait_port_ready();
    reg_write(RegScrubInterval, 0);
    reg_write(RegCtrl, 1);
    for (int f = 0; f <= PostponeX; f++) set_quantum(f, QUANTUM_MAX);

    // a held flow with a packet queued
    for (int attempt = 0; attempt < 10 && held == NoPacket; attempt++) begin
      int seen = ecc_ends_seen;
      ecc_double_hit(1, PostponeFillFlows, 6, "");
      if (ecc_ends_seen == seen) return;
      if (!ecc_end_on_tail) held = ecc_end_flow;
      else wait_drain();
    end
    if (held == NoPacket) begin
      tb_error("no flow was held to release");
      return;
    end
    held_flow = held;
    set_cap(held, BUF_FLITS / 4);
    while (!only_flow_pending(held) || expect_outstanding != expect_queue[held].size() || link_open)
      @(posedge clk);
    if (expect_queue[held].size() == 0) send(held, 1);
    wait_held_only(held);
    reg_check(RegQuarantineFlow, word(held) | 32'h8000_0000, "QUARANTINE_FLOW");
    while (rx_credit_due.size() != 0 || rx_outstanding != 0) @(posedge clk);
    held_stored = held_flits(held);

    // At the proof size the held packets can leave too little room for Y's backlog and X's head.
    if (held_stored + PostponeBacklog + MAX_PKT_LEN > BUF_FLITS) begin
      $display("MEASURE release_postponed flow %0d holds %0d flits, no room for the meeting", held,
               held_stored);
      held_flow = NoPacket;
      return;
    end

    // Y uses up every credit and waits with its next packet selected
    order_flow.delete();
    order_length.delete();
    order_cycle.delete();
    earlier = model.releases_postponed();
    sent_before = rx_flits;
    rx_credit_delay = CreditParked;
    repeat (LINK_CREDITS + PostponeBacklog) send(PostponeY, 1);
    limit = cycle + RecoveryWait;
    while (!(only_flow_pending(held) && rx_acked >= tx_new) && cycle < limit) @(posedge clk);
    wait_cycles(8);
    if (rx_flits - sent_before != longint'(LINK_CREDITS))
      tb_error($sformatf("%0d flits sent on %0d credits", rx_flits - sent_before, LINK_CREDITS));

    // the read that follows a credit return
    credit_cycle = cycle + 4;
    rx_credit_due[0] = credit_cycle;
    while (order_flow.size() <= LINK_CREDITS && cycle < credit_cycle + 40) @(posedge clk);
    if (order_flow.size() <= LINK_CREDITS) begin
      tb_error("no flit left on a returned credit");
      rx_credit_delay = 1;
      return;
    end
    read_lag = order_cycle[LINK_CREDITS] - 3 - credit_cycle;

    // the meeting, with X's head and the release write completing 2 cycles ahead of it
    meet_cycle = cycle + 12;
    rx_credit_due[0] = meet_cycle - read_lag;
    held_flow = NoPacket;
    fork
      begin
        wait_until(meet_cycle - 4);
        send(PostponeX, 1);
      end
      write_at(meet_cycle - 2, RegQuarantineRelease, word(held));
    join
    wait_cycles(8);
    if (xbar_head_transfer_cycle != meet_cycle - 2)
      $display("%0d head of flow %0d transferred in cycle %0d, planned for %0d", cycle, PostponeX,
               xbar_head_transfer_cycle, meet_cycle - 2);
    foreach (rx_credit_due[i]) rx_credit_due[i] = cycle;
    rx_credit_delay = 1;
    reg_check(RegQuarantineFlow, 0, "QUARANTINE_FLOW");
    wait_drain();
    met = model.releases_postponed() > earlier;

    // X, one packet of Y, then H
    x_at = order_find(PostponeX, 0);
    h_at = order_find(held, 0);
    $display("MEASURE release_postponed flow %0d held %0d flits, read lag %0d, met %0b, from X: %s",
             held, held_stored, read_lag, met, flows_since((x_at > 2) ? x_at - 2 : 0));
    if (met && (x_at == NoPacket || h_at != x_at + 2 || order_flow[x_at+1] != PostponeY))
      tb_error($sformatf("flow %0d released in the cycle of the arrival of flow %0d: link order%s",
                         held, PostponeX, link_order()));
    if (expect_queue[held].size() != 0)
      tb_error($sformatf("%0d packets of the released flow %0d never left",
                         expect_queue[held].size(), held));
    wait_link_settled();
    set_cap(held, BUF_FLITS);
  endtask

  // A release due in a cycle in which an arrival activates an idle flow and a charge requeues a
  // backlogged one waits for a free list port. The reference model counts the cycles in which a
  // due release waits and checks the link order that follows.
  task automatic test_release_postponed();
    bit met = 1'b0;
    model.set_fault_injection(1'b1);
    rx_ack_interval = 1;
    for (int attempt = 0; attempt < 8 && !met && errors == 0; attempt++)
      postponed_release_attempt(met);
    $display("MEASURE release_postponed %0d cycles with a due release waiting, cover point hit %0d",
             model.releases_postponed(), dut.u_cover.release_postponed_hits);
    if (!met) tb_error("no due release met an activation and a requeue in its cycle");
    if (dut.u_cover.release_postponed_hits == 0)
      tb_error("cover point c_release_postponed not hit");
    reg_write(RegCtrl, 0);
    check_counters();
  endtask

  // As far_list_attempt, with flit k of A's first packet damaged and credits for exactly the reads
  // up to flit k, so flit k + 1 is not read in the cycle after flit k and flit k ends the packet.
  // The charge for k flits would send A at least as far as B.
  task automatic ecc_end_far_attempt(int distance, output bit at_flit);
    int quantum = QUANTUM_MIN;
    int credit_b = (distance * quantum <= MAX_PKT_LEN) ? quantum : 1;
    int length_b = credit_b + (distance - 1) * quantum + 3;
    int credit_a = quantum;
    int fault_flit = FarFaultFlit;
    int blocker_length = (LINK_CREDITS < MAX_PKT_LEN) ? LINK_CREDITS + MAX_PKT_LEN / 4 :
        MAX_PKT_LEN;
    int first_order;
    int a_at = NoPacket;
    int ends_before = ecc_ends_seen;
    int reads;
    longint sent_before;
    longint limit;
    tb_packet packet_a;
    at_flit = 1'b0;

    if (length_b > credit_b + distance * quantum - 1) length_b = credit_b + distance * quantum - 1;
    if (length_b > MAX_PKT_LEN) length_b = MAX_PKT_LEN;
    while (fault_flit < MAX_PKT_LEN - 1 && charge_rounds(credit_a, fault_flit, quantum) < distance)
      fault_flit++;
    if (charge_rounds(credit_a, fault_flit, quantum) < distance) begin
      credit_a = 1;
      fault_flit = FarFaultFlit;
      while (fault_flit < MAX_PKT_LEN - 1 &&
             charge_rounds(credit_a, fault_flit, quantum) < distance)
        fault_flit++;
    end
    if (charge_rounds(credit_b, length_b, quantum) != distance ||
        charge_rounds(credit_a, fault_flit, quantum) < distance)
      tb_error($sformatf("B's %0d flits from C %0d or A's %0d from C %0d do not reach list RC+%0d",
                         length_b, credit_b, fault_flit, credit_a, distance));

    // a clean start, and RC moved on by a random number of rounds
    reset_port(2);
    xbar_pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) xbar_flow_pending[f] = 0;
    wait_port_ready();
    reg_write(RegScrubInterval, 0);
    set_quantum(FarA, quantum);
    set_quantum(FarB, quantum);
    set_quantum(FarAdvance, quantum);
    if (chance(50)) begin
      send(FarAdvance, random_range(quantum, MAX_PKT_LEN));
      send(FarAdvance, 1);
      wait_drain();
    end
    if (credit_b == 1) send(FarB, quantum - 1);
    if (credit_a == 1) send(FarA, quantum - 1);
    wait_drain();
    while (rx_credit_due.size() != 0 || rx_outstanding != 0) @(posedge clk);

    // the blocker takes every credit, B and A queue behind it
    first_order = order_flow.size();
    sent_before = rx_flits;
    freeze_link(FarBlocker);
    packet_a = new_packet(FarA, MAX_PKT_LEN);
    send(FarB, length_b);
    queue_packet(packet_a);
    send(FarB, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
    send(FarA, random_range(1, (BUF_FLITS < 64) ? 1 : 3));
    watch_data  = packet_a.data[fault_flit-1];
    watch_entry = -1;
    watch_armed = 1'b1;
    wait_crossbar_idle();
    wait_cycles(8);
    if (rx_flits - sent_before != longint'(LINK_CREDITS))
      tb_error($sformatf("%0d flits of the blocker sent on %0d credits", rx_flits - sent_before,
                         LINK_CREDITS));
    if (watch_entry < 0) begin
      tb_error($sformatf("flit %0d of flow %0d never reached the buffer RAM", fault_flit, FarA));
      watch_armed = 1'b0;
    end else begin
      int word_index = random_range(0, NUM_WORDS - 1);
      int first = random_range(0, CodeBits - 1);
      int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
      flip_ram_bit(watch_entry, code_bit(word_index, first));
      flip_ram_bit(watch_entry, code_bit(word_index, second));
      flips_done++;
      model.note_double_fault();
      ecc_ends_allowed = 1;
    end
    reads = blocker_length - int'(rx_flits - sent_before) + length_b + fault_flit;
    $display("%0d far list RC+%0d: B sends %0d from C %0d, A flit %0d damaged from C %0d, %0d read",
             cycle, distance, length_b, credit_b, fault_flit, credit_a, reads);

    // Credits are released one by one from the front of the receiver's queue, for exactly the
    // reads up to the damaged flit. Those of later flits stay parked until the end has left.
    limit = cycle + RecoveryWait;
    rx_credit_delay = CreditParked;
    foreach (rx_credit_due[i]) rx_credit_due[i] = cycle + longint'(CreditParked);
    rx_hold = 1'b0;
    while (reads > 0 && cycle < limit) begin
      foreach (rx_credit_due[i]) begin
        if (reads > 0 && rx_credit_due[i] > cycle + longint'(CreditParked / 2)) begin
          rx_credit_due[i] = cycle;
          reads--;
        end
      end
      @(posedge clk);
    end
    while (ecc_ends_seen == ends_before && cycle < limit) @(posedge clk);
    wait_cycles(16);
    foreach (rx_credit_due[i]) rx_credit_due[i] = cycle;
    rx_credit_delay = 1;

    wait_drain();
    while (ecc_end_next) @(posedge clk);
    ecc_ends_allowed = 0;
    wait_link_settled();
    for (int i = first_order; i < order_flow.size() && a_at == NoPacket; i++)
      if (order_flow[i] == FarA) a_at = i;
    at_flit = a_at != NoPacket && order_length[a_at] == fault_flit;
    $display("MEASURE ecc_end_far_list RC+%0d packets flow/length: %s", distance,
             flows_since(first_order));
    if (ecc_ends_seen == ends_before)
      tb_error($sformatf("no packet ended by the double-bit error for list RC+%0d", distance));
    else if (!at_flit)
      tb_error($sformatf("flow %0d's packet ended after %0d flits, not at damaged flit %0d", FarA,
                         a_at == NoPacket ? 0 : order_length[a_at], fault_flit));
    find_log_entry(ERR_ECC_UNCORRECTABLE, FarA);
    check_counters();
  endtask

  // every distance that one charge of k flits can reach, at least once each
  task automatic test_ecc_end_far_list();
    int farthest = 1 + (MAX_PKT_LEN - 2) / QUANTUM_MIN;
    model.set_fault_injection(1'b1);
    if (farthest > NUM_LISTS - 1) farthest = NUM_LISTS - 1;
    rx_credit_delay = 1;
    rx_ack_interval = 1;
    for (int distance = 1; distance <= farthest; distance++) begin
      int found = model.far_end_count(distance);
      bit at_flit = 1'b0;
      for (int attempt = 0;
           attempt < FarAttempts && !(at_flit && model.far_end_count(distance) > found);
           attempt++)
        ecc_end_far_attempt(distance, at_flit);
      $display("MEASURE ecc_end_far_list RC+%0d cases %0d: %s", distance,
               model.far_end_count(distance) - found, model.far_end_text);
      if (model.far_end_count(distance) == found)
        tb_error($sformatf("no end at the damaged flit with the next list at RC+%0d in %0d tries",
                           distance, FarAttempts));
    end
    $display("MEASURE ecc_end_far_list cover point hit %0d times", dut.u_cover.ecc_end_far_hits);
    if (dut.u_cover.ecc_end_far_hits == 0) tb_error("cover point c_ecc_end_far_list not hit");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(int'(seed)));
    model = new();
    if (verbose) model.set_verbose(1);
    // early ends that no port event explains are accepted where the buffer RAM is damaged
    if (test_name inside {"ecc_single", "ecc_double", "ecc_double_hold", "ecc_double_arriving",
                          "scrub", "recovery", "ecc_far_list"})
      model.set_fault_injection(1'b1);

    // every port input driven from the start, and a falling reset edge before the first clock edge
    rst_n = 1'b1;
    xbar_valid = 1'b0;
    xbar_flit = '0;
    link_credit_return = '0;
    ack_valid = 1'b0;
    ack = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    errors = 0;
    cycle = 0;
    cycle_limit = 2_000_000;
    since_reset = 0;
    xbar_obey_xoff = 1'b1;
    xbar_pick_emptiest = 1'b0;
    xbar_gap_percent = 0;
    xbar_next_valid = 1'b0;
    xbar_next_flit = '0;
    for (int k = 0; k <= HistoryDepth; k++) xoff_history[k] = '0;
    for (int f = 0; f < NUM_FLOWS; f++) begin
      xbar_flow_pending[f] = 0;
      link_packets[f] = 0;
    end
    latency_max_seen = 0;
    recovery_event = "";
    recovery_worst = 0;
    tx_replayed = 0;
    tx_replay_seen = 1'b0;
    replay_counts_exact = 1'b0;
    grfb_count = 0;
    for (int f = 0; f < NUM_FLOWS; f++) grfb_slot[f] = NoPacket;
    model_on = 1'b1;
    xbar_pause_serial = -1;
    xbar_pause_index = 0;
    poison_exact = 1'b1;
    ecc_ends_allowed = 0;
    ecc_ends_seen = 0;
    ecc_end_next = 1'b0;
    ends_while_arriving = 0;
    stall_cuts_allowed = 0;
    stall_cuts_seen = 0;
    fault_event = "";
    broken_copy_index = -1;
    broken_copies_seen = 0;
    rx_broken_copy = 1'b0;
    held_flow = NoPacket;
    flips_done = 0;
    xoff_check = 1'b1;
    write_strobe = FullStrobe;
    receiver_defaults();
    forget_port_state();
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
      default: tb_error($sformatf("no test named %s", test_name));
    endcase
    end_test();
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
