module ro_fbuf_alloc
  import ro_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                write_valid,
    input  logic                free_valid,
    input  addr_t               free_addr,
    input  logic                drain_free_valid,
    input  addr_t               drain_free_addr,
    input  addr_t               probe_addr,
    output logic                probe_free,
    output addr_t               write_addr,
    output logic   [BANK_W-1:0] write_bank,
    output logic                write_stall,
    output count_t              free_count
);

  typedef logic [BANK_ADDR_W-1:0] index_t;

  // binary tree over the bitmap, log2(BANK_DEPTH) mux levels
  function automatic logic [BANK_ADDR_W:0] first_free(input logic [BANK_DEPTH-1:0] bitmap);
    logic   [BANK_DEPTH-1:0] found;
    index_t [BANK_DEPTH-1:0] index;
    found = bitmap;
    index = '0;
    for (int level = 0; level < BANK_ADDR_W; level++) begin
      for (int node = 0; node < (BANK_DEPTH >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | index_t'(1 << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map_q;
  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map_d;
  index_t [NUM_BANKS-1:0] first_q;
  index_t [NUM_BANKS-1:0] first_d;
  logic [NUM_BANKS-1:0] first_valid_q;
  logic [NUM_BANKS-1:0] first_valid_d;
  logic [BANK_W-1:0] rotate_q;
  logic [BANK_W-1:0] rotate_d;
  count_t free_count_q;
  count_t free_count_d;
  logic map_en;

  logic [NUM_BANKS-1:0] avoid_bank;
  logic [NUM_BANKS-1:0] eligible_bank;
  logic [BANK_W-1:0] bank_beside_read;
  logic [BANK_W-1:0] bank_without_read;
  logic [BANK_W-1:0] candidate_bank;
  logic [BANK_W-1:0] free_bank;
  index_t free_index;
  logic [BANK_W-1:0] drain_bank;
  index_t drain_index;

  // Bank choice, with and without a read of the bank at the read address. Both are found from
  // registers, because the read itself is known late and only picks one of them.
  always_comb begin
    avoid_bank = '0;
    avoid_bank[free_bank] = 1'b1;
    eligible_bank = first_valid_q & ~avoid_bank;

    bank_beside_read = rotate_q;
    bank_without_read = rotate_q;
    for (int offset = NUM_BANKS - 1; offset >= 0; offset--) begin
      candidate_bank = rotate_q + offset[BANK_W-1:0];
      if (eligible_bank[candidate_bank]) begin
        bank_beside_read = candidate_bank;
      end
      if (first_valid_q[candidate_bank]) begin
        bank_without_read = candidate_bank;
      end
    end
  end

  // The read always goes ahead. When its bank holds every free entry the write waits in the
  // ingress, which keeps the flit and lowers xbar_ready.
  assign write_bank  = free_valid ? bank_beside_read : bank_without_read;
  assign write_stall = free_valid && eligible_bank == '0;
  assign write_addr  = {write_bank, first_q[write_bank]};
  assign free_count  = free_count_q;

  assign probe_free  = free_map_q[probe_addr[ADDR_W-1-:BANK_W]][probe_addr[BANK_ADDR_W-1:0]];

  assign free_bank   = free_addr[ADDR_W-1-:BANK_W];
  assign free_index  = free_addr[BANK_ADDR_W-1:0];
  assign drain_bank  = drain_free_addr[ADDR_W-1-:BANK_W];
  assign drain_index = drain_free_addr[BANK_ADDR_W-1:0];

  // Next first-free per bank. The write never takes the bank being read, so the free compares
  // against the registered first-free, and the drain compare is made for every case ahead of the
  // late write and read.
  always_comb begin
    logic [ BANK_ADDR_W:0] second;
    logic [BANK_DEPTH-1:0] remaining;
    logic [ BANK_ADDR_W:0] after_write;
    logic [ BANK_ADDR_W:0] after_free;
    logic [ BANK_ADDR_W:0] unchanged;

    free_map_d = free_map_q;
    first_d = first_q;
    first_valid_d = first_valid_q;

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      remaining = free_map_q[bank];
      remaining[first_q[bank]] = 1'b0;
      second = first_free(remaining);

      unchanged = {first_valid_q[bank], first_q[bank]};
      after_write = second;
      after_free = unchanged;
      if (!first_valid_q[bank] || free_index < first_q[bank]) begin
        after_free = {1'b1, free_index};
      end

      // the drain frees without a RAM access, so it may hit the bank being read
      if (drain_free_valid && int'(drain_bank) == bank) begin
        if (!unchanged[BANK_ADDR_W] || drain_index < unchanged[BANK_ADDR_W-1:0]) begin
          unchanged = {1'b1, drain_index};
        end
        if (!after_write[BANK_ADDR_W] || drain_index < after_write[BANK_ADDR_W-1:0]) begin
          after_write = {1'b1, drain_index};
        end
        if (!after_free[BANK_ADDR_W] || drain_index < after_free[BANK_ADDR_W-1:0]) begin
          after_free = {1'b1, drain_index};
        end
        free_map_d[bank][drain_index] = 1'b1;
      end

      {first_valid_d[bank], first_d[bank]} = unchanged;
      if (write_valid && int'(write_bank) == bank) begin
        free_map_d[bank][first_q[bank]] = 1'b0;
        {first_valid_d[bank], first_d[bank]} = after_write;
      end

      if (free_valid && int'(free_bank) == bank) begin
        free_map_d[bank][free_index] = 1'b1;
        {first_valid_d[bank], first_d[bank]} = after_free;
      end
    end
  end

  assign map_en = write_valid || free_valid || drain_free_valid;
  assign rotate_d = write_bank + 1'b1;
  assign free_count_d = free_count_q - count_t'(write_valid) + count_t'(free_valid) +
      count_t'(drain_free_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q <= '1;
      first_q <= '0;
      first_valid_q <= '1;
      free_count_q <= count_t'(BUF_FLITS);
    end else if (map_en) begin
      free_map_q <= free_map_d;
      first_q <= first_d;
      first_valid_q <= first_valid_d;
      free_count_q <= free_count_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else if (write_valid) begin
      rotate_q <= rotate_d;
    end
  end

endmodule
