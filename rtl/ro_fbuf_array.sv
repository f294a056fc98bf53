module ro_fbuf_array #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 10,
    parameter int WRITES = 1,
    parameter int READS = 1,
    parameter int MAX_SLICE_BITS = 4096
) (
    input  logic                                 clk,
    input  logic [WRITES-1:0]                    write_en,
    input  logic [WRITES-1:0][$clog2(DEPTH)-1:0] write_addr,
    input  logic [WRITES-1:0][        WIDTH-1:0] write_data,
    input  logic [ READS-1:0][$clog2(DEPTH)-1:0] read_addr,
    output logic [ READS-1:0][        WIDTH-1:0] read_data
);

  localparam int INDEX_W = $clog2(DEPTH);

  function automatic int slice_depth();
    int depth;
    depth = DEPTH;
    while (depth > 1 && depth * WIDTH > MAX_SLICE_BITS) begin
      depth = depth / 2;
    end
    return depth;
  endfunction

  localparam int SLICE_DEPTH = slice_depth();
  localparam int NUM_SLICES = DEPTH / SLICE_DEPTH;
  localparam int ENTRY_W = $clog2(SLICE_DEPTH);

  logic [NUM_SLICES-1:0][READS-1:0][WIDTH-1:0] slice_read_data;
  logic [NUM_SLICES-1:0][WRITES-1:0] slice_write_en;

  for (genvar port = 0; port < WRITES; port++) begin : g_write
    if (NUM_SLICES == 1) begin : g_single
      assign slice_write_en[0][port] = write_en[port];
    end else begin : g_multi
      for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_port_slice
        assign slice_write_en[slice][port] =
            write_en[port] && (int'(write_addr[port][INDEX_W-1:ENTRY_W]) == slice);
      end
    end
  end

  // each slice is a separate array so that no single array exceeds MAX_SLICE_BITS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [WIDTH-1:0] entries[SLICE_DEPTH];

    // later write ports win on the same entry
    always_ff @(posedge clk) begin
      for (int port = 0; port < WRITES; port++) begin
        if (slice_write_en[slice][port]) begin
          entries[write_addr[port][ENTRY_W-1:0]] <= write_data[port];
        end
      end
    end

    for (genvar port = 0; port < READS; port++) begin : g_slice_read
      assign slice_read_data[slice][port] = entries[read_addr[port][ENTRY_W-1:0]];
    end
  end

  for (genvar port = 0; port < READS; port++) begin : g_read
    if (NUM_SLICES == 1) begin : g_single
      assign read_data[port] = slice_read_data[0][port];
    end else begin : g_multi
      assign read_data[port] = slice_read_data[read_addr[port][INDEX_W-1:ENTRY_W]][port];
    end
  end

endmodule
