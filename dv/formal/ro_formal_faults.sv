module ro_formal_faults
  import ro_pkg::*;
(
    input logic        clk,
    input logic        select_valid_s2,
    input flow_t       select_flow_s2,
    input flow_words_t select_words_s2,
    input logic        activate_valid_s2,
    input flow_t       activate_flow_s2,
    input flow_words_t activate_words_s2,
    input logic        requeue_valid_s2,
    input flow_t       requeue_flow_s2,
    input flow_words_t requeue_words_s2,
    input logic        charge_valid_s2,
    input flow_t       charge_flow_s2,
    input credit_t     charge_credit_s2,
    input logic        phi_write_valid,
    input flow_t       phi_write_flow,
    input quantum_t    phi_write_value,
    input logic        repair_valid_q,
    input flow_t       repair_flow_q,
    input quantum_t    repair_value_q
);

  // table contents as written, C at its charge and phi at its write port
  credit_t credit_q[NUM_FLOWS];
  quantum_t phi_q[NUM_FLOWS];
  quantum_t phi_now_s2;

  always_ff @(posedge clk) begin
    if (charge_valid_s2) begin
      credit_q[charge_flow_s2] <= charge_credit_s2;
    end
    if (phi_write_valid) begin
      phi_q[phi_write_flow] <= phi_write_value;
    end
  end

  // The lists are free in this proof. A list head brings the words held for it, which are the
  // table's C and phi (a pending rewrite counts as written) or a word flagged as damaged, the
  // damage that the parity check can find. An activated or re-enqueued flow brings its port's.
  assign phi_now_s2 = repair_valid_q && repair_flow_q == select_flow_s2 ? repair_value_q :
                      phi_q[select_flow_s2];

  always_comb begin
    if (select_valid_s2) begin
      if (activate_valid_s2 && activate_flow_s2 == select_flow_s2) begin
        assume (select_words_s2 == activate_words_s2);
      end else if (requeue_valid_s2 && requeue_flow_s2 == select_flow_s2) begin
        assume (select_words_s2 == requeue_words_s2);
      end else begin
        assume (!select_words_s2.credit_held);
        assume (select_words_s2.credit == credit_q[select_flow_s2] || select_words_s2.credit_bad);
        assume (select_words_s2.phi == phi_now_s2 || select_words_s2.phi_bad);
      end
    end
  end

endmodule

bind ro_formal_scheduler ro_formal_faults u_formal_faults (
    .clk              (clk),
    .select_valid_s2  (ebrr_flowtab_select_valid_s2),
    .select_flow_s2   (ebrr_flowtab_select_flow_s2),
    .select_words_s2  (alist_flowtab_select_words_s2),
    .activate_valid_s2(ebrr_alist_activate_valid_s2),
    .activate_flow_s2 (ebrr_alist_activate_flow_s2),
    .activate_words_s2(ebrr_alist_activate_words_s2),
    .requeue_valid_s2 (ebrr_alist_requeue_valid_s2),
    .requeue_flow_s2  (ebrr_alist_requeue_flow_s2),
    .requeue_words_s2 (ebrr_alist_requeue_words_s2),
    .charge_valid_s2  (ebrr_flowtab_charge_valid_s2),
    .charge_flow_s2   (ebrr_flowtab_charge_flow_s2),
    .charge_credit_s2 (ebrr_flowtab_charge_credit_s2),
    .phi_write_valid  (u_flowtab.phi_write_valid),
    .phi_write_flow   (u_flowtab.phi_write_flow),
    .phi_write_value  (u_flowtab.phi_write_value),
    .repair_valid_q   (u_flowtab.repair_valid_q),
    .repair_flow_q    (u_flowtab.repair_flow_q),
    .repair_value_q   (u_flowtab.repair_value_q)
);
