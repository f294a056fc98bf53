module ro_secded_enc
  import ro_pkg::*;
  import ro_secded_pkg::*;
(
    input  logic [WORD_W-1:0] data,
    output logic [ ECC_W-1:0] check
);

  for (genvar check_bit = 0; check_bit < ECC_W; check_bit++) begin : g_check
    logic [WORD_W-1:0] row_mask;

    for (genvar data_bit = 0; data_bit < WORD_W; data_bit++) begin : g_row
      assign row_mask[data_bit] = CODE_COLUMNS[data_bit][check_bit];
    end

    assign check[check_bit] = ^(data & row_mask);
  end

endmodule
