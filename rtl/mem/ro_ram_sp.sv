module ro_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 288
) (
  input  logic                     clk,
  input  logic                     ce,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

  // behavioral model of a single-port macro, read data held until the next read
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  // fault injection for the testbench
  function automatic void flip_bit(input logic [$clog2(DEPTH)-1:0] index,
                                   input logic [$clog2(WIDTH)-1:0] bit_index);
    mem[index][bit_index] = ~mem[index][bit_index];
  endfunction
`endif

endmodule
