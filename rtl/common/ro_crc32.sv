module ro_crc32 #(
    parameter int MESSAGE_W = 64,
    parameter logic [31:0] POLY = 32'h1EDC6F41,
    parameter logic [31:0] INIT = 32'hFFFFFFFF
) (
    input  logic [MESSAGE_W-1:0] message,
    output logic [         31:0] crc
);

  localparam int CRC_BITS = 32;

  typedef logic [CRC_BITS-1:0][MESSAGE_W-1:0] crc_matrix_t;

  // message bits that feed each crc bit, from the bit-serial shift run symbolically
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t state;
    crc_matrix_t next;
    logic [MESSAGE_W-1:0] feedback;
    for (int crc_bit = 0; crc_bit < CRC_BITS; crc_bit++) begin
      state[crc_bit] = '0;
    end
    for (int bit_index = MESSAGE_W - 1; bit_index >= 0; bit_index--) begin
      feedback = state[CRC_BITS-1];
      feedback[bit_index] = ~feedback[bit_index];
      next[0] = POLY[0] ? feedback : '0;
      for (int crc_bit = 1; crc_bit < CRC_BITS; crc_bit++) begin
        next[crc_bit] = state[crc_bit-1] ^ (POLY[crc_bit] ? feedback : '0);
      end
      state = next;
    end
    return state;
  endfunction

  // contribution of the seed, an all-zero message shifted through
  function automatic logic [CRC_BITS-1:0] crc_offset();
    logic [CRC_BITS-1:0] state;
    state = INIT;
    for (int bit_index = 0; bit_index < MESSAGE_W; bit_index++) begin
      state = {state[CRC_BITS-2:0], 1'b0} ^ (state[CRC_BITS-1] ? POLY : '0);
    end
    return state;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();
  localparam logic [CRC_BITS-1:0] CRC_OFFSET = crc_offset();

  // one flat xor tree per crc bit
  for (genvar crc_bit = 0; crc_bit < CRC_BITS; crc_bit++) begin : g_crc_bit
    assign crc[crc_bit] = ^(message & CRC_MATRIX[crc_bit]) ^ CRC_OFFSET[crc_bit];
  end

endmodule
