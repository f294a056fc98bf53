module ro_secded_enc
  import ro_pkg::*;
(
    input  logic [WORD_W-1:0] data,
    output logic [ ECC_W-1:0] check
);

  typedef logic [WORD_W-1:0][ECC_W-1:0] code_columns_t;

  // Hsiao (72,64): the 56 weight-3 columns in ascending order, then the first 8 of weight 5
  function automatic code_columns_t code_columns();
    code_columns_t columns;
    int filled;
    filled = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << ECC_W); value++) begin
        if ($countones(value) == weight && filled < WORD_W) begin
          columns[filled] = value[ECC_W-1:0];
          filled++;
        end
      end
    end
    return columns;
  endfunction

  localparam code_columns_t CODE_COLUMNS = code_columns();

  for (genvar check_bit = 0; check_bit < ECC_W; check_bit++) begin : g_check
    logic [WORD_W-1:0] row_mask;

    for (genvar data_bit = 0; data_bit < WORD_W; data_bit++) begin : g_row
      assign row_mask[data_bit] = CODE_COLUMNS[data_bit][check_bit];
    end

    assign check[check_bit] = ^(data & row_mask);
  end

endmodule
