module ro_tm_checker
  import ro_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input flow_state_e                 state_stored_q   [NUM_FLOWS],
    input logic                        select_valid_q,
    input flow_t                       select_flow_q,
    input round_t                      rc_q,
    input logic                        service_valid_q,
    input flow_t                       service_flow_q,
    input logic                        service_first_q,
    input logic                        service_phi_bad_q,
    input credit_t                     credit_s2,
    input quantum_t                    phi_s2,
    input logic                        select_phi_bad_s3,
    input quantum_t                    select_quantum_s3,
    input logic                        repair_found_s3,
    input logic                        repair_valid_q,
    input flow_t                       repair_flow_q,
    input quantum_t                    repair_value_q,
    input logic                        phi_write_valid,
    input flow_t                       phi_write_flow,
    input quantum_t                    phi_write_value,
    input logic        [NUM_FLOWS-1:0] held_backlog_q,
    input logic        [NUM_FLOWS-1:0] release_request_q,
    input logic                        charge_s2,
    input flow_t                       charge_flow_s2,
    input credit_t                     charge_credit_s2,
    input len_t                        charge_len_s2,
    input logic                        activate_valid_s2,
    input flow_t                       activate_flow_s2,
    input logic                        requeue_valid_s2,
    input flow_t                       requeue_flow_s2,
    input logic                        append_valid_s2,
    input flow_t                       append_flow_s2,
    input logic                        pop_valid_s2,
    input flow_t                       pop_flow_s2,
    input logic        [NUM_FLOWS-1:0] stale_q,
    input count_t                      free_count,
    input count_t                      queued_count,
    input count_t                      open_count,
    input count_t                      read_count,
    input logic                        fatal_accounting,
    input logic                        link_valid,
    input link_flit_t                  link_flit,
    input logic                        ack_valid,
    input link_ack_t                   ack,
    input logic                        read_issue_s3,
    input logic                        replay_read_s3,
    input logic                        replay_start,
    input logic                        timer_expired,
    input logic                        limit_exceeded,
    input logic                        fatal_link,
    input logic                        replay_broken_s5
);

  // architectural flow state: the selection's own write reaches the stored state a cycle late
  flow_state_e flow_state[NUM_FLOWS];

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      flow_state[flow] = state_stored_q[flow];
    end
    if (select_valid_q) begin
      flow_state[select_flow_q] = FLOW_IN_SERVICE;
    end
  end

  localparam int SumW = COUNT_W + 2;
  localparam int PipeDepth = 3;
  localparam credit_t CreditOne = credit_t'(1);
  localparam credit_t CreditFloor = credit_t'(1 - MAX_PKT_LEN);

  typedef logic [WINDOW_W-1:0] window_t;

  // scheduler bookkeeping
  credit_t stored_credit_q[NUM_FLOWS];
  credit_t stored_phi_q[NUM_FLOWS];
  credit_t table_phi[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] requantized_q;
  logic rewrite_dropped_q;
  logic rewrite_dropped_s2;
  logic rewritten_s2;
  credit_t phi_credit_s2;
  credit_t held_credit_s2;
  logic [NUM_FLOWS-1:0] rewriting;
  logic [NUM_FLOWS-1:0] credit_ok;
  count_t packets_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] membership_ok;
  round_t joined_round_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] waiting_ok;
  logic [SumW-1:0] balance;

  // link sequence as the partner sees it
  seq_t new_seq_q;
  seq_t new_count;
  seq_t oldest_q;
  seq_t oldest_d;
  logic [ACK_CHECK_W-1:0] ack_check;
  logic ack_good;
  seq_t ack_distance;
  logic ack_advance;
  logic nak_taken;
  logic ack_taken;
  window_t acked_count;
  seq_t start_value;
  logic replay_on_q;
  logic replay_on_d;
  seq_t replay_next_q;
  seq_t replay_next_d;
  logic [PipeDepth-1:0] new_pipe_q;
  logic [PipeDepth-1:0] replay_pipe_q;
  seq_t replay_seq_pipe_q[PipeDepth];
  logic link_new;
  logic link_replay;
  logic link_broken_q;
  logic [(1<<SEQ_W)-1:0] sent_valid_q;
  link_flit_t sent_flit_q[1<<SEQ_W];

  // copies of the credit and phi tables at their write ports
  always_ff @(posedge clk) begin
    if (charge_s2) begin
      stored_credit_q[charge_flow_s2] <= charge_credit_s2;
    end
    if (phi_write_valid) begin
      stored_phi_q[phi_write_flow] <= credit_t'({1'b0, phi_write_value});
    end
  end

  // per-flow bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requantized_q <= '0;
      rewrite_dropped_q <= 1'b0;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= '0;
        joined_round_q[flow] <= '0;
      end
    end else begin
      if (activate_valid_s2) begin
        requantized_q[activate_flow_s2]  <= 1'b1;
        joined_round_q[activate_flow_s2] <= rc_q;
      end
      if (requeue_valid_s2) begin
        joined_round_q[requeue_flow_s2] <= rc_q;
      end
      if (charge_s2) begin
        requantized_q[charge_flow_s2] <= rewrite_dropped_s2;
      end
      if (service_first_q) begin
        rewrite_dropped_q <= rewrite_dropped_s2;
      end
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(append_valid_s2 && append_flow_s2 == flow_t'(flow)) -
            count_t'(pop_valid_s2 && pop_flow_s2 == flow_t'(flow));
      end
    end
  end

  // a phi read back damaged is replaced by the configured quantum, as phi and as credit
  assign rewritten_s2 = service_first_q && select_phi_bad_s3;
  assign rewrite_dropped_s2 = service_first_q ? select_phi_bad_s3 && !repair_found_s3 :
                              rewrite_dropped_q;
  assign phi_credit_s2 = credit_t'({1'b0, rewritten_s2 ? select_quantum_s3 : phi_s2});
  assign held_credit_s2 = rewritten_s2 ? phi_credit_s2 : credit_s2;

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      logic in_service;
      in_service = service_valid_q && service_flow_q == flow_t'(flow);
      table_phi[flow] = stored_phi_q[flow];
      if (repair_valid_q && repair_flow_q == flow_t'(flow)) begin
        table_phi[flow] = credit_t'({1'b0, repair_value_q});
      end
      rewriting[flow] = in_service && (rewritten_s2 || (!service_first_q && service_phi_bad_q));
      credit_ok[flow] = stale_q[flow] || rewriting[flow] || (stored_credit_q[flow] >= CreditOne &&
          (requantized_q[flow] || stored_credit_q[flow] <= table_phi[flow]));
      if (flow_state[flow] == FLOW_QUARANTINED) begin
        membership_ok[flow] = !in_service && held_backlog_q[flow] == (packets_q[flow] != '0);
      end else begin
        membership_ok[flow] =
            (flow_state[flow] == FLOW_QUEUED) == (packets_q[flow] != '0 && !in_service) &&
            (flow_state[flow] == FLOW_IN_SERVICE) == in_service &&
            !held_backlog_q[flow] && !release_request_q[flow];
      end
      waiting_ok[flow] = flow_state[flow] != FLOW_QUEUED ||
          round_t'(rc_q - joined_round_q[flow]) < round_t'(NUM_LISTS);
    end
  end

  assign balance = SumW'(free_count) + SumW'(queued_count) + SumW'(open_count) - SumW'(read_count);

  // acknowledges taken, counted against the flits on the link
  ro_crc8 #(
      .MESSAGE_W(SEQ_W + 1)
  ) u_ack_crc (
      .message({ack.nak, ack.seq}),
      .crc    (ack_check)
  );

  assign link_new = new_pipe_q[PipeDepth-1];
  assign link_replay = replay_pipe_q[PipeDepth-1];
  assign new_count = new_seq_q + seq_t'(link_new);

  assign ack_good = ack_valid && ack.check == ack_check;
  assign ack_distance = ack.seq - oldest_q;
  assign ack_advance = ack_good && !ack.nak && ack_distance < seq_t'(new_count - oldest_q);
  assign nak_taken = ack_good && ack.nak && ack_distance <= seq_t'(new_count - oldest_q);
  assign ack_taken = ack_advance || nak_taken;
  assign acked_count = window_t'(ack_distance) + window_t'(ack_advance);
  assign oldest_d = ack_taken ? oldest_q + seq_t'(acked_count) : oldest_q;
  assign start_value = nak_taken && ack.seq != new_count ? ack.seq : oldest_q;

  // replay pointer at the read, carried to the link
  always_comb begin
    replay_next_d = replay_next_q;
    if (replay_start) begin
      replay_next_d = start_value;
    end else if (replay_on_q && ack_taken &&
                 acked_count > window_t'(seq_t'(replay_next_q - oldest_q))) begin
      replay_next_d = oldest_d;
    end else if (replay_read_s3) begin
      replay_next_d = replay_next_q + seq_t'(1);
    end
  end

  assign replay_on_d = replay_start || (replay_on_q && replay_next_d != new_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_seq_q <= '0;
      oldest_q <= '0;
      replay_on_q <= 1'b0;
      replay_next_q <= '0;
      new_pipe_q <= '0;
      replay_pipe_q <= '0;
      link_broken_q <= 1'b0;
      sent_valid_q <= '0;
    end else begin
      new_seq_q <= new_count;
      oldest_q <= oldest_d;
      replay_on_q <= replay_on_d;
      replay_next_q <= replay_next_d;
      new_pipe_q <= {new_pipe_q[PipeDepth-2:0], read_issue_s3};
      replay_pipe_q <= {replay_pipe_q[PipeDepth-2:0], replay_read_s3};
      link_broken_q <= replay_broken_s5;
      if (link_new) begin
        sent_valid_q[link_flit.seq] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    replay_seq_pipe_q[0] <= replay_next_q;
    for (int stage = 1; stage < PipeDepth; stage++) begin
      replay_seq_pipe_q[stage] <= replay_seq_pipe_q[stage-1];
    end
    if (link_new) begin
      sent_flit_q[link_flit.seq] <= link_flit;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // credit bound
  a_top_credit_in_service :
  assert property (service_valid_q |->
                   held_credit_s2 >= CreditOne && held_credit_s2 <= phi_credit_s2);
  a_top_credit_spent :
  assert property (charge_s2 |-> held_credit_s2 - credit_t'({1'b0, charge_len_s2}) >= CreditFloor);
  a_top_credit_charged :
  assert property (charge_s2 |->
                   charge_credit_s2 >= CreditOne && charge_credit_s2 <= phi_credit_s2);
  a_top_credit_stored :
  assert property (&credit_ok);

  // list membership follows the backlog, held flows keep theirs aside
  a_top_membership :
  assert property (&membership_ok);
  a_top_select_queued :
  assert property (select_valid_q |-> state_stored_q[select_flow_q] == FLOW_QUEUED);

  // buffer accounting
  a_top_balance :
  assert property (balance == SumW'(BUF_FLITS));
  a_top_no_fatal :
  assert property (!fatal_accounting);

  // a queued flow is served before the round counter passes its list
  a_top_served_in_q_rounds :
  assert property (&waiting_ok);

  // every read reaches the link, new flits numbered in turn
  a_top_link_from_reads :
  assert property (link_valid == (link_new || link_replay) && !(link_new && link_replay));
  a_top_link_new_seq :
  assert property (link_new |-> link_flit.seq == new_seq_q);

  // a replay starts on a NAK or the timer, from the NAK's number or the oldest flit
  a_top_replay_cause :
  assert property (replay_start |-> (nak_taken && ack.seq != new_count) || timer_expired);
  a_top_replay_on_nak :
  assert property (nak_taken && ack.seq != new_count && !fatal_link && !limit_exceeded |->
                   replay_start);

  // replayed flits in order from the start, each unacknowledged when it is read
  a_top_replay_read :
  assert property (replay_read_s3 |->
                   replay_on_q && seq_t'(replay_next_q - oldest_q) < seq_t'(new_count - oldest_q));
  a_top_replay_seq :
  assert property (link_replay |-> link_flit.seq == replay_seq_pipe_q[PipeDepth-1]);

  // a replayed flit is its first transmission, unless its copy could not be corrected
  a_top_replay_copy :
  assert property (link_replay && !link_broken_q |->
                   sent_valid_q[link_flit.seq] && link_flit == sent_flit_q[link_flit.seq]);

endmodule

bind ro_tm ro_tm_checker u_tm_checker (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .state_stored_q   (u_ebrr.state_q),
    .select_valid_q   (u_ebrr.select_valid_q),
    .select_flow_q    (u_ebrr.select_flow_q),
    .rc_q             (u_ebrr.rc_q),
    .service_valid_q  (u_ebrr.service_valid_q),
    .service_flow_q   (u_ebrr.service_flow_q),
    .service_first_q  (u_ebrr.service_first_q),
    .service_phi_bad_q(u_ebrr.service_phi_bad_q),
    .credit_s2        (u_ebrr.credit_s2),
    .phi_s2           (u_ebrr.phi_s2),
    .select_phi_bad_s3(flowtab_ebrr_select_phi_bad_s3),
    .select_quantum_s3(flowtab_ebrr_select_quantum_s3),
    .repair_found_s3  (u_flowtab.repair_found_s3),
    .repair_valid_q   (u_flowtab.repair_valid_q),
    .repair_flow_q    (u_flowtab.repair_flow_q),
    .repair_value_q   (u_flowtab.repair_value_q),
    .phi_write_valid  (u_flowtab.phi_write_valid),
    .phi_write_flow   (u_flowtab.phi_write_flow),
    .phi_write_value  (u_flowtab.phi_write_value),
    .held_backlog_q   (u_ebrr.held_backlog_q),
    .release_request_q(u_ebrr.release_request_q),
    .charge_s2        (u_ebrr.charge_s2),
    .charge_flow_s2   (ebrr_flowtab_charge_flow_s2),
    .charge_credit_s2 (ebrr_flowtab_charge_credit_s2),
    .charge_len_s2    (fbuf_pkt_end_s3.len),
    .activate_valid_s2(ebrr_flowtab_activate_valid_s2),
    .activate_flow_s2 (ebrr_flowtab_activate_flow_s2),
    .requeue_valid_s2 (ebrr_alist_requeue_valid_s2),
    .requeue_flow_s2  (ebrr_alist_requeue_flow_s2),
    .append_valid_s2  (sched_fbuf_append_valid_s2),
    .append_flow_s2   (sched_fbuf_append_s2.flow),
    .pop_valid_s2     (sched_fbuf_pop_valid_s2),
    .pop_flow_s2      (sched_fbuf_pop_flow_s2),
    .stale_q          (u_flowtab.stale_q),
    .free_count       (fbuf_free_count),
    .queued_count     (u_guard.queued_total_q),
    .open_count       (ing_guard_open_count),
    .read_count       (fbuf_guard_read_count),
    .fatal_accounting (guard_csr_fatal_accounting),
    .link_valid       (link_valid),
    .link_flit        (link_flit),
    .ack_valid        (ack_valid),
    .ack              (ack),
    .read_issue_s3    (fbuf_egr_read_issue_s3),
    .replay_read_s3   (u_egress.replay_read_s3),
    .replay_start     (u_egress.replay_start),
    .timer_expired    (u_egress.timer_expired),
    .limit_exceeded   (u_egress.limit_exceeded),
    .fatal_link       (u_egress.fatal_q),
    .replay_broken_s5 (u_egress.replay_valid_s5_q && u_egress.replay_broken_s5_q)
);
