module ro_ram_1r1w #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64
) (
  input  logic                     clk,
  input  logic                     re,
  input  logic [$clog2(DEPTH)-1:0] raddr,
  output logic [WIDTH-1:0]         rdata,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] waddr,
  input  logic [WIDTH-1:0]         wmask,
  input  logic [WIDTH-1:0]         wdata
);

  // behavioral model of a register-file macro; a read of the address written
  // in the same cycle returns the old word, so callers forward
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
    end
  end

`ifndef SYNTHESIS
  function automatic void flip_bit(input logic [$clog2(DEPTH)-1:0] index,
                                   input logic [$clog2(WIDTH)-1:0] bit_index);
    mem[index][bit_index] = ~mem[index][bit_index];
  endfunction
`endif

endmodule
