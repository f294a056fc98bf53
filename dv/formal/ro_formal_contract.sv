module ro_formal_contract
  import ro_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  service_valid_q,
    input flow_t service_flow_q,
    input logic  engine_active_q,
    input flow_t engine_flow_q,
    input logic  append_valid_s2,
    input flow_t append_flow_s2,
    input logic  pop_valid_s2,
    input flow_t pop_flow_s2,
    input logic  pop_last_s2,
    input logic  pkt_end_valid_s3,
    input flow_t pkt_end_flow_s3,
    input len_t  pkt_end_len_s3
);

  count_t packets_q[NUM_FLOWS];
  count_t packets_joined_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= '0;
      end
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(append_valid_s2 && append_flow_s2 == flow_t'(flow)) -
            count_t'(pop_valid_s2 && pop_flow_s2 == flow_t'(flow));
      end
    end
  end

  assign packets_joined_s2 = packets_q[pop_flow_s2] +
      count_t'(append_valid_s2 && append_flow_s2 == pop_flow_s2);

  // what the scheduler proofs assume of the buffer
  always_comb begin
    if (rst_n) begin
      assert (engine_active_q == service_valid_q);
      assert (!engine_active_q || engine_flow_q == service_flow_q);
      if (pop_valid_s2) begin
        assert (packets_joined_s2 != '0);
        assert (pop_last_s2 == (packets_joined_s2 == count_t'(1)));
      end
      if (pkt_end_valid_s3) begin
        assert (engine_active_q && pkt_end_flow_s3 == engine_flow_q);
        assert (pkt_end_len_s3 >= len_t'(1) && pkt_end_len_s3 <= len_t'(MAX_PKT_LEN));
      end
    end
  end

endmodule

bind ro_tm ro_formal_contract u_formal_contract (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .service_valid_q (u_ebrr.service_valid_q),
    .service_flow_q  (u_ebrr.service_flow_q),
    .engine_active_q (u_fbuf.u_read.active_q),
    .engine_flow_q   (u_fbuf.u_read.flow_q),
    .append_valid_s2 (sched_fbuf_append_valid_s2),
    .append_flow_s2  (sched_fbuf_append_s2.flow),
    .pop_valid_s2    (sched_fbuf_pop_valid_s2),
    .pop_flow_s2     (sched_fbuf_pop_flow_s2),
    .pop_last_s2     (fbuf_sched_pop_last_s2),
    .pkt_end_valid_s3(fbuf_pkt_end_valid_s3),
    .pkt_end_flow_s3 (fbuf_pkt_end_s3.flow),
    .pkt_end_len_s3  (fbuf_pkt_end_s3.len)
);
