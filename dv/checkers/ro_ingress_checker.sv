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
    input pkt_end_t fbuf_pkt_end_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input count_t ing_guard_open_count,
    input logic fbuf_pkt_end_valid_s3,
    input logic fbuf_ing_abort_valid,
    input flow_t fbuf_ing_abort_flow,
    input logic fbuf_drain_end_valid,
    input pkt_in_t fbuf_drain_end,
    input logic head_in_slot,
    input logic body_in_skid,
    input flow_hold_t flow_hold[NUM_FLOWS],
    input logic csr_ing_cap_write_valid,
    input logic cap_check_valid,
    input flow_t cap_check_flow
);

  len_t   packet_limit_q;
  len_t   packet_limit;
  logic   xoff_mismatch;
  logic   cap_overflow;
  logic   count_overflow;
  count_t end_taken;
  count_t drain_taken;
  count_t end_available;
  count_t drain_available;
  flow_t  open_flow_q;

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
      // flits read ahead of their tail in cut-through are still counted
      if (flow_hold[flow].count > count_t'(BUF_FLITS + MAX_PKT_LEN - 1)) begin
        count_overflow = 1'b1;
      end
      if (flow_hold[flow].cap > count_t'(BUF_FLITS)) begin
        cap_overflow = 1'b1;
      end
    end
  end

  // everything taken off one flow in a cycle, with the flits it gains in that cycle
  function automatic count_t taken(input flow_t flow);
    count_t total;
    total = '0;
    if (fbuf_pkt_end_valid_s3 && fbuf_pkt_end_s3.flow == flow) begin
      total = total + count_t'(fbuf_pkt_end_s3.len) - count_t'(fbuf_pkt_end_s3.added);
    end
    if (fbuf_drain_end_valid && fbuf_drain_end.flow == flow) begin
      total = total + count_t'(fbuf_drain_end.len);
    end
    return total;
  endfunction

  function automatic count_t available(input flow_t flow);
    return flow_hold[flow].count +
        ((ing_guard_pkt_in_valid_s1 && ing_guard_pkt_in_s1.flow == flow) ?
        count_t'(ing_guard_pkt_in_s1.len) : '0);
  endfunction

  assign end_taken = taken(fbuf_pkt_end_s3.flow);
  assign drain_taken = taken(fbuf_drain_end.flow);
  assign end_available = available(fbuf_pkt_end_s3.flow);
  assign drain_available = available(fbuf_drain_end.flow);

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
  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_pkt_end_valid_s3 |-> end_available >= end_taken);

  a_drain_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_drain_end_valid |-> drain_available >= drain_taken);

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
    .ing_guard_open_count      (ing_guard_open_count),
    .fbuf_pkt_end_valid_s3     (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3           (fbuf_pkt_end_s3),
    .fbuf_ing_abort_valid      (fbuf_ing_abort_valid),
    .fbuf_ing_abort_flow       (fbuf_ing_abort_flow),
    .fbuf_drain_end_valid      (fbuf_drain_end_valid),
    .fbuf_drain_end            (fbuf_drain_end),
    .head_in_slot              (flit_valid_s1 && flit_s1.head),
    .body_in_skid              (skid_valid_s1 && !skid_flit_s1.head),
    .flow_hold                 (flow_hold),
    .csr_ing_cap_write_valid   (csr_ing_cap_write_valid),
    .cap_check_valid           (cap_check_valid_q),
    .cap_check_flow            (cap_check_flow_q)
);
