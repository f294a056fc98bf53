module ro_formal_secded
  import ro_pkg::*;
(
    input logic [WORD_W-1:0] data
);

  logic [ECC_W-1:0] check;
  logic [WORD_W-1:0] corrected_data;
  logic corrected;
  logic uncorrectable;

  ro_secded_enc u_enc (
      .data (data),
      .check(check)
  );

  ro_secded_dec u_dec (
      .data          (data),
      .check         (check),
      .corrected_data(corrected_data),
      .corrected     (corrected),
      .uncorrectable (uncorrectable)
  );

  // a clean word decodes to itself without a report
  always_comb begin
    assert (corrected_data == data);
    assert (!corrected && !uncorrectable);
  end

endmodule
