module ro_fbuf_pq
  import ro_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         append_valid,
    input  pq_append_t                   append,
    input  logic                         pop_valid,
    input  flow_t                        pop_flow,
    input  queue_head_t                  pop_queue,
    input  logic                         pop_appended,
    output grant_t                       pop_head,
    output logic                         pop_last,
    input  flow_t       [PQ_LOOKUPS-1:0] lookup_flow,
    output queue_head_t [PQ_LOOKUPS-1:0] lookup_queue
);

  typedef struct packed {
    addr_t addr;
    logic  single;
  } pkt_ref_t;

  logic [NUM_FLOWS-1:0] empty_q;
  logic [NUM_FLOWS-1:0] empty_d;
  logic [NUM_FLOWS-1:0] one_q;
  logic [NUM_FLOWS-1:0] one_d;
  logic queue_en;

  // a pop that empties its queue is written a cycle late and seen through empty_now and one_now
  logic clear_valid_q;
  logic clear_valid_d;
  flow_t clear_flow_q;
  logic [NUM_FLOWS-1:0] empty_now;
  logic [NUM_FLOWS-1:0] one_now;

  // head update of the last pop, finished one cycle later from the packet link
  logic pending_valid_q;
  logic pending_valid_d;
  flow_t pending_flow_q;
  flow_t pending_flow_d;
  addr_t pending_addr_q;
  addr_t pending_addr_d;

  pkt_ref_t append_ref;
  pkt_ref_t pending_next;
  addr_t pending_tail;
  logic pending_one;
  addr_t append_tail;

  logic append_empty;
  logic pop_empty;
  logic pop_one;
  logic [PQ_LOOKUPS-1:0] lookup_pending;
  pkt_ref_t [PQ_LOOKUPS-1:0] stored_head;

  logic [1:0] head_write_en;
  flow_t [1:0] head_write_flow;
  logic [1:0][$bits(pkt_ref_t)-1:0] head_write_data;
  flow_t [1:0] tail_read_flow;
  addr_t [1:0] tail_read_addr;
  logic tail_write_en;
  logic link_write_en;

  assign append_ref = '{addr: append.head_addr, single: append.single};

  // per-flow head and single flag, write 0 finishes a pop, write 1 comes from this cycle's commands
  ro_fbuf_array #(
      .DEPTH (NUM_FLOWS),
      .WIDTH ($bits(pkt_ref_t)),
      .WRITES(2),
      .READS (PQ_LOOKUPS)
  ) u_head (
      .clk       (clk),
      .write_en  (head_write_en),
      .write_addr(head_write_flow),
      .write_data(head_write_data),
      .read_addr (lookup_flow),
      .read_data (stored_head)
  );

  ro_fbuf_array #(
      .DEPTH (NUM_FLOWS),
      .WIDTH (ADDR_W),
      .WRITES(1),
      .READS (2)
  ) u_tail (
      .clk       (clk),
      .write_en  (tail_write_en),
      .write_addr(append.flow),
      .write_data(append.head_addr),
      .read_addr (tail_read_flow),
      .read_data (tail_read_addr)
  );

  // next packet per head address
  ro_fbuf_array #(
      .DEPTH (BUF_FLITS),
      .WIDTH ($bits(pkt_ref_t)),
      .WRITES(1),
      .READS (1)
  ) u_pkt_link (
      .clk       (clk),
      .write_en  (link_write_en),
      .write_addr(append_tail),
      .write_data(append_ref),
      .read_addr (pending_addr_q),
      .read_data (pending_next)
  );

  assign tail_read_flow[0] = append.flow;
  assign tail_read_flow[1] = pending_flow_q;
  assign append_tail = tail_read_addr[0];
  assign pending_tail = tail_read_addr[1];

  assign pending_one = (pending_next.addr == pending_tail);

  // queue state seen by this cycle's commands
  always_comb begin
    empty_now = empty_q;
    one_now   = one_q;
    if (clear_valid_q) begin
      empty_now[clear_flow_q] = 1'b1;
      one_now[clear_flow_q]   = 1'b0;
    end
  end

  assign append_empty = empty_now[append.flow];

  // lookups for the lists, keyed by flows known before the list pick
  for (genvar port = 0; port < PQ_LOOKUPS; port++) begin : g_lookup
    assign lookup_pending[port] = pending_valid_q && pending_flow_q == lookup_flow[port];

    always_comb begin
      lookup_queue[port].empty = empty_now[lookup_flow[port]];
      lookup_queue[port].one   = lookup_pending[port] ? pending_one : one_now[lookup_flow[port]];
      if (empty_now[lookup_flow[port]]) begin
        lookup_queue[port].head_addr = append_ref.addr;
        lookup_queue[port].single = append_ref.single;
      end else if (lookup_pending[port]) begin
        lookup_queue[port].head_addr = pending_next.addr;
        lookup_queue[port].single = pending_next.single;
      end else begin
        lookup_queue[port].head_addr = stored_head[port].addr;
        lookup_queue[port].single = stored_head[port].single;
      end
    end
  end

  // pop, with the queue state that the lists kept for the popped flow
  assign pop_empty = pop_queue.empty;
  assign pop_one = pop_queue.one;

  assign pop_head = '{flow : pop_flow, head_addr: pop_queue.head_addr, single: pop_queue.single};
  assign pop_last = pop_empty || (pop_one && !pop_appended);

  // append
  // The pop is left out of every per-flow array and vector, because it is known late. A pop that
  // meets an append of its flow is finished by the held clear or the pending head update.
  assign tail_write_en = append_valid;
  assign link_write_en = append_valid && !append_empty;

  assign head_write_en[0] = pending_valid_q;
  assign head_write_flow[0] = pending_flow_q;
  assign head_write_data[0] = pending_next;

  assign head_write_en[1] = append_valid && append_empty;
  assign head_write_flow[1] = append.flow;
  assign head_write_data[1] = append_ref;

  always_comb begin
    empty_d = empty_now;
    one_d   = one_now;

    if (pending_valid_q) begin
      one_d[pending_flow_q] = pending_one;
    end

    if (append_valid) begin
      if (append_empty) begin
        empty_d[append.flow] = 1'b0;
        one_d[append.flow]   = 1'b1;
      end else begin
        one_d[append.flow] = 1'b0;
      end
    end
  end

  // a packet granted straight from an empty queue empties it again one cycle later
  assign clear_valid_d = pop_valid && (pop_empty || (pop_one && !pop_appended));
  assign queue_en = append_valid || pending_valid_q || clear_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= '1;
      one_q   <= '0;
    end else if (queue_en) begin
      empty_q <= empty_d;
      one_q   <= one_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
      clear_flow_q  <= '0;
    end else begin
      clear_valid_q <= clear_valid_d;
      clear_flow_q  <= pop_flow;
    end
  end

  // A pop that leaves a packet needs the packet link of the popped head. With one packet queued
  // that packet was appended in the same cycle, and the append writes the link in time.
  assign pending_valid_d = pop_valid && !pop_empty && (!pop_one || pop_appended);
  assign pending_flow_d  = pop_flow;
  assign pending_addr_d  = pop_queue.head_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_flow_q  <= '0;
      pending_addr_q  <= '0;
    end else begin
      pending_valid_q <= pending_valid_d;
      pending_flow_q  <= pending_flow_d;
      pending_addr_q  <= pending_addr_d;
    end
  end

endmodule
