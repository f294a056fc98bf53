module ro_fbuf_link
  import ro_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  write_valid,
    input  addr_t write_addr,
    input  logic  write_head,
    input  logic  write_tail,
    input  logic  write_poison,
    input  logic  write_stomp,
    input  addr_t follow_addr,
    output logic  follow_valid,
    output addr_t follow_next,
    output logic  follow_is_last,
    input  addr_t drain_addr,
    output logic  drain_valid,
    output addr_t drain_next,
    input  addr_t mark_addr,
    output logic  mark_poison,
    output logic  mark_stomp
);

  // a poisoned flit ends its packet for the read engine, so it is marked last like a tail
  typedef struct packed {
    addr_t next;
    logic  next_is_last;
  } link_entry_t;

  typedef struct packed {
    logic poison;
    logic stomp;
  } mark_entry_t;

  logic open_q;
  logic open_d;
  addr_t open_last_q;
  logic [BUF_FLITS-1:0] next_valid_q;
  logic [BUF_FLITS-1:0] next_valid_d;
  logic link_write;
  link_entry_t link_write_entry;
  link_entry_t [1:0] link_read_entry;
  mark_entry_t mark_write_entry;
  mark_entry_t mark_read_entry;
  logic snoop;

  // the previous flit of the open packet points to every non-head flit written
  assign link_write = write_valid && !write_head && open_q;
  assign link_write_entry = '{next: write_addr, next_is_last: write_tail || write_poison};
  assign mark_write_entry = '{poison: write_poison, stomp: write_stomp};

  ro_fbuf_array #(
      .DEPTH (BUF_FLITS),
      .WIDTH ($bits(link_entry_t)),
      .WRITES(1),
      .READS (2)
  ) u_next (
      .clk       (clk),
      .write_en  (link_write),
      .write_addr(open_last_q),
      .write_data(link_write_entry),
      .read_addr ({drain_addr, follow_addr}),
      .read_data (link_read_entry)
  );

  ro_fbuf_array #(
      .DEPTH (BUF_FLITS),
      .WIDTH ($bits(mark_entry_t)),
      .WRITES(1),
      .READS (1)
  ) u_mark (
      .clk       (clk),
      .write_en  (write_valid),
      .write_addr(write_addr),
      .write_data(mark_write_entry),
      .read_addr (mark_addr),
      .read_data (mark_read_entry)
  );

  // A freed flit can be reallocated as its own successor, so the clear of the written entry must
  // win over the link set on the same address.
  always_comb begin
    next_valid_d = next_valid_q;
    if (link_write) begin
      next_valid_d[open_last_q] = 1'b1;
    end
    if (write_valid) begin
      next_valid_d[write_addr] = 1'b0;
    end
  end

  assign open_d = !write_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= '0;
      open_q <= 1'b0;
      open_last_q <= '0;
    end else if (write_valid) begin
      next_valid_q <= next_valid_d;
      open_q <= open_d;
      open_last_q <= write_addr;
    end
  end

  // follow with the write of this cycle forwarded
  assign snoop = link_write && (open_last_q == follow_addr);
  assign follow_valid = next_valid_q[follow_addr] || snoop;
  assign follow_next = next_valid_q[follow_addr] ? link_read_entry[0].next : write_addr;
  assign follow_is_last = next_valid_q[follow_addr] ? link_read_entry[0].next_is_last :
      write_tail || write_poison;

  // Nothing of a drained packet is written once the drain has started, so this port needs no
  // forwarding of the current write.
  assign drain_valid = next_valid_q[drain_addr];
  assign drain_next = link_read_entry[1].next;

  assign mark_poison = mark_read_entry.poison;
  assign mark_stomp = mark_read_entry.stomp;

endmodule
