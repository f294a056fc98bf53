module ro_fbuf_read
  import ro_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     read_ok,
    input  logic     grant_valid,
    input  grant_t   grant,
    output logic     need,
    output logic     issue,
    output addr_t    issue_addr,
    output flow_t    issue_flow,
    output logic     issue_head,
    output logic     issue_tail,
    output addr_t    follow_addr,
    input  logic     follow_valid,
    input  addr_t    follow_next,
    input  logic     follow_is_tail,
    output logic     pkt_end_valid,
    output pkt_end_t pkt_end,
    output count_t   read_count
);

  // while the engine waits for the next flit, current_addr_q holds the flit just read
  logic  active_q;
  logic  active_d;
  logic  ready_q;
  logic  ready_d;
  logic  first_q;
  logic  first_d;
  logic  current_tail_q;
  logic  current_tail_d;
  addr_t current_addr_q;
  addr_t current_addr_d;
  flow_t flow_q;
  flow_t flow_d;
  len_t  count_q;
  len_t  count_d;
  logic  engine_en;

  assign issue = active_q && ready_q && read_ok;
  assign need = !active_q || (issue && current_tail_q);

  assign issue_addr = current_addr_q;
  assign issue_flow = flow_q;
  assign issue_head = first_q;
  assign issue_tail = current_tail_q;
  assign follow_addr = current_addr_q;

  assign pkt_end_valid = issue && current_tail_q;
  assign pkt_end = '{flow : flow_q, len: count_q + 1'b1, stomp: 1'b0};
  assign read_count = count_t'(count_q);

  always_comb begin
    active_d = active_q;
    ready_d = ready_q;
    first_d = first_q;
    current_tail_d = current_tail_q;
    current_addr_d = current_addr_q;
    flow_d = flow_q;
    count_d = count_q;

    if (issue) begin
      first_d = 1'b0;
      count_d = count_q + 1'b1;
    end

    if (issue || (active_q && !ready_q)) begin
      ready_d = follow_valid;
      if (follow_valid) begin
        current_addr_d = follow_next;
        current_tail_d = follow_is_tail;
      end
    end

    if (issue && current_tail_q) begin
      active_d = 1'b0;
      ready_d  = 1'b0;
      count_d  = '0;
    end

    // a grant is taken only when the engine is free or its tail read issues now
    if (grant_valid) begin
      active_d = 1'b1;
      ready_d = 1'b1;
      first_d = 1'b1;
      current_addr_d = grant.head_addr;
      current_tail_d = grant.single;
      flow_d = grant.flow;
      count_d = '0;
    end
  end

  assign engine_en = issue || grant_valid || (active_q && !ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ready_q <= 1'b0;
      first_q <= 1'b0;
      current_tail_q <= 1'b0;
      current_addr_q <= '0;
      flow_q <= '0;
      count_q <= '0;
    end else if (engine_en) begin
      active_q <= active_d;
      ready_q <= ready_d;
      first_q <= first_d;
      current_tail_q <= current_tail_d;
      current_addr_q <= current_addr_d;
      flow_q <= flow_d;
      count_q <= count_d;
    end
  end

endmodule
