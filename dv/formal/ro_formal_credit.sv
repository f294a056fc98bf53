module ro_formal_credit
  import ro_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     service_valid_q,
    input credit_t                  credit_s2,
    input quantum_t                 phi_s2,
    input logic                     charge_s2,
    input flow_t                    charge_flow_s2,
    input credit_t                  charge_credit_s2,
    input len_t                     charge_len_s2,
    input logic                     activate_valid_s2,
    input flow_t                    activate_flow_s2,
    input quantum_t                 activate_phi_s2,
    input logic     [NUM_FLOWS-1:0] stale_q,
    input logic                     select_valid_s3,
    input flow_t                    select_flow_s3,
    input logic                     select_forward_s3,
    input logic                     select_fresh_s3,
    input credit_t                  select_credit_s3
);

  localparam credit_t CreditOne = credit_t'(1);
  localparam credit_t CreditFloor = credit_t'(1 - MAX_PKT_LEN);

  // set when a flow is activated after its last charge, its stored phi may then be a new quantum
  logic [NUM_FLOWS-1:0] requantized_q;

  credit_t phi_credit_s2;
  credit_t spent_s2;
  credit_t stored_credit_q[NUM_FLOWS];
  credit_t stored_phi_q[NUM_FLOWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requantized_q <= '0;
    end else begin
      if (activate_valid_s2) begin
        requantized_q[activate_flow_s2] <= 1'b1;
      end
      if (charge_s2) begin
        requantized_q[charge_flow_s2] <= 1'b0;
      end
    end
  end

  // copies of the credit and phi tables, taken at their write ports
  always_ff @(posedge clk) begin
    if (charge_s2) begin
      stored_credit_q[charge_flow_s2] <= charge_credit_s2;
    end
    if (activate_valid_s2) begin
      stored_phi_q[activate_flow_s2] <= credit_t'({1'b0, activate_phi_s2});
    end
  end

  assign phi_credit_s2 = credit_t'({1'b0, phi_s2});
  assign spent_s2 = credit_s2 - credit_t'({1'b0, charge_len_s2});

  // credit of the flow in service and at its charge
  always_comb begin
    if (rst_n) begin
      if (service_valid_q) begin
        assert (credit_s2 >= CreditOne && credit_s2 <= phi_credit_s2);
      end
      if (charge_s2) begin
        assert (spent_s2 >= CreditFloor);
        assert (charge_credit_s2 >= CreditOne && charge_credit_s2 <= phi_credit_s2);
      end
    end
  end

  // stored credits of every charged flow
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (rst_n && !stale_q[flow]) begin
        assert (stored_credit_q[flow] >= CreditOne);
        assert (requantized_q[flow] || stored_credit_q[flow] <= stored_phi_q[flow]);
      end
    end
  end

  // the table returns the stored credit wherever it is used
  always_comb begin
    if (rst_n && select_valid_s3 && !select_forward_s3 && !select_fresh_s3) begin
      assert (select_credit_s3 == stored_credit_q[select_flow_s3]);
    end
  end

endmodule

`ifndef RO_FORMAL_TARGET
`define RO_FORMAL_TARGET ro_tm
`endif

bind `RO_FORMAL_TARGET ro_formal_credit u_formal_credit (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .service_valid_q  (u_ebrr.service_valid_q),
    .credit_s2        (u_ebrr.credit_s2),
    .phi_s2           (u_ebrr.phi_s2),
    .charge_s2        (u_ebrr.charge_s2),
    .charge_flow_s2   (u_ebrr.ebrr_flowtab_charge_flow_s2),
    .charge_credit_s2 (u_ebrr.ebrr_flowtab_charge_credit_s2),
    .charge_len_s2    (u_ebrr.fbuf_pkt_end_s3.len),
    .activate_valid_s2(u_ebrr.ebrr_flowtab_activate_valid_s2),
    .activate_flow_s2 (u_ebrr.ebrr_flowtab_activate_flow_s2),
    .activate_phi_s2  (u_flowtab.lookup_quantum_q),
    .stale_q          (u_flowtab.stale_q),
    .select_valid_s3  (u_flowtab.select_valid_q),
    .select_flow_s3   (u_flowtab.select_flow_q),
    .select_forward_s3(u_flowtab.select_forward_charge_q),
    .select_fresh_s3  (u_flowtab.select_fresh_s3),
    .select_credit_s3 (u_flowtab.select_credit_word_s3[ro_pkg::CREDIT_W-1:0])
);
