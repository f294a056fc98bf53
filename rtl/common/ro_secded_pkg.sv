package ro_secded_pkg;
  import ro_pkg::WORD_W;
  import ro_pkg::ECC_W;

  typedef logic [WORD_W-1:0][ECC_W-1:0] code_columns_t;

  // Hsiao (72,64): the 56 weight-3 columns in ascending order, then the first 8 of weight 5
  function automatic code_columns_t code_columns();
    code_columns_t columns;
    int filled;
    columns = '0;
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

endpackage
