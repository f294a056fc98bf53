module ro_tm_checker
  import ro_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input flow_state_e                 state_q          [NUM_FLOWS],
    input round_t                      rc_q,
    input logic                        service_valid_q,
    input flow_t                       service_flow_q,
    input credit_t                     credit_s2,
    input quantum_t                    phi_s2,
    input logic                        charge_s2,
    input flow_t                       charge_flow_s2,
    input credit_t                     charge_credit_s2,
    input len_t                        charge_len_s2,
    input logic                        activate_valid_s2,
    input flow_t                       activate_flow_s2,
    input quantum_t                    activate_phi_s2,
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
    input logic                        fatal_accounting
);

  localparam int SumW = COUNT_W + 2;
  localparam credit_t CreditOne = credit_t'(1);
  localparam credit_t CreditFloor = credit_t'(1 - MAX_PKT_LEN);

  credit_t stored_credit_q[NUM_FLOWS];
  credit_t stored_phi_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] requantized_q;
  logic [NUM_FLOWS-1:0] credit_ok;
  count_t packets_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] membership_ok;
  round_t joined_round_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] waiting_ok;
  logic [SumW-1:0] balance;

  // copies of the credit and phi tables at their write ports
  always_ff @(posedge clk) begin
    if (charge_s2) begin
      stored_credit_q[charge_flow_s2] <= charge_credit_s2;
    end
    if (activate_valid_s2) begin
      stored_phi_q[activate_flow_s2] <= credit_t'({1'b0, activate_phi_s2});
    end
  end

  // per-flow bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requantized_q <= '0;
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
        requantized_q[charge_flow_s2] <= 1'b0;
      end
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(append_valid_s2 && append_flow_s2 == flow_t'(flow)) -
            count_t'(pop_valid_s2 && pop_flow_s2 == flow_t'(flow));
      end
    end
  end

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      logic in_service;
      in_service = service_valid_q && service_flow_q == flow_t'(flow);
      credit_ok[flow] = stale_q[flow] || (stored_credit_q[flow] >= CreditOne &&
          (requantized_q[flow] || stored_credit_q[flow] <= stored_phi_q[flow]));
      membership_ok[flow] =
          (state_q[flow] == FLOW_QUEUED) == (packets_q[flow] != '0 && !in_service) &&
          (state_q[flow] == FLOW_IN_SERVICE) == in_service;
      waiting_ok[flow] = state_q[flow] != FLOW_QUEUED ||
          round_t'(rc_q - joined_round_q[flow]) < round_t'(NUM_LISTS);
    end
  end

  assign balance = SumW'(free_count) + SumW'(queued_count) + SumW'(open_count) - SumW'(read_count);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // credit bound
  a_top_credit_in_service :
  assert property (service_valid_q |->
                   credit_s2 >= CreditOne && credit_s2 <= credit_t'({1'b0, phi_s2}));
  a_top_credit_spent :
  assert property (charge_s2 |-> credit_s2 - credit_t'({1'b0, charge_len_s2}) >= CreditFloor);
  a_top_credit_charged :
  assert property (charge_s2 |->
                   charge_credit_s2 >= CreditOne && charge_credit_s2 <= credit_t'({1'b0, phi_s2}));
  a_top_credit_stored :
  assert property (&credit_ok);

  // list membership follows the backlog
  a_top_membership :
  assert property (&membership_ok);

  // buffer accounting
  a_top_balance :
  assert property (balance == SumW'(BUF_FLITS));
  a_top_no_fatal :
  assert property (!fatal_accounting);

  // a queued flow is served before the round counter passes its list
  a_top_served_in_q_rounds :
  assert property (&waiting_ok);

endmodule

bind ro_tm ro_tm_checker u_tm_checker (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .state_q          (u_ebrr.state_q),
    .rc_q             (u_ebrr.rc_q),
    .service_valid_q  (u_ebrr.service_valid_q),
    .service_flow_q   (u_ebrr.service_flow_q),
    .credit_s2        (u_ebrr.credit_s2),
    .phi_s2           (u_ebrr.phi_s2),
    .charge_s2        (u_ebrr.charge_s2),
    .charge_flow_s2   (ebrr_flowtab_charge_flow_s2),
    .charge_credit_s2 (ebrr_flowtab_charge_credit_s2),
    .charge_len_s2    (fbuf_pkt_end_s3.len),
    .activate_valid_s2(ebrr_flowtab_activate_valid_s2),
    .activate_flow_s2 (ebrr_flowtab_activate_flow_s2),
    .activate_phi_s2  (u_flowtab.lookup_quantum_q),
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
    .fatal_accounting (guard_csr_fatal_accounting)
);
