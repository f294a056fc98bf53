// outputs that no assertion reads stay open
/* verilator lint_off UNUSEDSIGNAL */
module ro_formal_fbuf
  import ro_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input csr_cfg_t                 cfg,
    input logic                     xbar_valid,
    input logic     [NUM_WORDS-1:0] xbar_parity,
    input logic                     xbar_head,
    input logic                     xbar_tail,
    input flow_t                    xbar_flow,
    input logic                     cap_write_valid,
    input flow_t                    cap_write_flow,
    input count_t                   cap_write_value,
    input flow_t                    cap_read_flow,
    input logic                     pop_valid_s2,
    input flow_t                    pop_flow_s2,
    input queue_head_t              dequeue_head_s2,
    input logic                     dequeue_appended_s2,
    input flow_t                    ahead_flow_s2,
    input flow_t                    activate_flow_s2,
    input flow_t                    requeue_flow_s2,
    input flow_t                    release_flow_s2,
    input logic                     read_ok,
    input logic                     sched_err_valid,
    input err_report_t              sched_err,
    input logic                     egr_err_valid,
    input err_report_t              egr_err,
    input logic                     log_pop,
    input logic                     log_clear_overflow
);

  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  xbar_flit_t xbar_flit;
  logic xbar_ready;
  logic [NUM_FLOWS-1:0] xbar_xoff;

  // ingress and buffer
  logic ing_fbuf_write_valid_s1;
  buf_write_t ing_fbuf_write_s1;
  addr_t fbuf_ing_write_addr_s1;
  logic fbuf_ing_write_stall_s1;
  count_t fbuf_free_count;
  logic ing_sched_lookup_valid_s1;
  flow_t ing_sched_lookup_flow_s1;
  logic ing_sched_arrival_valid_s2;
  arrival_t ing_sched_arrival_s2;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  count_t ing_guard_open_count;
  logic fbuf_ing_abort_valid;
  flow_t fbuf_ing_abort_flow;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;
  count_t ing_csr_cap_read_value;

  // scheduler side
  logic sched_fbuf_append_valid_s2;
  pq_append_t sched_fbuf_append_s2;
  logic fbuf_sched_pop_last_s2;
  queue_head_t fbuf_alist_ahead_head_s2;
  queue_head_t fbuf_alist_activate_head_s2;
  queue_head_t fbuf_alist_requeue_head_s2;
  logic fbuf_sched_need_s2;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;

  // egress side and guard
  logic fbuf_egr_read_issue_s3;
  logic fbuf_egr_flit_valid_s5;
  buf_flit_t fbuf_egr_flit_s5;
  count_t fbuf_guard_read_count;
  logic fbuf_guard_starved;
  logic guard_fbuf_stall_stomp;
  logic [NUM_ING_REPORTS-1:0] ing_guard_err_valid;
  err_report_t [NUM_ING_REPORTS-1:0] ing_guard_err;
  logic [NUM_FBUF_REPORTS-1:0] fbuf_guard_err_valid;
  err_report_t [NUM_FBUF_REPORTS-1:0] fbuf_guard_err;
  tm_events_t ing_events;
  tm_events_t fbuf_events;
  tm_events_t guard_events;
  logic guard_csr_log_valid;
  err_report_t guard_csr_log_entry;
  logic [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count;
  logic guard_csr_log_overflow;
  logic guard_csr_fatal_accounting;

  // shadow state
  count_t packets_q[NUM_FLOWS];
  logic pop_ok;
  count_t packets_joined_s2;
  logic engine_busy_q;
  flow_t engine_flow_q;
  logic engine_active_q;
  flow_t engine_flow;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // crossbar, payload held at zero and a flit held until it is taken
  assign xbar_flit = '{
          data: '0,
          parity: xbar_parity,
          head: xbar_head,
          tail: xbar_tail,
          flow : xbar_flow
      };

  logic held_q;
  logic [NUM_WORDS+FLOW_W+1:0] held_control_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= xbar_valid && !xbar_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_control_q <= {xbar_parity, xbar_head, xbar_tail, xbar_flow};
  end

  always_comb begin
    if (held_q) begin
      assume (xbar_valid);
      assume ({xbar_parity, xbar_head, xbar_tail, xbar_flow} == held_control_q);
    end
  end

  // the scheduler appends every arrival as it comes
  assign sched_fbuf_append_valid_s2 = ing_sched_arrival_valid_s2;
  assign sched_fbuf_append_s2 = pq_append_t'{
          flow : ing_sched_arrival_s2.flow,
          head_addr: ing_sched_arrival_s2.head_addr,
          single: ing_sched_arrival_s2.single
      };

  // the scheduler pops a flow with a packet when the engine needs one, with its queue state
  assign packets_joined_s2 = packets_q[pop_flow_s2] +
      count_t'(sched_fbuf_append_valid_s2 && sched_fbuf_append_s2.flow == pop_flow_s2);

  always_comb begin
    if (rst_n) begin
      assume (pop_ok);
    end
  end

  ro_ingress u_ingress (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .xbar_valid                (xbar_valid),
      .xbar_flit                 (xbar_flit),
      .xbar_ready                (xbar_ready),
      .xbar_xoff                 (xbar_xoff),
      .ing_fbuf_write_valid_s1   (ing_fbuf_write_valid_s1),
      .ing_fbuf_write_s1         (ing_fbuf_write_s1),
      .fbuf_ing_write_addr_s1    (fbuf_ing_write_addr_s1),
      .fbuf_ing_write_stall_s1   (fbuf_ing_write_stall_s1),
      .fbuf_free_count           (fbuf_free_count),
      .ing_sched_lookup_valid_s1 (ing_sched_lookup_valid_s1),
      .ing_sched_lookup_flow_s1  (ing_sched_lookup_flow_s1),
      .ing_sched_arrival_valid_s2(ing_sched_arrival_valid_s2),
      .ing_sched_arrival_s2      (ing_sched_arrival_s2),
      .fbuf_pkt_end_valid_s3     (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3           (fbuf_pkt_end_s3),
      .fbuf_ing_abort_valid      (fbuf_ing_abort_valid),
      .fbuf_ing_abort_flow       (fbuf_ing_abort_flow),
      .fbuf_drain_end_valid      (fbuf_drain_end_valid),
      .fbuf_drain_end            (fbuf_drain_end),
      .ing_guard_pkt_in_valid_s1 (ing_guard_pkt_in_valid_s1),
      .ing_guard_pkt_in_s1       (ing_guard_pkt_in_s1),
      .ing_guard_open_count      (ing_guard_open_count),
      .ing_guard_err_valid       (ing_guard_err_valid),
      .ing_guard_err             (ing_guard_err),
      .ing_events                (ing_events),
      .csr_ing_cap_write_valid   (cap_write_valid),
      .csr_ing_cap_write_flow    (cap_write_flow),
      .csr_ing_cap_write_value   (cap_write_value),
      .csr_ing_cap_read_flow     (cap_read_flow),
      .ing_csr_cap_read_value    (ing_csr_cap_read_value)
  );

  ro_fbuf u_fbuf (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .cfg                           (cfg),
      .ing_fbuf_write_valid_s1       (ing_fbuf_write_valid_s1),
      .ing_fbuf_write_s1             (ing_fbuf_write_s1),
      .fbuf_ing_write_addr_s1        (fbuf_ing_write_addr_s1),
      .fbuf_ing_write_stall_s1       (fbuf_ing_write_stall_s1),
      .fbuf_free_count               (fbuf_free_count),
      .sched_fbuf_append_valid_s2    (sched_fbuf_append_valid_s2),
      .sched_fbuf_append_s2          (sched_fbuf_append_s2),
      .sched_fbuf_pop_valid_s2       (pop_valid_s2),
      .sched_fbuf_pop_flow_s2        (pop_flow_s2),
      .fbuf_sched_pop_last_s2        (fbuf_sched_pop_last_s2),
      .alist_fbuf_ahead_flow_s2      (ahead_flow_s2),
      .ebrr_fbuf_activate_flow_s2    (activate_flow_s2),
      .ebrr_fbuf_requeue_flow_s2     (requeue_flow_s2),
      .ebrr_fbuf_release_flow_s2     (release_flow_s2),
      .fbuf_alist_ahead_head_s2      (fbuf_alist_ahead_head_s2),
      .fbuf_alist_activate_head_s2   (fbuf_alist_activate_head_s2),
      .fbuf_alist_requeue_head_s2    (fbuf_alist_requeue_head_s2),
      .alist_fbuf_dequeue_head_s2    (dequeue_head_s2),
      .alist_fbuf_dequeue_appended_s2(dequeue_appended_s2),
      .fbuf_sched_need_s2            (fbuf_sched_need_s2),
      .egr_fbuf_read_ok              (read_ok),
      .fbuf_egr_read_issue_s3        (fbuf_egr_read_issue_s3),
      .fbuf_pkt_end_valid_s3         (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3               (fbuf_pkt_end_s3),
      .fbuf_guard_read_count         (fbuf_guard_read_count),
      .fbuf_ing_abort_valid          (fbuf_ing_abort_valid),
      .fbuf_ing_abort_flow           (fbuf_ing_abort_flow),
      .fbuf_drain_end_valid          (fbuf_drain_end_valid),
      .fbuf_drain_end                (fbuf_drain_end),
      .fbuf_guard_starved            (fbuf_guard_starved),
      .guard_fbuf_stall_stomp        (guard_fbuf_stall_stomp),
      .fbuf_egr_flit_valid_s5        (fbuf_egr_flit_valid_s5),
      .fbuf_egr_flit_s5              (fbuf_egr_flit_s5),
      .fbuf_guard_err_valid          (fbuf_guard_err_valid),
      .fbuf_guard_err                (fbuf_guard_err),
      .fbuf_events                   (fbuf_events)
  );

  ro_guard u_guard (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .fbuf_free_count             (fbuf_free_count),
      .fbuf_guard_read_count       (fbuf_guard_read_count),
      .ing_guard_open_count        (ing_guard_open_count),
      .ing_guard_pkt_in_valid_s1   (ing_guard_pkt_in_valid_s1),
      .ing_guard_pkt_in_s1         (ing_guard_pkt_in_s1),
      .fbuf_pkt_end_valid_s3       (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3             (fbuf_pkt_end_s3),
      .fbuf_drain_end_valid        (fbuf_drain_end_valid),
      .fbuf_drain_end              (fbuf_drain_end),
      .fbuf_guard_starved          (fbuf_guard_starved),
      .guard_fbuf_stall_stomp      (guard_fbuf_stall_stomp),
      .ing_guard_err_valid         (ing_guard_err_valid),
      .ing_guard_err               (ing_guard_err),
      .fbuf_guard_err_valid        (fbuf_guard_err_valid),
      .fbuf_guard_err              (fbuf_guard_err),
      .sched_guard_err_valid       (sched_err_valid),
      .sched_guard_err             (sched_err),
      .egr_guard_err_valid         (egr_err_valid),
      .egr_guard_err               (egr_err),
      .guard_csr_log_valid         (guard_csr_log_valid),
      .guard_csr_log_entry         (guard_csr_log_entry),
      .guard_csr_log_count         (guard_csr_log_count),
      .guard_csr_log_overflow      (guard_csr_log_overflow),
      .csr_guard_log_pop           (log_pop),
      .csr_guard_log_clear_overflow(log_clear_overflow),
      .guard_csr_fatal_accounting  (guard_csr_fatal_accounting),
      .guard_events                (guard_events)
  );

  // the accounting balance
  ro_formal_accounting u_formal_accounting (
      .rst_n           (rst_n),
      .free_count      (fbuf_free_count),
      .queued_count    (u_guard.queued_total_q),
      .open_count      (ing_guard_open_count),
      .read_count      (fbuf_guard_read_count),
      .fatal_accounting(guard_csr_fatal_accounting)
  );

  // what the scheduler proofs assume of the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy_q <= 1'b0;
      engine_flow_q <= '0;
    end else if (pop_valid_s2) begin
      engine_busy_q <= 1'b1;
      engine_flow_q <= pop_flow_s2;
    end else if (fbuf_pkt_end_valid_s3) begin
      engine_busy_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_fbuf_engine :
      assert (engine_busy_q == engine_active_q && (!engine_busy_q || engine_flow_q == engine_flow));
    end
  end

  always_comb begin
    if (rst_n) begin
      a_fbuf_need :
      assert (fbuf_sched_need_s2 == (!engine_busy_q || fbuf_pkt_end_valid_s3));
    end
  end

  always_comb begin
    if (rst_n && fbuf_pkt_end_valid_s3) begin
      a_fbuf_pkt_end :
      assert (engine_busy_q && fbuf_pkt_end_s3.flow == engine_flow_q &&
              fbuf_pkt_end_s3.len >= len_t'(1) && fbuf_pkt_end_s3.len <= len_t'(MAX_PKT_LEN));
    end
  end

  always_comb begin
    if (rst_n && pop_valid_s2) begin
      a_fbuf_pop_last :
      assert (fbuf_sched_pop_last_s2 == (packets_joined_s2 == count_t'(1)));
    end
  end

  // The harness reads these internal signals. Their names are kept to this list, so
  // that a change of the buffer or intake RTL touches the harness in one place.
  assign engine_active_q = u_fbuf.u_read.active_q;
  assign engine_flow = u_fbuf.u_read.flow_q;

  ro_formal_buffer #(
      .WHOLE_DESIGN(1'b0)
  ) u_formal_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .free_count          (fbuf_free_count),
      .queued_count        (u_guard.queued_total_q),
      .open_count          (ing_guard_open_count),
      .read_count          (fbuf_guard_read_count),
      .free_map_q          (u_fbuf.u_alloc.free_map_q),
      .first_q             (u_fbuf.u_alloc.first_q),
      .first_valid_q       (u_fbuf.u_alloc.first_valid_q),
      .write_valid_s1      (ing_fbuf_write_valid_s1),
      .write_addr_s1       (fbuf_ing_write_addr_s1),
      .write_head_s1       (ing_fbuf_write_s1.head),
      .write_tail_s1       (ing_fbuf_write_s1.tail),
      .write_poison_s1     (ing_fbuf_write_s1.poison),
      .pkt_in_valid_s1     (ing_guard_pkt_in_valid_s1),
      .abort_valid         (fbuf_ing_abort_valid),
      .xbar_ready          (xbar_ready),
      .xbar_head           (u_ingress.xbar_head),
      .intake_len_q        (u_ingress.intake_len_q),
      .intake_state_q      (u_ingress.intake_state_q),
      .slot_load           (u_ingress.slot_load),
      .skid_load           (u_ingress.skid_load),
      .skid_busy_now       (u_ingress.skid_busy_now),
      .flit_valid_s1       (u_ingress.flit_valid_s1),
      .flit_stomp_s1       (u_ingress.flit_stomp_s1),
      .flit_head_s1        (u_ingress.flit_s1.head),
      .flit_tail_s1        (u_ingress.flit_s1.tail),
      .skid_valid_s1       (u_ingress.skid_valid_s1),
      .skid_stomp_s1       (u_ingress.skid_stomp_s1),
      .skid_head_s1        (u_ingress.skid_flit_s1.head),
      .skid_tail_s1        (u_ingress.skid_flit_s1.tail),
      .next_valid_q        (u_fbuf.u_link.next_valid_q),
      .link_entry          (u_fbuf.u_link.u_next.g_slice[0].entries),
      .link_open_last_q    (u_fbuf.u_link.open_last_q),
      .link_open_q         (u_fbuf.u_link.open_q),
      .arrival_valid_s2    (ing_sched_arrival_valid_s2),
      .arrival_s2          (ing_sched_arrival_s2),
      .append_valid_s2     (sched_fbuf_append_valid_s2),
      .append_s2           (sched_fbuf_append_s2),
      .pop_valid_s2        (pop_valid_s2),
      .pop_flow_s2         (pop_flow_s2),
      .grant_s2            (u_fbuf.grant_s2),
      .need_s2             (fbuf_sched_need_s2),
      .dequeue_head_s2     (dequeue_head_s2),
      .dequeue_appended_s2 (dequeue_appended_s2),
      .ahead_flow_s2       (ahead_flow_s2),
      .ahead_head_s2       (fbuf_alist_ahead_head_s2),
      .activate_valid_s2   (1'b0),
      .activate_flow_s2    (activate_flow_s2),
      .activate_head_s2    (fbuf_alist_activate_head_s2),
      .requeue_valid_s2    (1'b0),
      .requeue_flow_s2     (requeue_flow_s2),
      .requeue_head_s2     (fbuf_alist_requeue_head_s2),
      .release_flow_s2     (release_flow_s2),
      .pq_empty_q          (u_fbuf.u_pq.empty_q),
      .pq_one_q            (u_fbuf.u_pq.one_q),
      .pq_clear_valid_q    (u_fbuf.u_pq.clear_valid_q),
      .pq_clear_flow_q     (u_fbuf.u_pq.clear_flow_q),
      .pq_pending_valid_q  (u_fbuf.u_pq.pending_valid_q),
      .pq_pending_flow_q   (u_fbuf.u_pq.pending_flow_q),
      .pq_pending_addr_q   (u_fbuf.u_pq.pending_addr_q),
      .pq_head             (u_fbuf.u_pq.u_head.g_slice[0].entries),
      .pq_tail             (u_fbuf.u_pq.u_tail.g_slice[0].entries),
      .pq_link             (u_fbuf.u_pq.u_pkt_link.g_slice[0].entries),
      .lists_packets_q     (packets_q),
      .contract_packets_q  (packets_q),
      .list_occupied_q     ('0),
      .list_head_q         ('{default: '0}),
      .list_head_queue_q   ('{default: '0}),
      .engine_active_q     (engine_active_q),
      .engine_flow_q       (engine_flow),
      .engine_ready_q      (u_fbuf.u_read.ready_q),
      .engine_addr_q       (u_fbuf.u_read.current_addr_q),
      .engine_last_q       (u_fbuf.u_read.current_last_q),
      .engine_count_q      (u_fbuf.u_read.count_q),
      .engine_ecc_stop_q   (u_fbuf.u_read.ecc_stop_q),
      .buffer_open_q       (u_fbuf.u_read.buffer_open_q),
      .open_head_q         (u_fbuf.u_read.open_head_q),
      .service_open_q      (u_fbuf.u_read.service_open_q),
      .ram_read_s3         (u_fbuf.ram_read_s3),
      .read_addr_s3        (u_fbuf.read_addr_s3),
      .read_valid_s4       (u_fbuf.read_valid_s4),
      .read_last_s4        (u_fbuf.last_s4),
      .read_added_s4       (u_fbuf.read_info_s4.added),
      .drain_active_q      (u_fbuf.u_drain.active_q),
      .drain_addr_q        (u_fbuf.u_drain.addr_q),
      .drain_count_q       (u_fbuf.u_drain.count_q),
      .drain_pending_q     (u_fbuf.u_drain.pending_q),
      .drain_pending_addr_q(u_fbuf.u_drain.pending_addr_q),
      .drain_end_valid_q   (u_fbuf.u_drain.end_valid_q),
      .drain_end_len_q     (u_fbuf.u_drain.end_q.len),
      .drain_unreported_q  (u_fbuf.u_drain.unreported_q),
      .drain_free_valid    (u_fbuf.drain_free_valid),
      .drain_free_addr     (u_fbuf.drain_free_addr),
      .packets_q           (packets_q),
      .pop_ok              (pop_ok)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
