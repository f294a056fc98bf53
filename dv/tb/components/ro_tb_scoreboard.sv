localparam int GrfbFlows = 32;
// a returned credit or an acknowledge is usable 5 cycles later at the latest
localparam longint ReturnLatency = 5;
// a flit transferred in t may leave in t + 5, one more cycle and two idle cycles for bank conflicts
localparam longint ArrivalSlack = 6;
localparam int StallTolerance = 2;
// full rate after a link event means this many accepted new flits in a row
localparam int RecoveryRun = 32;
localparam longint RecoveryLimit = 200;
localparam longint IntakeCutWindow = 8;
// a cap written with pready in cycle w is used from w + 2
localparam longint CapLag = 2;

// scoreboard and link measurements
class tb_scoreboard;
  tb_context ctx;
  tb_xbar xbar;
  tb_receiver rx;
  ro_ref_pkg::ro_ref_model model;
  // the reference model follows no injected fault and no early end of a packet
  bit model_on = 1'b1;

  // port intake as predicted from the transfers
  bit intake_open;
  bit intake_drop;
  int intake_length;
  tb_expect intake_expect;
  int max_pkt_len_setting;
  bit headless_run;
  int headless_runs;

  // packets expected on the link, the one being sent and the link flit of this cycle
  tb_expect expect_queue[NUM_FLOWS][$];
  int expect_outstanding;
  tb_expect link_expect;
  bit link_open;
  int link_flow;
  int link_index;
  link_flit_t link_flit;
  longint link_last_packet_flit;
  int link_packets[NUM_FLOWS];
  int held_flow = NoPacket;
  // the receiver drops the rest of a packet that a broken replay copy ended
  bit drop_rest;
  bit poison_exact = 1'b1;

  // counters, each may read up to its slack below the expected value
  longint expected_count[NUM_COUNTERS];
  bit count_known[NUM_COUNTERS];
  longint count_slack[NUM_COUNTERS];

  // packets in link order
  int order_flow[$];
  int order_length[$];
  longint order_cycle[$];
  longint link_flits;
  longint link_last_cycle;
  longint latency_max_seen;
  longint latency_last;

  // packets that a fault may end early, and the ends seen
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
  string fault_event;

  // recovery to full rate after a link event
  string recovery_event;
  longint recovery_cycle;
  int full_run;
  longint recovery_worst;

  // per-flow flit counts behind xoff, cumulative, at the current cycle and delayed
  bit xoff_check = 1'b1;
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

  function new(tb_context ctx);
    this.ctx = ctx;
    for (int f = 0; f < NUM_FLOWS; f++) grfb_slot[f] = NoPacket;
    forget();
  endfunction

  // state lost with a reset of the port
  function void forget();
    for (int f = 0; f < NUM_FLOWS; f++) expect_queue[f].delete();
    expect_outstanding = 0;
    intake_open = 1'b0;
    intake_drop = 1'b0;
    intake_expect = null;
    headless_run = 1'b0;
    headless_runs = 0;
    link_open = 1'b0;
    link_expect = null;
    drop_rest = 1'b0;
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
    full_run = 0;
  endfunction

  // the port uncounts a packet from its flow when its tail is first read
  function void note_sent(int flow, int length);
    sent_now[flow] += longint'(length);
    sent_event_cycle.push_back(ctx.cycle);
    sent_event_flow.push_back(flow);
    sent_event_length.push_back(length);
  endfunction

  function void note_return(int count);
    return_cycle.push_back(ctx.cycle);
    return_count.push_back(count);
  endfunction

  function void note_acked(longint upto);
    ack_cycle.push_back(ctx.cycle);
    ack_upto.push_back(upto);
  endfunction

  // what the port must store of a transferred flit
  function void intake_flit(tb_packet packet, int index, xbar_flit_t flit);
    bit bad_parity = index == packet.bad_parity_flit || packet.bad_parity_lanes.exists(index);
    if (flit.head) begin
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
          intake_expect.arrival.push_back(ctx.cycle);
          intake_expect.stomp.push_back(1'b1);
          intake_expect.complete = 1'b1;
          intake_expect.repaired = 1'b1;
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
        intake_expect.head_cycle = ctx.cycle;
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

  function void store_flit(xbar_flit_t flit, bit bad_parity);
    intake_expect.data.push_back(flit.data);
    intake_expect.arrival.push_back(ctx.cycle);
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
      intake_expect.overlength_cycle = ctx.cycle;
      expected_count[CntPktIn]++;
      intake_expect.stomp[intake_expect.stomp.size()-1] = 1'b1;
      intake_expect.complete = 1'b1;
      intake_drop = 1'b1;
      note_stored(intake_expect.flow, intake_expect.data.size());
    end
  endfunction

  // packets that the reference model finds discarded for space at their room check
  function void follow_space_discards();
    int flow;
    int head_cycle;
    bit doubtful;
    while (model.next_space_discard(flow, head_cycle, doubtful))
      drop_for_space(flow, longint'(head_cycle), doubtful);
  endfunction

  function void drop_for_space(int flow, longint head_cycle, bit doubtful);
    tb_expect dropped;
    int at = NoPacket;
    int stored;
    expected_count[CntDiscardNospace]++;
    if (doubtful) count_slack[CntDiscardNospace]++;
    foreach (expect_queue[flow][k]) if (expect_queue[flow][k].head_cycle == head_cycle) at = k;
    if (at == NoPacket) begin
      ctx.error($sformatf("packet of flow %0d with its head at %0d discarded for space is not expected",
                          flow, head_cycle));
      return;
    end
    dropped = expect_queue[flow][at];
    expect_queue[flow].delete(at);
    expect_outstanding--;
    if (flow_backlog[flow] > 0) flow_backlog[flow]--;

    // nothing of it was stored
    stored = dropped.data.size() - int'(dropped.repaired);
    expected_count[CntFlitIn] -= longint'(stored);
    if (dropped.complete && !dropped.repaired) expected_count[CntPktIn]--;
    if (dropped.loose_from >= 0) expected_count[CntParityError]--;
    if (dropped.overlength_cycle >= 0) expected_count[CntOverlength]--;
    if (dropped.complete) note_stored(flow, -dropped.data.size());
    if (ctx.verbose)
      $display("%0d flow %0d packet %0d discarded for space", ctx.cycle, flow, dropped.serial);
    if (intake_expect == dropped) begin
      intake_expect = null;
      intake_drop = 1'b1;
    end
  endfunction

  function void note_stored(int flow, int length);
    stored_now[flow] += longint'(length);
    stored_event_cycle.push_back(ctx.cycle);
    stored_event_flow.push_back(flow);
    stored_event_length.push_back(length);
    stored_event_stage.push_back(0);
  endfunction

  function void monitor_link();
    bit replayed;
    link_flit = ctx.port.link_flit;
    if (!ctx.port.rst_n) return;
    if (ctx.port.link_valid !== 1'b1) begin
      if (link_flit !== '0) ctx.error("link fields not zero while link_valid is low");
      // the proof size cannot send every cycle, so there a run only needs accepted new flits
      if (link_saturable()) full_run = 0;
      return;
    end
    link_flits++;
    link_last_cycle = ctx.cycle;
    expected_count[CntFlitSent]++;
    if (link_flit.tail) expected_count[CntPktSent]++;
    if (link_flit.tail && link_flit.stomp) expected_count[CntStompSent]++;
    if (rx.receive_flit(replayed)) begin
      score_flit();
      full_run = replayed ? 0 : full_run + 1;
    end else begin
      full_run = 0;
    end
    check_recovery();
  endfunction

  // scoreboard check of one link flit against what the crossbar delivered
  function void score_flit();
    int flow = int'(link_flit.flow);
    bit loose;
    bit last;

    // the receiver drops the head-less flits of a packet that a broken copy ended
    if (drop_rest && !link_flit.head) return;
    drop_rest = 1'b0;

    if (link_flit.head) begin
      if (flow == held_flow)
        ctx.error($sformatf("packet of the quarantined flow %0d left before its release", flow));
      if (link_open)
        ctx.error($sformatf("head of flow %0d inside a packet of flow %0d", flow, link_flow));
      link_open  = 1'b1;
      link_flow  = flow;
      link_index = 0;
      if (expect_queue[flow].size() == 0) begin
        ctx.error($sformatf("packet of flow %0d that the crossbar did not deliver", flow));
        link_expect = null;
      end else begin
        link_expect = expect_queue[flow].pop_front();
        expect_outstanding--;
        latency_last = ctx.cycle - link_expect.head_cycle;
        if (latency_last > latency_max_seen) latency_max_seen = latency_last;
      end
    end else begin
      if (!link_open) begin
        ctx.error($sformatf("flit of flow %0d outside a packet", flow));
        return;
      end
      if (flow != link_flow)
        ctx.error($sformatf("flit of flow %0d inside a packet of flow %0d", flow, link_flow));
    end

    if (rx.flit_broken) begin
      drop_rest = 1'b1;
    end else if (link_expect != null && fault_end_flit(flow)) begin
      // judged as an early end
    end else if (link_expect != null) begin
      if (link_index >= link_expect.data.size()) begin
        ctx.error($sformatf(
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
            ctx.error($sformatf(
                      "flow %0d packet %0d: flit %0d with a parity error sent without stomp",
                      flow,
                      link_expect.serial,
                      link_index
                      ));
          if (poison_exact && link_index == link_expect.loose_from) begin
            if (!link_flit.tail)
              ctx.error($sformatf(
                        "flow %0d packet %0d: poisoned flit %0d does not end the packet",
                        flow,
                        link_expect.serial,
                        link_index
                        ));
            else close_early();
          end
        end else if (link_flit.stomp !== link_expect.stomp[link_index]) begin
          ctx.error($sformatf(
                    "flow %0d packet %0d: flit %0d stomp %0b, expected %0b",
                    flow,
                    link_expect.serial,
                    link_index,
                    link_flit.stomp,
                    link_expect.stomp[link_index]
                    ));
        end
        if (!link_flit.stomp && link_flit.data !== link_expect.data[link_index])
          ctx.error(
               $sformatf(
               "flow %0d packet %0d: flit %0d data differs", flow, link_expect.serial, link_index));
        if (link_flit.tail && !last && !(loose && link_flit.stomp))
          ctx.error($sformatf(
                    "flow %0d packet %0d: tail on flit %0d of %0d",
                    flow,
                    link_expect.serial,
                    link_index,
                    link_expect.data.size()
                    ));
        if (!link_flit.tail && last)
          ctx.error($sformatf(
                    "flow %0d packet %0d: no tail on its last flit %0d",
                    flow,
                    link_expect.serial,
                    link_index
                    ));
      end
    end
    link_index++;
    link_last_packet_flit = ctx.cycle;
    grfb_flit(flow);

    if (link_flit.tail) begin
      if (flow_backlog[flow] > 0) flow_backlog[flow]--;
      link_open = 1'b0;
      order_flow.push_back(flow);
      order_length.push_back(link_index);
      order_cycle.push_back(ctx.cycle);
      link_packets[flow]++;
      if (ctx.verbose) $display("%0d link packet flow %0d length %0d", ctx.cycle, flow, link_index);
    end
  endfunction

  // early ends of the watchdog and of a double-bit error, judged before the normal checks
  function bit fault_end_flit(int flow);
    bit in_packet = link_index < link_expect.data.size() &&
        !(link_expect.loose_from >= 0 && link_index >= link_expect.loose_from);

    // flit k+1 ends the packet, and a stored tail there keeps its charge
    if (ecc_end_next) begin
      ecc_end_next = 1'b0;
      ecc_end_on_tail = link_expect.complete && link_index == link_expect.data.size() - 1;
      if (!(link_flit.tail && link_flit.stomp))
        ctx.error($sformatf(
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
      stall_cut_delay = ctx.cycle - link_last_packet_flit;
      stall_cut_cycle = ctx.cycle;
      expected_count[CntStallTimeout]++;
      if (link_flit.data !== '0)
        ctx.error($sformatf("flow %0d packet %0d: watchdog flit with data", flow, link_expect.serial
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
        ctx.error($sformatf(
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
    if (!link_flit.stomp && !link_flit.tail &&
        link_flit.data !== link_expect.data[link_index]) begin
      note_ecc_end(flow, "the next flit ends it");
      ecc_end_next = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void note_ecc_end(int flow, string how);
    ecc_ends_allowed--;
    ecc_ends_seen++;
    ecc_end_flow  = flow;
    ecc_end_cycle = ctx.cycle;
    expected_count[CntEccUncorrectable]++;
    if (fault_event != "") begin
      mark_event(fault_event);
      fault_event = "";
    end
    $display("%0d double-bit fault on flit %0d of %0d, flow %0d packet %0d, %s", ctx.cycle,
             link_index,
             link_expect.data.size(), flow, link_expect.serial, how);
  endfunction

  // a packet ended on the link before its tail, whose rest is discarded at intake if still arriving
  function void close_early();
    // the freed rest leaves the flow's count at a time the testbench does not follow
    xoff_check = 1'b0;
    if (fault_event != "") begin
      mark_event(fault_event);
      fault_event = "";
    end
    // the port may have cut the intake a few cycles before the end reached the link
    if (link_expect.arrival.size() > 0 &&
        link_expect.arrival[$] + IntakeCutWindow > ctx.cycle) begin
      count_known[CntFlitIn] = 1'b0;
      count_known[CntPktIn]  = 1'b0;
    end
    // an over-length flit that came after the read of the end is discarded, not counted
    if (link_expect.overlength_cycle >= 0 &&
        link_expect.overlength_cycle + IntakeCutWindow > ctx.cycle)
      count_slack[CntOverlength]++;
    if (intake_expect != link_expect || !intake_open || intake_drop) return;
    ends_while_arriving++;
    intake_drop   = 1'b1;
    intake_expect = null;
  endfunction

  function void check_recovery();
    longint recovery;
    if (recovery_event == "" || full_run < RecoveryRun) return;
    recovery = ctx.cycle - longint'(RecoveryRun) + 1 - recovery_cycle;
    $display("MEASURE recovery %0d event %s", recovery, recovery_event);
    if (recovery > recovery_worst) recovery_worst = recovery;
    if (link_saturable() && recovery > RecoveryLimit)
      ctx.error($sformatf(
                "full rate returned %0d cycles after the %s, limit %0d",
                recovery,
                recovery_event,
                RecoveryLimit
                ));
    recovery_event = "";
  endfunction

  function bit link_saturable();
    return longint'(LINK_CREDITS) > 2 * ReturnLatency;
  endfunction

  function void mark_event(string name);
    if (recovery_event != "")
      ctx.error($sformatf("no full rate between the %s and the %s", recovery_event, name));
    recovery_event = name;
    recovery_cycle = ctx.cycle;
    full_run = 0;
  endfunction

  // mid-packet, the link may idle only for want of a flit, a credit or a replay slot
  function void check_link_progress();
    bit waiting;
    while (return_cycle.size() > 0 && return_cycle[0] + ReturnLatency < ctx.cycle) begin
      void'(return_cycle.pop_front());
      credits_usable += longint'(return_count.pop_front());
    end
    while (ack_cycle.size() > 0 && ack_cycle[0] + ReturnLatency < ctx.cycle) begin
      void'(ack_cycle.pop_front());
      acked_usable = ack_upto.pop_front();
    end
    waiting = ctx.port.rst_n && !ctx.port.link_valid && link_open && link_expect != null &&
        link_index < link_expect.arrival.size() &&
        link_expect.arrival[link_index] + ArrivalSlack < ctx.cycle &&
        longint'(LINK_CREDITS) - rx.flits + credits_usable > 0 &&
        rx.tx_new - acked_usable < longint'(REPLAY_DEPTH) && rx.tx_new == rx.expected_index &&
        ctx.cycle > rx.replay_quiet_until;
    link_idle_run = waiting ? link_idle_run + 1 : 0;
    if (link_idle_run == StallTolerance + 1)
      ctx.error($sformatf(
                "flow %0d packet %0d: flit %0d held with a credit and a replay slot",
                link_flow,
                link_expect.serial,
                link_index
                ));
  endfunction

  // xoff in cycle k = cycle - CountLag against the count bounds of that cycle
  function void check_xoff_counts();
    longint low;
    longint high;
    for (int i = 0; i < stored_event_cycle.size(); i++) begin
      int flow = stored_event_flow[i];
      if (stored_event_stage[i] == 0 &&
          stored_event_cycle[i] <= ctx.cycle - longint'(CountLag)) begin
        stored_late[flow] += longint'(stored_event_length[i]);
        stored_event_stage[i] = 1;
      end
      if (stored_event_stage[i] == 1 &&
          stored_event_cycle[i] <= ctx.cycle - longint'(2 * CountLag)) begin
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
    while (sent_event_cycle.size() > 0 &&
           sent_event_cycle[0] <= ctx.cycle - longint'(CountLag)) begin
      sent_late[sent_event_flow[0]] += longint'(sent_event_length[0]);
      void'(sent_event_cycle.pop_front());
      void'(sent_event_flow.pop_front());
      void'(sent_event_length.pop_front());
    end
    if (!xoff_check || ctx.since_reset < 4 * CountLag) return;
    for (int f = 0; f < NUM_FLOWS; f++) begin
      longint cap = longint'(cap_in_effect(f, ctx.cycle - longint'(CountLag)));
      high = stored_late[f] - sent_late[f];
      low  = stored_later[f] - sent_now[f];
      if (xbar.xoff_history[CountLag][f] && high < cap)
        ctx.error($sformatf(
                  "xoff[%0d] high in cycle %0d with at most %0d flits held, cap %0d",
                  f,
                  ctx.cycle - longint'(CountLag),
                  high,
                  cap
                  ));
      if (!xbar.xoff_history[CountLag][f] && low >= cap)
        ctx.error($sformatf(
                  "xoff[%0d] low in cycle %0d with at least %0d flits held, cap %0d",
                  f,
                  ctx.cycle - longint'(CountLag),
                  low,
                  cap
                  ));
    end
  endfunction

  // per-flow caps, each with the two values before it since checks run 3 cycles late
  function void forget_caps();
    for (int f = 0; f < NUM_FLOWS; f++) begin
      cap_setting[f] = BUF_FLITS;
      cap_previous[f] = BUF_FLITS;
      cap_older[f] = BUF_FLITS;
      cap_changed[f] = -100_000;
      cap_changed_before[f] = -100_000;
    end
  endfunction

  function void note_cap_write(int flow, int value);
    cap_older[flow] = cap_previous[flow];
    cap_previous[flow] = cap_setting[flow];
    cap_setting[flow] = value;
    cap_changed_before[flow] = cap_changed[flow];
    cap_changed[flow] = ctx.cycle;
  endfunction

  function int cap_in_effect(int flow, longint at);
    if (at >= cap_changed[flow] + CapLag) return cap_setting[flow];
    if (at >= cap_changed_before[flow] + CapLag) return cap_previous[flow];
    return cap_older[flow];
  endfunction

  function longint held_flits(int flow);
    return stored_now[flow] - sent_now[flow];
  endfunction

  function longint buffered_flits();
    longint total = 0;
    for (int f = 0; f < NUM_FLOWS; f++) total += stored_now[f] - sent_now[f];
    return total;
  endfunction

  function void grfb_set_flows(int flows[$], int quanta[$]);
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

  function void grfb_backlog_start(int flow);
    int j = grfb_slot[flow];
    flow_backlog[flow]++;
    if (j == NoPacket || flow_backlog[flow] != 1) return;
    for (int i = 0; i < grfb_count; i++) grfb_low[i][j] = grfb_service[i] - grfb_service[j];
  endfunction

  // a flit of i raises W_i - W_j, a flit of j lowers it, over intervals where j stays backlogged
  function void grfb_flit(int flow);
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
  function int order_find(int flow, int nth);
    int seen = 0;
    foreach (order_flow[i]) begin
      if (order_flow[i] == flow) begin
        if (seen == nth) return i;
        seen++;
      end
    end
    return NoPacket;
  endfunction

  function int order_count_between(int first, int last, int flow);
    int count = 0;
    for (int i = first + 1; i < last; i++) if (order_flow[i] == flow) count++;
    return count;
  endfunction

  function int order_longest_run(int flow, int first, int last);
    int run = 0;
    int longest = 0;
    for (int i = first; i < last && i < order_flow.size(); i++) begin
      run = (order_flow[i] == flow) ? run + 1 : 0;
      if (run > longest) longest = run;
    end
    return longest;
  endfunction

endclass
