module ro_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 288
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_DEPTH = 256;
  localparam int SHALLOW_DEPTH = 64;
  localparam int WIDE_W = 256;
  localparam int NARROW_W = 32;

  // columns: full 256-bit macros, then one 32-bit macro or one more wide macro for the rest
  localparam int REST_W = WIDTH % WIDE_W;
  localparam int WIDE_COLUMNS = WIDTH / WIDE_W + ((REST_W > NARROW_W) ? 1 : 0);
  localparam int NARROW_COLUMNS = (REST_W > 0 && REST_W <= NARROW_W) ? 1 : 0;
  localparam int PADDED_W = WIDE_COLUMNS * WIDE_W + NARROW_COLUMNS * NARROW_W;

  logic [WIDTH-1:0] store_rdata;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem[addr] <= wdata;
      end
      if (ce && !we) begin
        store_rdata <= mem[addr];
      end
    end
  end else if (DEPTH == MACRO_DEPTH) begin : g_macros
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] padded_rdata;

    assign padded_wdata = PADDED_W'(wdata);

    for (genvar column = 0; column < WIDE_COLUMNS; column++) begin : g_wide
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (padded_wdata[column*WIDE_W+:WIDE_W]),
          .rd_out (padded_rdata[column*WIDE_W+:WIDE_W])
      );
    end

    if (NARROW_COLUMNS == 1) begin : g_narrow
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (padded_wdata[PADDED_W-1-:NARROW_W]),
          .rd_out (padded_rdata[PADDED_W-1-:NARROW_W])
      );
    end

    assign store_rdata = padded_rdata[WIDTH-1:0];
  end else if (DEPTH == SHALLOW_DEPTH && WIDTH <= WIDE_W) begin : g_shallow
    logic [WIDE_W-1:0] padded_rdata;

    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (WIDE_W'(wdata)),
        .rd_out (padded_rdata)
    );

    assign store_rdata = padded_rdata[WIDTH-1:0];
  end else begin : g_unsupported
    $error("ro_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // Injected faults are kept beside the store and XORed into the read data, so the hook
  // works the same for flops and macros. A write of the word clears its faults.
  logic [WIDTH-1:0] fault_mask [int];
  logic [WIDTH-1:0] fault_read;

  always @(posedge clk) begin
    if (ce && !we) begin
      fault_read <= fault_mask.exists(int'(addr)) ? fault_mask[int'(addr)] : '0;
    end
    if (ce && we) begin
      fault_mask.delete(int'(addr));
    end
  end

  assign rdata = store_rdata ^ fault_read;

  function automatic void flip_bit(input logic [$clog2(DEPTH)-1:0] index,
                                   input logic [$clog2(WIDTH)-1:0] bit_index);
    logic [WIDTH-1:0] mask;
    mask = fault_mask.exists(int'(index)) ? fault_mask[int'(index)] : '0;
    mask[bit_index] = ~mask[bit_index];
    fault_mask[int'(index)] = mask;
  endfunction
`else
  assign rdata = store_rdata;
`endif

endmodule
