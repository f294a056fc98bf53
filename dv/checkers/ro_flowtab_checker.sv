module ro_flowtab_checker
  import ro_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     lookup_valid_s1,
    input flow_t                    lookup_flow_s1,
    input logic                     lookup_valid_q,
    input flow_t                    lookup_flow_q,
    input logic                     activate_valid,
    input flow_t                    activate_flow,
    input logic                     charge_valid,
    input flow_t                    charge_flow,
    input credit_t                  charge_credit,
    input round_t                   charge_ec,
    input logic                     select_valid,
    input flow_t                    select_flow,
    input logic                     select_valid_q,
    input credit_t                  select_credit,
    input quantum_t                 select_phi,
    input logic                     select_phi_bad,
    input logic                     repair_found,
    input quantum_t                 select_quantum,
    input logic                     select_fresh,
    input logic     [NUM_FLOWS-1:0] stale_q,
    input round_t                   arrival_ec,
    input quantum_t                 lookup_quantum_q,
    input credit_t                  held_credit,
    input credit_t                  select_held_credit,
    input credit_t                  list_held_credit
);

  // last written value of every table entry
  credit_t credit_written[NUM_FLOWS];
  round_t ec_written[NUM_FLOWS];
  quantum_t phi_written[NUM_FLOWS];
  flow_t select_flow_q;
  logic charged_q;

  // the held credit copies are not reset and agree from the first charge on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= 1'b0;
    end else if (charge_valid) begin
      charged_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_valid) begin
      credit_written[charge_flow] <= charge_credit;
      ec_written[charge_flow] <= charge_ec;
    end
    if (activate_valid) begin
      phi_written[activate_flow] <= lookup_quantum_q;
    end
    if (repair_found) begin
      phi_written[select_flow_q] <= select_quantum;
    end
    if (select_valid) begin
      select_flow_q <= select_flow;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_lookup_pairs :
  assert property (activate_valid |-> lookup_valid_q);
  a_lookup_flow :
  assert property (activate_valid |-> activate_flow == lookup_flow_q);
  a_lookup_known :
  assert property (lookup_valid_s1 |-> !$isunknown(lookup_flow_s1));

  // reads return every write up to and including their own cycle
  a_arrival_ec :
  assert property (activate_valid && !stale_q[activate_flow] |->
                   arrival_ec == ec_written[activate_flow]);
  a_select_phi :
  assert property (select_valid_q && !select_phi_bad |-> select_phi == phi_written[select_flow_q]);
  a_select_credit :
  assert property (select_valid_q && !select_fresh |->
                   select_credit == credit_written[select_flow_q]);

  // every charge loads all copies of the held credit with one enable
  a_held_credit_copies :
  assert property (charged_q |-> select_held_credit == held_credit &&
                   list_held_credit == held_credit);

endmodule

bind ro_flowtab ro_flowtab_checker u_flowtab_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .lookup_valid_s1   (ing_sched_lookup_valid_s1),
    .lookup_flow_s1    (ing_sched_lookup_flow_s1),
    .lookup_valid_q    (lookup_valid_q),
    .lookup_flow_q     (lookup_flow_q),
    .activate_valid    (ebrr_flowtab_activate_valid_s2),
    .activate_flow     (ebrr_flowtab_activate_flow_s2),
    .charge_valid      (ebrr_flowtab_charge_valid_s2),
    .charge_flow       (ebrr_flowtab_charge_flow_s2),
    .charge_credit     (ebrr_flowtab_charge_credit_s2),
    .charge_ec         (ebrr_flowtab_charge_ec_s2),
    .select_valid      (ebrr_flowtab_select_valid_s2),
    .select_flow       (ebrr_flowtab_select_flow_s2),
    .select_valid_q    (select_valid_q),
    .select_credit     (flowtab_ebrr_select_credit_s3),
    .select_phi        (flowtab_ebrr_select_phi_s3),
    .select_phi_bad    (flowtab_ebrr_select_phi_bad_s3),
    .repair_found      (repair_found_s3),
    .select_quantum    (flowtab_ebrr_select_quantum_s3),
    .select_fresh      (flowtab_ebrr_select_fresh_s3),
    .stale_q           (stale_q),
    .arrival_ec        (flowtab_ebrr_arrival_ec_s2),
    .lookup_quantum_q  (lookup_quantum_q),
    .held_credit       (credit_write_value_q),
    .select_held_credit(select_held_credit_q),
    .list_held_credit  (list_held_credit_q)
);
