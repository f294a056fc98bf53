module ro_egress_checker
  import ro_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic       [LINK_CREDIT_W-1:0] credit_q,
    input logic       [     WINDOW_W-1:0] window_q,
    input seq_t                           next_seq_q,
    input seq_t                           oldest_seq_q,
    input logic                           egr_fbuf_read_ok,
    input logic                           fbuf_egr_read_issue_s3,
    input logic                           fbuf_egr_flit_valid_s5,
    input buf_flit_t                      fbuf_egr_flit_s5,
    input logic                           link_valid,
    input link_flit_t                     link_flit
);

  seq_t expected_seq_q;
  logic [1:0] issue_history_q;
  seq_t sent_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q  <= '0;
      issue_history_q <= '0;
    end else begin
      if (link_valid) begin
        expected_seq_q <= expected_seq_q + seq_t'(1);
      end
      issue_history_q <= {issue_history_q[0], fbuf_egr_read_issue_s3};
    end
  end

  assign sent_count = next_seq_q - oldest_seq_q;

  // counters in range
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_q) <= LINK_CREDITS);

  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(window_q) <= REPLAY_DEPTH);

  a_sent_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sent_count) <= REPLAY_DEPTH);

  // reads that are issued but not yet numbered hold their slot for exactly two cycles
  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(window_q) == 32'(sent_count) + 32'(issue_history_q[0]) + 32'(issue_history_q[1]));

  // read permission
  a_issue_with_read_ok :
  assert property (@(posedge clk) disable iff (!rst_n) fbuf_egr_read_issue_s3 |-> egr_fbuf_read_ok);

  // every s5 flit leaves on the next cycle
  a_flit_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_egr_flit_valid_s5 |=> link_valid
      && link_flit.data == $past(
      fbuf_egr_flit_s5.data
  ) && link_flit.flow == $past(
      fbuf_egr_flit_s5.flow
  ) && link_flit.head == $past(
      fbuf_egr_flit_s5.head
  ) && link_flit.tail == $past(
      fbuf_egr_flit_s5.tail
  ) && link_flit.stomp == $past(
      fbuf_egr_flit_s5.stomp
  ));

  a_no_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fbuf_egr_flit_valid_s5 |=> !link_valid && link_flit == '0);

  // sequence numbers run without gaps
  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> link_flit.seq == expected_seq_q);

endmodule

bind ro_egress ro_egress_checker u_egress_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .credit_q              (credit_q),
    .window_q              (window_q),
    .next_seq_q            (next_seq_q),
    .oldest_seq_q          (oldest_seq_q),
    .egr_fbuf_read_ok      (egr_fbuf_read_ok),
    .fbuf_egr_read_issue_s3(fbuf_egr_read_issue_s3),
    .fbuf_egr_flit_valid_s5(fbuf_egr_flit_valid_s5),
    .fbuf_egr_flit_s5      (fbuf_egr_flit_s5),
    .link_valid            (link_valid),
    .link_flit             (link_flit)
);
