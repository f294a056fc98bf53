module ro_secded_dec
  import ro_pkg::*;
  import ro_secded_pkg::*;
(
    input  logic [WORD_W-1:0] data,
    input  logic [ ECC_W-1:0] check,
    output logic [WORD_W-1:0] corrected_data,
    output logic              corrected,
    output logic              uncorrectable
);

  logic [ECC_W-1:0] expected_check;
  logic [ECC_W-1:0] syndrome;
  logic [WORD_W-1:0] flip;
  logic check_bit_error;

  ro_secded_enc u_enc (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ check;

  for (genvar data_bit = 0; data_bit < WORD_W; data_bit++) begin : g_flip
    assign flip[data_bit] = (syndrome == CODE_COLUMNS[data_bit]);
  end

  // every column has odd weight, so an even-weight syndrome is a double error and an odd one that
  // matches no column is three or more
  assign check_bit_error = ($countones(syndrome) == 1);
  assign corrected_data = data ^ flip;
  assign corrected = check_bit_error || (|flip);
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
