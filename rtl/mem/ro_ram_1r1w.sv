module ro_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wmask,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_W = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // Entries are packed a power of two to a macro row and written through the bit mask.
  // Rows past one macro go to further macros that share the columns.
  function automatic int slots_per_row();
    int slots;
    slots = 1;
    while (2 * slots * WIDTH <= MACRO_W) begin
      slots = 2 * slots;
    end
    return slots;
  endfunction

  localparam int SLOTS = slots_per_row();
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ROW_W = SLOTS * WIDTH;
  localparam int COLUMNS = (ROW_W + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;
  localparam int BANKS = (DEPTH + SLOTS * MACRO_DEPTH - 1) / (SLOTS * MACRO_DEPTH);
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_SHIFT = SLOT_W + MACRO_ADDR_W;
  localparam int SELECT_W = BANK_W + SLOT_W;

  logic [WIDTH-1:0] store_rdata;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) begin
        store_rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0] row_raddr;
    logic [MACRO_ADDR_W-1:0] row_waddr;
    logic [PADDED_W-1:0] row_wdata;
    logic [PADDED_W-1:0] row_wmask;
    logic [BANKS-1:0] bank_re;
    logic [BANKS-1:0] bank_we;
    /* verilator lint_off UNUSEDSIGNAL */
    // the last column holds padding past the packed entries, which is never read
    logic [BANKS-1:0][PADDED_W-1:0] bank_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2**SELECT_W-1:0][WIDTH-1:0] entry_rdata;

    assign row_raddr = MACRO_ADDR_W'(raddr >> SLOT_W);
    assign row_waddr = MACRO_ADDR_W'(waddr >> SLOT_W);
    assign row_wdata = PADDED_W'({SLOTS{wdata}});

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign row_wmask[slot*WIDTH+:WIDTH] = ((int'(waddr) & (SLOTS - 1)) == slot) ? wmask : '0;
    end

    if (PADDED_W > ROW_W) begin : g_pad
      assign row_wmask[PADDED_W-1:ROW_W] = '0;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_re[bank] = re && (int'(raddr) >> BANK_SHIFT == bank);
      assign bank_we[bank] = we && (int'(waddr) >> BANK_SHIFT == bank);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_re[bank]),
            .raddr_in (row_raddr),
            .rdata_out(bank_rdata[bank][column*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (bank_we[bank]),
            .waddr_in (row_waddr),
            .wdata_in (row_wdata[column*MACRO_W+:MACRO_W]),
            .wmask_in (row_wmask[column*MACRO_W+:MACRO_W])
        );
      end
    end

    for (genvar entry = 0; entry < 2 ** SELECT_W; entry++) begin : g_entry
      if (entry / SLOTS < BANKS) begin : g_used
        assign entry_rdata[entry] = bank_rdata[entry/SLOTS][(entry%SLOTS)*WIDTH+:WIDTH];
      end else begin : g_none
        assign entry_rdata[entry] = '0;
      end
    end

    // bank and slot of the last read pick the entry out of the macro outputs
    if (SELECT_W > 0) begin : g_select
      logic [SELECT_W-1:0] read_select_q;

      always_ff @(posedge clk) begin
        if (re) begin
          read_select_q <= SELECT_W'(((int'(raddr) >> BANK_SHIFT) << SLOT_W) | (int'(raddr) & (SLOTS - 1)));
        end
      end

      assign store_rdata = entry_rdata[read_select_q];
    end else begin : g_direct
      assign store_rdata = entry_rdata[0];
    end
  end

`ifndef SYNTHESIS
  // Injected faults are kept beside the store and XORed into the read data, so the hook
  // works the same for flops and macros. A write clears the faults under its mask.
  logic [WIDTH-1:0] fault_mask [int];
  logic [WIDTH-1:0] fault_read;

  always @(posedge clk) begin
    if (re) begin
      fault_read <= fault_mask.exists(int'(raddr)) ? fault_mask[int'(raddr)] : '0;
    end
    // an associative array takes no nonblocking write, and the read above has its value already
    /* verilator lint_off BLKSEQ */
    if (we && fault_mask.exists(int'(waddr))) begin
      fault_mask[int'(waddr)] = fault_mask[int'(waddr)] & ~wmask;
    end
    /* verilator lint_on BLKSEQ */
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
