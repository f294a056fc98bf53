module ro_formal_credit
  import ro_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     service_valid_q,
    input logic                     service_first_q,
    input flow_t                    service_flow_q,
    input logic                     service_phi_bad_q,
    input credit_t                  credit_s2,
    input quantum_t                 phi_s2,
    input logic                     select_phi_bad_s3,
    input quantum_t                 select_quantum_s3,
    input logic                     repair_found_s3,
    input logic                     repair_valid_q,
    input flow_t                    repair_flow_q,
    input quantum_t                 repair_value_q,
    input logic                     charge_s2,
    input flow_t                    charge_flow_s2,
    input credit_t                  charge_credit_s2,
    input len_t                     charge_len_s2,
    input logic                     activate_valid_s2,
    input flow_t                    activate_flow_s2,
    input logic                     phi_write_valid,
    input flow_t                    phi_write_flow,
    input quantum_t                 phi_write_value,
    input logic     [NUM_FLOWS-1:0] stale_q,
    input logic                     select_valid_s3,
    input flow_t                    select_flow_s3,
    input logic                     select_fresh_s3,
    input logic                     select_credit_bad_s3,
    input credit_t                  select_credit_s3
);

  localparam credit_t CreditOne = credit_t'(1);
  localparam credit_t CreditFloor = credit_t'(1 - MAX_PKT_LEN);

  // Set when a flow is activated after its last charge, so its stored phi may be a new quantum,
  // or when its last charge rewrote a damaged phi that the table could not queue for repair.
  // Either way the next selection caps the credit to the phi it reads.
  logic [NUM_FLOWS-1:0] requantized_q;
  logic rewrite_dropped_q;
  logic rewrite_dropped_s2;
  credit_t table_phi[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] rewriting;

  logic rewritten_s2;
  credit_t held_credit_s2;
  credit_t phi_credit_s2;
  credit_t spent_s2;
  credit_t stored_credit_q[NUM_FLOWS];
  credit_t stored_phi_q[NUM_FLOWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requantized_q <= '0;
      rewrite_dropped_q <= 1'b0;
    end else begin
      if (activate_valid_s2) begin
        requantized_q[activate_flow_s2] <= 1'b1;
      end
      if (charge_s2) begin
        requantized_q[charge_flow_s2] <= rewrite_dropped_s2;
      end
      if (service_first_q) begin
        rewrite_dropped_q <= rewrite_dropped_s2;
      end
    end
  end

  assign rewrite_dropped_s2 = service_first_q ? select_phi_bad_s3 && !repair_found_s3 :
                              rewrite_dropped_q;

  // copies of the credit and phi tables, taken at their write ports
  always_ff @(posedge clk) begin
    if (charge_s2) begin
      stored_credit_q[charge_flow_s2] <= charge_credit_s2;
    end
    if (phi_write_valid) begin
      stored_phi_q[phi_write_flow] <= credit_t'({1'b0, phi_write_value});
    end
  end

  // A phi read back damaged at the selection is replaced by the configured quantum, which then is
  // the flow's phi and credit. The damaged value on phi_s2 is not used in that cycle.
  assign rewritten_s2 = service_first_q && select_phi_bad_s3;
  assign phi_credit_s2 = credit_t'({1'b0, rewritten_s2 ? select_quantum_s3 : phi_s2});
  assign held_credit_s2 = rewritten_s2 ? phi_credit_s2 : credit_s2;
  assign spent_s2 = held_credit_s2 - credit_t'({1'b0, charge_len_s2});

  // credit of the flow in service and at its charge
  always_comb begin
    if (rst_n) begin
      if (service_valid_q) begin
        assert (held_credit_s2 >= CreditOne && held_credit_s2 <= phi_credit_s2);
      end
      if (charge_s2) begin
        assert (spent_s2 >= CreditFloor);
        assert (charge_credit_s2 >= CreditOne && charge_credit_s2 <= phi_credit_s2);
      end
    end
  end

  // stored credits of every charged flow, against the phi that the table returns
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      table_phi[flow] = stored_phi_q[flow];
      if (repair_valid_q && repair_flow_q == flow_t'(flow)) begin
        table_phi[flow] = credit_t'({1'b0, repair_value_q});
      end
      // the live credit of a flow whose phi is rewritten during its service is checked above
      rewriting[flow] = service_valid_q && service_flow_q == flow_t'(flow) &&
          (rewritten_s2 || (!service_first_q && service_phi_bad_q));
      if (rst_n && !stale_q[flow] && !rewriting[flow]) begin
        assert (stored_credit_q[flow] >= CreditOne);
        assert (requantized_q[flow] || stored_credit_q[flow] <= table_phi[flow]);
      end
    end
  end

  // the selection brings the stored credit wherever it is used
  always_comb begin
    if (rst_n && select_valid_s3 && !select_fresh_s3 && !select_credit_bad_s3) begin
      assert (select_credit_s3 == stored_credit_q[select_flow_s3]);
    end
  end

endmodule

`ifndef RO_FORMAL_TARGET
`define RO_FORMAL_TARGET ro_tm
`endif

bind `RO_FORMAL_TARGET ro_formal_credit u_formal_credit (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .service_valid_q     (u_ebrr.service_valid_q),
    .service_first_q     (u_ebrr.service_first_q),
    .service_flow_q      (u_ebrr.service_flow_q),
    .service_phi_bad_q   (u_ebrr.service_phi_bad_q),
    .select_phi_bad_s3   (flowtab_ebrr_select_phi_bad_s3),
    .select_quantum_s3   (flowtab_ebrr_select_quantum_s3),
    .repair_found_s3     (u_flowtab.repair_found_s3),
    .repair_valid_q      (u_flowtab.repair_valid_q),
    .repair_flow_q       (u_flowtab.repair_flow_q),
    .repair_value_q      (u_flowtab.repair_value_q),
    .credit_s2           (u_ebrr.credit_s2),
    .phi_s2              (u_ebrr.phi_s2),
    .charge_s2           (u_ebrr.charge_s2),
    .charge_flow_s2      (u_ebrr.ebrr_flowtab_charge_flow_s2),
    .charge_credit_s2    (u_ebrr.ebrr_flowtab_charge_credit_s2),
    .charge_len_s2       (u_ebrr.fbuf_pkt_end_s3.len),
    .activate_valid_s2   (u_ebrr.ebrr_flowtab_activate_valid_s2),
    .activate_flow_s2    (u_ebrr.ebrr_flowtab_activate_flow_s2),
    .phi_write_valid     (u_flowtab.phi_write_valid),
    .phi_write_flow      (u_flowtab.phi_write_flow),
    .phi_write_value     (u_flowtab.phi_write_value),
    .stale_q             (u_flowtab.stale_q),
    .select_valid_s3     (u_flowtab.select_valid_q),
    .select_flow_s3      (u_flowtab.select_flow_q),
    .select_fresh_s3     (u_flowtab.select_fresh_s3),
    .select_credit_bad_s3(u_flowtab.select_credit_bad_s3),
    .select_credit_s3    (flowtab_ebrr_select_credit_s3)
);
