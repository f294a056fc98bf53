module ro_ingress_checker
  import ro_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only the length limit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic xbar_valid,
    input xbar_flit_t xbar_flit,
    input logic xbar_ready,
    input logic [NUM_FLOWS-1:0] xbar_xoff,
    input logic packet_open,
    input logic packet_drop,
    input logic room_for_packet,
    input logic [1:0] pending_count,
    input logic write_request,
    input logic skid_busy,
    input logic fbuf_ing_write_stall_s1,
    input count_t fbuf_free_count,
    input logic ing_fbuf_write_valid_s1,
    // only the marks and lengths of these are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input buf_write_t ing_fbuf_write_s1,
    input logic ing_sched_lookup_valid_s1,
    input logic ing_sched_arrival_valid_s2,
    input logic ing_guard_pkt_in_valid_s1,
    input pkt_in_t ing_guard_pkt_in_s1,
    input tm_events_t ing_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_ING_REPORTS-1:0] ing_guard_err_valid,
    input count_t ing_guard_open_count,
    input logic fbuf_ing_abort_valid,
    input flow_t fbuf_ing_abort_flow,
    input logic count_drain_valid,
    input pkt_in_t count_drain,
    input logic head_in_slot,
    input logic body_in_skid,
    input logic count_in_valid,
    input flow_t count_in_flow,
    input len_t count_in_len,
    input logic [NUM_FLOWS-1:0] count_in_select,
    input logic [NUM_FLOWS-1:0] count_end_select,
    input logic [NUM_FLOWS-1:0] count_drain_select,
    input count_t count_in_total,
    input logic count_end_valid,
    input flow_t count_end_flow,
    input count_t count_end_total,
    input logic count_same_flow,
    input logic drain_same_in,
    input logic drain_same_end,
    input logic tail_accept,
    input logic stomp_store,
    input logic count_wait_valid,
    input logic slot_valid,
    input logic slot_head,
    input logic slot_tail,
    input logic slot_stomp,
    input logic skid_valid,
    input logic skid_head,
    input logic skid_tail,
    input logic skid_stomp,
    input logic write_tail,
    input flow_hold_t flow_hold[NUM_FLOWS],
    input logic csr_ing_cap_write_valid,
    input logic cap_check_valid,
    input flow_t cap_check_flow
);

  len_t  packet_limit_q;
  len_t  packet_limit;
  logic  xoff_mismatch;
  logic  cap_overflow;
  logic  count_overflow;
  int    in_result;
  int    end_result;
  int    drain_result;
  int    tails_counted_q;
  int    tails_in_stage;
  int    tails_written;
  int    tails_dropped;
  flow_t open_flow_q;
  count_t end_own;
  logic [2:0] sum_valid_q;
  flow_t sum_flow_q[3];
  count_t sum_value_q[3];

  // largest length limit seen while the packet was open, because the limit may be rewritten
  assign packet_limit = (cfg.max_pkt_len > packet_limit_q) ? cfg.max_pkt_len : packet_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_limit_q <= '0;
    end else if (ing_guard_pkt_in_valid_s1) begin
      packet_limit_q <= cfg.max_pkt_len;
    end else begin
      packet_limit_q <= packet_limit;
    end
  end

  // every flow but one whose written cap is being checked in this cycle
  always_comb begin
    xoff_mismatch  = 1'b0;
    count_overflow = 1'b0;
    cap_overflow   = 1'b0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (xbar_xoff[flow] != (flow_hold[flow].count >= flow_hold[flow].cap) &&
          !(cap_check_valid && cap_check_flow == flow_t'(flow))) begin
        xoff_mismatch = 1'b1;
      end
      // flits read ahead of their tail in cut-through, and an ended packet until its update a
      // cycle later, are still counted
      if (flow_hold[flow].count > count_t'(BUF_FLITS + MAX_PKT_LEN)) begin
        count_overflow = 1'b1;
      end
      if (flow_hold[flow].cap > count_t'(BUF_FLITS)) begin
        cap_overflow = 1'b1;
      end
    end
  end

  // count written by each port, with the changes of the other ports merged into it
  function automatic int result(input flow_t flow, input count_t change);
    return int'(flow_hold[flow].count) + int'($signed(change));
  endfunction

  assign in_result = result(count_in_flow, count_in_total);
  assign end_result = result(count_end_flow, count_end_total);
  assign drain_result = int'(flow_hold[count_drain.flow].count) - int'(count_drain.len);

  // Each write must equal the old count plus every change to that flow in the cycle, however the
  // ports merge. The end's own change is found by taking a merged drain out of its total.
  assign end_own = count_end_total + (drain_same_end ? count_t'(count_drain.len) : '0);

  function automatic count_t all_changes(input flow_t flow);
    count_t value;
    value = flow_hold[flow].count;
    if (count_in_valid && count_in_flow == flow) value = value + count_t'(count_in_len);
    if (count_end_valid && count_end_flow == flow) value = value + end_own;
    if (count_drain_valid && count_drain.flow == flow) value = value - count_t'(count_drain.len);
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= {count_drain_valid, count_end_valid, count_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    sum_flow_q[0]  <= count_in_flow;
    sum_flow_q[1]  <= count_end_flow;
    sum_flow_q[2]  <= count_drain.flow;
    sum_value_q[0] <= all_changes(count_in_flow);
    sum_value_q[1] <= all_changes(count_end_flow);
    sum_value_q[2] <= all_changes(count_drain.flow);
  end

  // tails and stomp flits in stage 1, written and dropped by an abort
  assign tails_in_stage = int'(slot_valid && slot_tail) + int'(slot_stomp) +
      int'(skid_valid && skid_tail) + int'(skid_stomp);
  assign tails_written = int'(ing_fbuf_write_valid_s1 && write_tail);
  assign tails_dropped = fbuf_ing_abort_valid ? int'(slot_valid && !slot_head && slot_tail) +
      int'(slot_stomp) + int'(skid_valid && !skid_head && skid_tail) + int'(skid_stomp) : 0;

  // Tails counted by the in port and not yet written or dropped. With the counts still waiting in
  // their registers they must be exactly the tails and stomp flits in stage 1, so every stored or
  // dropped tail is counted once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tails_counted_q <= 0;
    end else begin
      tails_counted_q <= tails_counted_q + int'(count_in_valid) - tails_written - tails_dropped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_flow_q <= '0;
    end else if (ing_fbuf_write_valid_s1 && ing_fbuf_write_s1.head) begin
      open_flow_q <= ing_fbuf_write_s1.flow;
    end
  end

  // crossbar protocol
  a_xbar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xbar_valid && !xbar_ready |=> xbar_valid && $stable(
      xbar_flit
  ));

  // ready is a register and low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !xbar_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !xbar_ready);

  a_ready_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    xbar_ready |-> packet_open || packet_drop || room_for_packet);

  a_ready_skid :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count >= 2'd2 |-> !xbar_ready);

  // stage 1 slots and the write stall
  a_skid_behind_slot :
  assert property (@(posedge clk) disable iff (!rst_n) skid_busy |-> write_request);

  a_skid_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_valid && xbar_ready |-> !skid_busy);

  a_write_follows_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fbuf_write_valid_s1 == (write_request && !fbuf_ing_write_stall_s1));

  a_stalled_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_request && fbuf_ing_write_stall_s1 && !fbuf_ing_abort_valid |=> write_request && $stable(
      ing_fbuf_write_s1
  ));

  // every owed write has a free entry
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_request |-> fbuf_free_count >= count_t'(pending_count));

  // one packet open at a time
  a_head_starts_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fbuf_write_valid_s1 && ing_fbuf_write_s1.head |-> ing_guard_open_count == '0);

  a_body_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fbuf_write_valid_s1 && !ing_fbuf_write_s1.head |-> ing_guard_open_count != '0);

  a_open_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_guard_open_count < count_t'(MAX_PKT_LEN));

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_guard_pkt_in_valid_s1 |-> ing_guard_pkt_in_s1.len <= packet_limit
      && ing_guard_pkt_in_s1.len <= len_t'(MAX_PKT_LEN)
      && ing_guard_pkt_in_s1.len == len_t'(ing_guard_open_count) + len_t'(ing_fbuf_write_valid_s1)
      && ing_guard_pkt_in_s1.len != '0);

  // an abort ends the packet open at the buffer, which has no tail written yet
  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_ing_abort_valid |-> ing_guard_open_count != '0 && fbuf_ing_abort_flow == open_flow_q
      && !(ing_fbuf_write_valid_s1 && (ing_fbuf_write_s1.tail || ing_fbuf_write_s1.head)));

  // what stage 1 holds at an abort is the aborted packet's rest and at most one head after it
  a_abort_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_ing_abort_valid |-> !(head_in_slot && body_in_skid));

  // stomp flit of a missing tail
  a_stomp_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fbuf_write_valid_s1 && ing_fbuf_write_s1.stomp && !ing_fbuf_write_s1.poison
      |-> ing_fbuf_write_s1.tail);

  // scheduler handshake
  a_lookup_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_sched_lookup_valid_s1 |-> ing_fbuf_write_valid_s1 && ing_fbuf_write_s1.head);

  a_arrival_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ing_sched_arrival_valid_s2 == $past(
      ing_sched_lookup_valid_s1
  ));

  // flit counts and xoff
  a_in_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_in_valid |-> in_result >= 0);

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_end_valid && !count_same_flow |-> end_result >= 0);

  a_drain_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_drain_valid && !drain_same_in && !drain_same_end |-> drain_result >= 0);

  // the one-hot selects, loaded apart from the flows, name the same flows
  a_count_selects :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!count_in_valid || count_in_select == NUM_FLOWS'(1) << count_in_flow) &&
      (!count_end_valid || count_end_select == NUM_FLOWS'(1) << count_end_flow) &&
      (!count_drain_valid || count_drain_select == NUM_FLOWS'(1) << count_drain.flow));

  // merges agree with the ports that are applied
  a_merges :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_same_flow == (count_in_valid && count_end_valid && count_in_flow == count_end_flow) &&
      drain_same_in == (count_in_valid && count_drain_valid && count_in_flow == count_drain.flow)
      && drain_same_end == (count_end_valid && count_drain_valid &&
      count_end_flow == count_drain.flow));

  a_tails_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tails_counted_q + int'(count_in_valid) + int'(count_wait_valid) == tails_in_stage);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!sum_valid_q[0] || flow_hold[sum_flow_q[0]].count == sum_value_q[0]) &&
      (!sum_valid_q[1] || flow_hold[sum_flow_q[1]].count == sum_value_q[1]) &&
      (!sum_valid_q[2] || flow_hold[sum_flow_q[2]].count == sum_value_q[2]));

  a_waiting_count_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_wait_valid |-> !tail_accept && !stomp_store);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) !count_overflow);

  a_xoff_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !xoff_mismatch);

  a_cap_check_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) cap_check_valid == $past(
      csr_ing_cap_write_valid
  ));

  a_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_overflow);

  // A counted error leaves its report in the same cycle, so no report waits or is dropped. Only
  // the first flit of a head-less run is reported.
  a_report_with_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_guard_err_valid[ING_REPORT_PARITY] == ing_events.parity_error &&
      ing_guard_err_valid[ING_REPORT_MISSING_TAIL] == ing_events.missing_tail &&
      ing_guard_err_valid[ING_REPORT_OVERLENGTH] == ing_events.overlength &&
      ing_guard_err_valid[ING_REPORT_XOFF] == ing_events.discard_xoff &&
      (!ing_guard_err_valid[ING_REPORT_HEADLESS] || ing_events.discard_headless));

endmodule

bind ro_ingress ro_ingress_checker u_ingress_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cfg                       (cfg),
    .xbar_valid                (xbar_valid),
    .xbar_flit                 (xbar_flit),
    .xbar_ready                (xbar_ready),
    .xbar_xoff                 (xbar_xoff),
    .packet_open               (packet_open),
    .packet_drop               (packet_drop),
    .room_for_packet           (buf_room[0]),
    .pending_count             (pending_count_s1),
    .write_request             (write_request_s1),
    .skid_busy                 (skid_valid_s1 || skid_stomp_s1),
    .fbuf_ing_write_stall_s1   (fbuf_ing_write_stall_s1),
    .fbuf_free_count           (fbuf_free_count),
    .ing_fbuf_write_valid_s1   (ing_fbuf_write_valid_s1),
    .ing_fbuf_write_s1         (ing_fbuf_write_s1),
    .ing_sched_lookup_valid_s1 (ing_sched_lookup_valid_s1),
    .ing_sched_arrival_valid_s2(ing_sched_arrival_valid_s2),
    .ing_guard_pkt_in_valid_s1 (ing_guard_pkt_in_valid_s1),
    .ing_guard_pkt_in_s1       (ing_guard_pkt_in_s1),
    .ing_events                (ing_events),
    .ing_guard_err_valid       (ing_guard_err_valid),
    .ing_guard_open_count      (ing_guard_open_count),
    .fbuf_ing_abort_valid      (fbuf_ing_abort_valid),
    .fbuf_ing_abort_flow       (fbuf_ing_abort_flow),
    .count_drain_valid         (count_drain_valid_q),
    .count_drain               (count_drain_q),
    .head_in_slot              (flit_valid_s1 && flit_s1.head),
    .body_in_skid              (skid_valid_s1 && !skid_flit_s1.head),
    .count_in_valid            (count_in_valid_q),
    .count_in_flow             (count_in_flow_q),
    .count_in_len              (count_in_len_q),
    .count_in_select           (count_in_select_q),
    .count_end_select          (count_end_select_q),
    .count_drain_select        (count_drain_select_q),
    .count_in_total            (count_in_total),
    .count_end_valid           (count_end_valid),
    .count_end_flow            (count_end_flow),
    .count_end_total           (count_end_total),
    .count_same_flow           (count_same_flow),
    .drain_same_in             (drain_same_in),
    .drain_same_end            (drain_same_end),
    .tail_accept               (tail_accept),
    .stomp_store               (stomp_store),
    .count_wait_valid          (count_wait_valid_q),
    .slot_valid                (flit_valid_s1),
    .slot_head                 (flit_s1.head),
    .slot_tail                 (flit_s1.tail),
    .slot_stomp                (flit_stomp_s1),
    .skid_valid                (skid_valid_s1),
    .skid_head                 (skid_flit_s1.head),
    .skid_tail                 (skid_flit_s1.tail),
    .skid_stomp                (skid_stomp_s1),
    .write_tail                (write_tail_s1),
    .flow_hold                 (flow_hold),
    .csr_ing_cap_write_valid   (csr_ing_cap_write_valid),
    .cap_check_valid           (cap_check_valid_q),
    .cap_check_flow            (cap_check_flow_q)
);
