module ro_crc8 #(
    parameter int MESSAGE_W = 9,
    parameter logic [7:0] POLY = 8'h07,
    parameter logic [7:0] INIT = 8'h00
) (
    input  logic [MESSAGE_W-1:0] message,
    output logic [          7:0] crc
);

  // short message, the unrolled shift flattens to a few xor levels
  always_comb begin
    logic feedback;
    crc = INIT;
    for (int bit_index = MESSAGE_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[7] ^ message[bit_index];
      crc = {crc[6:0], 1'b0} ^ (feedback ? POLY : 8'h00);
    end
  end

endmodule
