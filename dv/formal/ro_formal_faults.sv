module ro_formal_faults
  import ro_pkg::*;
(
    input logic                   clk,
    input logic                   select_valid_s2,
    input flow_t                  select_flow_s2,
    input logic                   select_valid_s3,
    input logic                   credit_write_valid,
    input flow_t                  credit_write_flow,
    input logic     [ CREDIT_W:0] credit_write_word,
    input logic                   phi_write_valid,
    input flow_t                  phi_write_flow,
    input quantum_t               phi_write_value,
    input logic     [ CREDIT_W:0] credit_read_word_s3,
    input logic     [QUANTUM_W:0] phi_read_word_s3
);

  // table words as written, read before the write of the same edge like the RAMs
  logic [CREDIT_W:0] credit_word_q[NUM_FLOWS];
  logic [QUANTUM_W:0] phi_word_q[NUM_FLOWS];
  logic [CREDIT_W:0] credit_expected_s3;
  logic [QUANTUM_W:0] phi_expected_s3;

  always_ff @(posedge clk) begin
    if (credit_write_valid) begin
      credit_word_q[credit_write_flow] <= credit_write_word;
    end
    if (phi_write_valid) begin
      phi_word_q[phi_write_flow] <= {^phi_write_value, phi_write_value};
    end
    if (select_valid_s2) begin
      credit_expected_s3 <= credit_word_q[select_flow_s2];
      phi_expected_s3 <= phi_word_q[select_flow_s2];
    end
  end

  // The RAM outputs are cut in the proof script. A read returns the stored word or any word
  // with wrong parity, which is the damage the table can detect.
  always_comb begin
    if (select_valid_s3) begin
      assume (credit_read_word_s3 == credit_expected_s3 || ^credit_read_word_s3);
      assume (phi_read_word_s3 == phi_expected_s3 || ^phi_read_word_s3);
    end
  end

endmodule

bind ro_formal_scheduler ro_formal_faults u_formal_faults (
    .clk                (clk),
    .select_valid_s2    (ebrr_flowtab_select_valid_s2),
    .select_flow_s2     (ebrr_flowtab_select_flow_s2),
    .select_valid_s3    (u_flowtab.select_valid_q),
    .credit_write_valid (u_flowtab.charge_write_valid_q),
    .credit_write_flow  (u_flowtab.charge_write_flow_q),
    .credit_write_word  (u_flowtab.credit_write_word),
    .phi_write_valid    (u_flowtab.phi_write_valid),
    .phi_write_flow     (u_flowtab.phi_write_flow),
    .phi_write_value    (u_flowtab.phi_write_value),
    .credit_read_word_s3(u_flowtab.select_credit_word_s3),
    .phi_read_word_s3   (u_flowtab.select_phi_word_s3)
);
