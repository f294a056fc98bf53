module ro_fbuf_read
  import ro_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     read_ok,
    input  logic     hold,
    input  logic     stall_stomp,
    input  logic     ecc_error_s4,
    input  logic     write_valid,
    input  addr_t    write_addr,
    input  logic     write_head,
    input  logic     write_tail,
    input  logic     grant_valid,
    input  grant_t   grant,
    output logic     need,
    output logic     issue,
    output logic     read,
    output addr_t    issue_addr,
    output flow_t    issue_flow,
    output logic     issue_head,
    output logic     issue_last,
    output logic     issue_added,
    output addr_t    follow_addr,
    input  logic     follow_valid,
    input  addr_t    follow_next,
    input  logic     follow_is_last,
    output logic     stomp_next,
    output logic     pkt_end_valid,
    output pkt_end_t pkt_end,
    output count_t   read_count,
    output logic     rest_valid,
    output addr_t    rest_addr,
    output flow_t    rest_flow,
    output logic     abort_valid,
    output flow_t    abort_flow,
    output logic     starved
);

  // while the engine waits for the next flit, current_addr_q holds the flit just read
  logic  active_q;
  logic  active_d;
  logic  ready_q;
  logic  ready_d;
  logic  first_q;
  logic  first_d;
  logic  current_last_q;
  logic  current_last_d;
  addr_t current_addr_q;
  addr_t current_addr_d;
  flow_t flow_q;
  flow_t flow_d;
  len_t  count_q;
  len_t  count_d;
  logic  engine_en;

  // early ends
  logic  ecc_stop_q;
  logic  ecc_stop_d;
  logic  stomp_next_q;
  logic  stomp_next_d;
  logic  stall_pending_q;
  logic  stall_pending_d;
  logic  stall_now;
  logic  added;
  logic  end_read;
  logic  end_any;

  // packet open at the buffer, and whether it is the one in service
  addr_t open_head_q;
  logic  buffer_open_q;
  logic  buffer_open_d;
  logic  buffer_open_en;
  logic  service_open_q;
  logic  service_open_d;
  logic  closing_write;

  // a double-bit error ends the packet one cycle after it is decoded, from ecc_stop_q
  assign stall_now = active_q && (stall_pending_q || stall_stomp) && !ecc_stop_q;
  assign read = active_q && ready_q && read_ok && !hold && !ecc_stop_q && !stall_now;
  assign added = stall_now && read_ok && !hold;
  assign issue = read || added;
  assign end_read = read && current_last_q;
  assign end_any = end_read || added || ecc_stop_q;
  assign need = !active_q || end_any;

  assign issue_addr = current_addr_q;
  assign issue_flow = flow_q;
  assign issue_head = first_q;
  assign issue_last = current_last_q || added;
  assign issue_added = added;
  assign follow_addr = current_addr_q;
  assign stomp_next = stomp_next_q;

  // An end with a read or an added flit counts one more flit, and a double-bit end issues none.
  // The length is taken from that rule rather than from issue, to keep the egress permission and
  // the hold out of the charge sums.
  assign pkt_end_valid = end_any;
  assign pkt_end = '{
          flow : flow_q,
          len: count_q + len_t'(!ecc_stop_q),
          stomp: ecc_stop_q || added,
          ecc_error: ecc_stop_q,
          added: added
      };
  assign read_count = count_t'(count_q);

  // what is left of an ended packet starts at the first flit not read
  assign rest_valid = end_any && ((ready_q && !read) || follow_valid);
  assign rest_addr = (ready_q && !read) ? current_addr_q : follow_next;
  assign rest_flow = flow_q;

  assign closing_write = write_valid && write_tail;
  assign abort_valid = end_any && service_open_q && !closing_write;
  assign abort_flow = flow_q;

  assign starved = active_q && !ready_q && read_ok && !stall_now && !ecc_stop_q;

  always_comb begin
    active_d = active_q;
    ready_d = ready_q;
    first_d = first_q;
    current_last_d = current_last_q;
    current_addr_d = current_addr_q;
    flow_d = flow_q;
    count_d = count_q;

    if (issue) begin
      first_d = 1'b0;
      count_d = count_q + 1'b1;
    end

    if (read || (active_q && !ready_q)) begin
      ready_d = follow_valid;
      if (follow_valid) begin
        current_addr_d = follow_next;
        current_last_d = follow_is_last;
      end
    end

    if (end_any) begin
      active_d = 1'b0;
      ready_d  = 1'b0;
      count_d  = '0;
    end

    // a grant is taken only when the engine is free or its packet ends now
    if (grant_valid) begin
      active_d = 1'b1;
      ready_d = 1'b1;
      first_d = 1'b1;
      current_addr_d = grant.head_addr;
      current_last_d = grant.single;
      flow_d = grant.flow;
      count_d = '0;
    end
  end

  assign engine_en = issue || ecc_stop_q || grant_valid || (active_q && !ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ready_q <= 1'b0;
      first_q <= 1'b0;
      current_last_q <= 1'b0;
      current_addr_q <= '0;
      flow_q <= '0;
      count_q <= '0;
    end else if (engine_en) begin
      active_q <= active_d;
      ready_q <= ready_d;
      first_q <= first_d;
      current_last_q <= current_last_d;
      current_addr_q <= current_addr_d;
      flow_q <= flow_d;
      count_q <= count_d;
    end
  end

  // double-bit error and stall stomp
  assign ecc_stop_d = ecc_error_s4 && active_q && !end_any;
  assign stomp_next_d = ecc_error_s4 && read;
  assign stall_pending_d = stall_now && !added;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_stop_q <= 1'b0;
      stomp_next_q <= 1'b0;
      stall_pending_q <= 1'b0;
    end else begin
      ecc_stop_q <= ecc_stop_d;
      stomp_next_q <= stomp_next_d;
      stall_pending_q <= stall_pending_d;
    end
  end

  // open packet tracking for the abort at intake
  assign buffer_open_en = (write_valid && write_head) || closing_write || abort_valid;
  assign buffer_open_d  = write_valid && write_head && !write_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_open_q <= 1'b0;
    end else if (buffer_open_en) begin
      buffer_open_q <= buffer_open_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head_q <= '0;
    end else if (write_valid && write_head) begin
      open_head_q <= write_addr;
    end
  end

  always_comb begin
    service_open_d = service_open_q;
    if (closing_write || abort_valid) begin
      service_open_d = 1'b0;
    end
    if (grant_valid) begin
      service_open_d = buffer_open_q && grant.head_addr == open_head_q && !closing_write &&
          !abort_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_open_q <= 1'b0;
    end else begin
      service_open_q <= service_open_d;
    end
  end

endmodule
