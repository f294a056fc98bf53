module ro_fbuf_drain
  import ro_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    request_valid,
    input  addr_t   request_addr,
    input  flow_t   request_flow,
    output logic    full,
    output addr_t   link_addr,
    input  logic    link_valid,
    input  addr_t   link_next,
    output logic    free_valid,
    output addr_t   free_addr,
    output logic    end_valid,
    output pkt_in_t end_event,
    output count_t  unreported
);

  // packet being drained
  logic    active_q;
  logic    active_d;
  addr_t   addr_q;
  addr_t   addr_d;
  flow_t   flow_q;
  flow_t   flow_d;
  len_t    count_q;
  len_t    count_d;
  logic    drain_en;
  logic    last;

  // one ended packet waiting for its turn
  logic    pending_q;
  logic    pending_d;
  addr_t   pending_addr_q;
  flow_t   pending_flow_q;
  logic    pending_load;

  // report of a finished drain
  logic    end_valid_q;
  pkt_in_t end_q;
  count_t  unreported_q;
  count_t  unreported_d;

  // The flit is freed in the cycle its link is looked up. No flit of the packet is written after
  // its end, so a missing link marks the last flit stored.
  assign free_valid = active_q;
  assign free_addr = addr_q;
  assign link_addr = addr_q;
  assign last = active_q && !link_valid;
  assign full = pending_q;

  assign pending_load = request_valid && active_q && !last;

  always_comb begin
    active_d = active_q;
    addr_d = addr_q;
    flow_d = flow_q;
    count_d = count_q;
    pending_d = pending_q;

    if (active_q) begin
      addr_d  = link_next;
      count_d = count_q + 1'b1;
    end

    if (last || !active_q) begin
      count_d = '0;
      if (pending_q) begin
        active_d = 1'b1;
        addr_d = pending_addr_q;
        flow_d = pending_flow_q;
        pending_d = 1'b0;
      end else begin
        active_d = request_valid;
        addr_d   = request_addr;
        flow_d   = request_flow;
      end
    end

    if (pending_load) begin
      pending_d = 1'b1;
    end
  end

  assign drain_en = active_q || request_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      addr_q <= '0;
      flow_q <= '0;
      count_q <= '0;
      pending_q <= 1'b0;
    end else if (drain_en) begin
      active_q <= active_d;
      addr_q <= addr_d;
      flow_q <= flow_d;
      count_q <= count_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_load) begin
      pending_addr_q <= request_addr;
      pending_flow_q <= request_flow;
    end
  end

  // the freed flits stay in unreported until the report leaves, so the accounting balances
  assign unreported_d = unreported_q + count_t'(free_valid) -
      (end_valid_q ? count_t'(end_q.len) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      end_q <= '0;
      unreported_q <= '0;
    end else begin
      end_valid_q <= last;
      if (last) begin
        end_q <= '{flow : flow_q, len: count_q + 1'b1};
      end
      unreported_q <= unreported_d;
    end
  end

  assign end_valid  = end_valid_q;
  assign end_event  = end_q;
  assign unreported = unreported_q;

endmodule
