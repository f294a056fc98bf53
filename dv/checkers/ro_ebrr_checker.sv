module ro_ebrr_checker
  import ro_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input flow_state_e                 state_stored_q         [NUM_FLOWS],
    input logic                        arrival_valid,
    input flow_t                       arrival_flow,
    input logic                        arrival_idle_q,
    input logic                        select_valid_q,
    input flow_t                       select_flow_q,
    input logic                        service_valid_q,
    input flow_t                       service_flow_q,
    input credit_t                     credit_s2,
    input quantum_t                    phi_s2,
    input logic                        charge_s2,
    input logic                        charge_init_s2,
    input logic                        phi_bad_s2,
    input credit_t                     charge_credit_s2,
    input logic        [NUM_LISTS-1:0] charge_positive_s2,
    input logic                        fbuf_pkt_end_valid_s3,
    input pkt_end_t                    fbuf_pkt_end_s3,
    input logic                        fbuf_sched_need_s2,
    input logic                        sched_fbuf_pop_valid_s2,
    input logic                        activate_valid,
    input flow_t                       activate_flow,
    input list_t                       activate_list,
    input logic                        requeue_valid,
    input flow_t                       requeue_flow,
    input list_t                       requeue_list,
    input logic                        dequeue_valid,
    input list_t                       dequeue_list,
    input flow_t                       dequeue_flow,
    input logic        [NUM_LISTS-1:0] occupied,
    input logic                        release_valid,
    input flow_t                       release_flow,
    input logic                        release_queued,
    input logic                        held_valid,
    input flow_t                       held_flow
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

  localparam int CountW = FLOW_W + 1;

  typedef logic [CountW-1:0] count_t;

  // shadow list membership, kept from the list commands alone
  logic [NUM_FLOWS-1:0] member_q;
  list_t member_list_q[NUM_FLOWS];
  count_t list_count_q[NUM_LISTS];

  logic [NUM_FLOWS-1:0] queued;
  logic [NUM_FLOWS-1:0] in_service;
  count_t member_total;
  count_t queued_total;
  logic [NUM_LISTS-1:0] shadow_occupied;

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      queued[flow] = flow_state[flow] == FLOW_QUEUED;
      in_service[flow] = flow_state[flow] == FLOW_IN_SERVICE;
    end
    member_total = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      member_total = member_total + list_count_q[list];
      shadow_occupied[list] = list_count_q[list] != '0;
    end
    queued_total = count_t'($countones(queued));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        member_list_q[flow] <= '0;
      end
      for (int list = 0; list < NUM_LISTS; list++) begin
        list_count_q[list] <= '0;
      end
    end else begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        list_count_q[list] <= list_count_q[list] +
            count_t'(activate_valid && activate_list == list_t'(list)) +
            count_t'(requeue_valid && requeue_list == list_t'(list)) -
            count_t'(dequeue_valid && dequeue_list == list_t'(list));
      end
      if (activate_valid) begin
        member_q[activate_flow] <= 1'b1;
        member_list_q[activate_flow] <= activate_list;
      end
      if (requeue_valid) begin
        member_q[requeue_flow] <= 1'b1;
        member_list_q[requeue_flow] <= requeue_list;
      end
      // a flow passed straight through leaves in the cycle it joins
      if (dequeue_valid) begin
        member_q[dequeue_flow] <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the state looked up in s1 is the stored state in s2
  a_arrival_idle :
  assert property (arrival_valid |-> arrival_idle_q == (state_stored_q[arrival_flow] == FLOW_IDLE));

  // Lemma 1 for the flow in service and for every credit written
  a_credit_in_service :
  assert property (service_valid_q && !phi_bad_s2 |-> credit_s2 <= $signed(
      {1'b0, phi_s2}
  ) && credit_s2 >= credit_t'(1));
  a_credit_after_packet :
  assert property (charge_s2 && !charge_init_s2 |-> credit_s2 - $signed(
      {1'b0, fbuf_pkt_end_s3.len}
  ) >= -(MAX_PKT_LEN - 1));
  a_credit_written :
  assert property (charge_s2 && !phi_bad_s2 |-> charge_credit_s2 >= credit_t'(1) &&
                   charge_credit_s2 <= $signed(
      {1'b0, phi_s2}
  ));
  a_init_credit_written :
  assert property (charge_init_s2 |-> charge_credit_s2 >= credit_t'(QUANTUM_MIN));
  a_rounds_in_range :
  assert property (charge_s2 && !charge_init_s2 |-> |charge_positive_s2);

  // list membership
  a_queued_in_one_list :
  assert property (queued == member_q);
  a_list_counts :
  assert property (queued_total == member_total);
  a_occupancy :
  assert property (occupied == shadow_occupied);
  a_activate_not_member :
  assert property (activate_valid |-> !member_q[activate_flow]);
  a_requeue_not_member :
  assert property (requeue_valid |-> !member_q[requeue_flow]);
  a_dequeue_member :
  assert property (dequeue_valid |->
                   (member_q[dequeue_flow] && member_list_q[dequeue_flow] == dequeue_list) ||
                   (activate_valid && activate_flow == dequeue_flow &&
                    activate_list == dequeue_list) ||
                   (requeue_valid && requeue_flow == dequeue_flow && requeue_list == dequeue_list));

  // quarantine
  a_release_of_held :
  assert property (release_valid |-> flow_state[release_flow] == FLOW_QUARANTINED);
  a_release_enqueues :
  assert property (release_valid && release_queued |->
                   (activate_valid && activate_flow == release_flow) ||
                   (requeue_valid && requeue_flow == release_flow));
  a_held_shown :
  assert property (held_valid |-> flow_state[held_flow] == FLOW_QUARANTINED);
  a_held_not_listed :
  assert property (held_valid |-> !member_q[held_flow]);

  // service
  a_one_in_service :
  assert property ($countones(in_service) == int'(service_valid_q));
  a_service_state :
  assert property (service_valid_q |-> in_service[service_flow_q]);
  a_pop_needs_need :
  assert property (sched_fbuf_pop_valid_s2 |-> fbuf_sched_need_s2);
  a_end_of_service :
  assert property (fbuf_pkt_end_valid_s3 |-> service_valid_q &&
                   fbuf_pkt_end_s3.flow == service_flow_q);
  a_need_ends_service :
  assert property (service_valid_q && fbuf_sched_need_s2 |-> charge_s2);
  a_packet_length :
  assert property (fbuf_pkt_end_valid_s3 |->
                   fbuf_pkt_end_s3.len >= len_t'(1) && fbuf_pkt_end_s3.len <= len_t'(MAX_PKT_LEN));

endmodule

bind ro_ebrr ro_ebrr_checker u_ebrr_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_stored_q         (state_q),
    .arrival_valid          (ing_sched_arrival_valid_s2),
    .arrival_flow           (ing_sched_arrival_s2.flow),
    .arrival_idle_q         (arrival_idle_q),
    .select_valid_q         (select_valid_q),
    .select_flow_q          (select_flow_q),
    .service_valid_q        (service_valid_q),
    .service_flow_q         (service_flow_q),
    .credit_s2              (credit_s2),
    .phi_s2                 (phi_s2),
    .charge_s2              (charge_s2),
    .charge_init_s2         (charge_init_s2),
    .phi_bad_s2             (phi_bad_s2),
    .charge_credit_s2       (ebrr_flowtab_charge_credit_s2),
    .charge_positive_s2     (charge_positive_s2),
    .fbuf_pkt_end_valid_s3  (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3        (fbuf_pkt_end_s3),
    .fbuf_sched_need_s2     (fbuf_sched_need_s2),
    .sched_fbuf_pop_valid_s2(sched_fbuf_pop_valid_s2),
    .activate_valid         (ebrr_alist_activate_valid_s2),
    .activate_flow          (ebrr_alist_activate_flow_s2),
    .activate_list          (ebrr_alist_activate_list_s2),
    .requeue_valid          (ebrr_alist_requeue_valid_s2),
    .requeue_flow           (ebrr_alist_requeue_flow_s2),
    .requeue_list           (ebrr_alist_requeue_list_s2),
    .dequeue_valid          (ebrr_alist_dequeue_valid_s2),
    .dequeue_list           (ebrr_alist_dequeue_list_s2),
    .dequeue_flow           (alist_ebrr_dequeue_flow_s2),
    .occupied               (alist_ebrr_occupied),
    .release_valid          (ebrr_flowtab_release_valid_s2),
    .release_flow           (ebrr_flowtab_release_flow_s2),
    .release_queued         (ebrr_flowtab_release_queued_s2),
    .held_valid             (sched_csr_held_valid),
    .held_flow              (sched_csr_held_flow)
);
