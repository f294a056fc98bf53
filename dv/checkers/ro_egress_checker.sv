module ro_egress_checker
  import ro_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic       [LINK_CREDIT_W-1:0] credit_q,
    input logic       [     WINDOW_W-1:0] window_q,
    input seq_t                           next_seq_q,
    input seq_t                           oldest_seq_q,
    input logic                           replay_active_q,
    input logic                           replay_start_q,
    input seq_t                           replay_seq_q,
    input seq_t                           replay_seq,
    input logic                           replay_read_s3,
    input logic                           replay_valid_s4_q,
    input logic       [      NUM_WORDS:0] word_uncorrectable_s4,
    input logic                           replay_valid_s5_q,
    input logic                           replay_broken_s5_q,
    input logic                           fatal_q,
    input logic                           egr_fbuf_read_ok,
    input logic                           fbuf_egr_read_issue_s3,
    input logic                           fbuf_egr_flit_valid_s5,
    input buf_flit_t                      fbuf_egr_flit_s5,
    input logic                           link_valid,
    input link_flit_t                     link_flit
);

  localparam int SLOT_W = $clog2(REPLAY_DEPTH);

  logic [1:0] issue_history_q;
  seq_t sent_count;
  seq_t frontier_q;
  seq_t last_seq_q;
  logic link_started_q;
  link_flit_t copy_q[REPLAY_DEPTH];
  logic first_send;
  seq_t step_seq;
  logic seq_in_order;
  logic copy_matches;
  logic stomp_matches;
  logic broken_q;
  logic fields_broken_s5_q;
  logic fields_broken_q;
  seq_t oldest_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_history_q <= '0;
      oldest_last_q   <= '0;
    end else begin
      issue_history_q <= {issue_history_q[0], fbuf_egr_read_issue_s3};
      oldest_last_q   <= oldest_seq_q;
    end
  end

  assign sent_count = next_seq_q - oldest_seq_q;

  // link stream as the receiver sees it: new flits at the frontier, copies behind it
  assign first_send = link_valid && (link_flit.seq == frontier_q);
  assign step_seq   = last_seq_q + seq_t'(1);

  always_comb begin
    seq_in_order = 1'b1;
    if (link_started_q && (link_flit.seq != step_seq)) begin
      seq_in_order = (32'(seq_t'(step_seq - link_flit.seq)) <= REPLAY_DEPTH)
          || ((seq_t'(link_flit.seq - step_seq) <= seq_t'(oldest_seq_q - step_seq))
          && (32'(seq_t'(oldest_seq_q - step_seq)) <= REPLAY_DEPTH));
    end
  end

  always_comb begin
    link_flit_t copy;
    copy = copy_q[link_flit.seq[SLOT_W-1:0]];
    copy_matches = (link_flit.seq == copy.seq) && (link_flit.data == copy.data)
        && (link_flit.flow == copy.flow)
        && (link_flit.head == copy.head) && (link_flit.tail == copy.tail)
        && (link_flit.stomp == copy.stomp)
        && (link_flit.crc == copy.crc);
    stomp_matches = (link_flit.seq == copy.seq) && (link_flit.data == '0) && link_flit.tail
        && link_flit.stomp
        && (fields_broken_q || ((link_flit.flow == copy.flow) && (link_flit.head == copy.head)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
      last_seq_q <= '0;
      link_started_q <= 1'b0;
    end else if (link_valid) begin
      if (first_send) begin
        frontier_q <= frontier_q + seq_t'(1);
      end
      last_seq_q <= link_flit.seq;
      link_started_q <= 1'b1;
    end
  end

  // uncorrectable copies, and those whose flow and head could not be corrected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broken_q <= 1'b0;
      fields_broken_s5_q <= 1'b0;
      fields_broken_q <= 1'b0;
    end else begin
      broken_q <= replay_valid_s5_q && replay_broken_s5_q;
      fields_broken_s5_q <= replay_valid_s4_q && word_uncorrectable_s4[NUM_WORDS];
      fields_broken_q <= replay_valid_s5_q && fields_broken_s5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (first_send) begin
      copy_q[link_flit.seq[SLOT_W-1:0]] <= link_flit;
    end
  end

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

  a_flit_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    fbuf_egr_flit_valid_s5 == issue_history_q[1]);

  // read permission
  a_issue_with_read_ok :
  assert property (@(posedge clk) disable iff (!rst_n) fbuf_egr_read_issue_s3 |-> egr_fbuf_read_ok);

  a_no_read_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active_q |-> !egr_fbuf_read_ok);

  a_silent_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
    fatal_q |-> !egr_fbuf_read_ok && !replay_read_s3);

  // one read, one RAM access and one s5 flit a cycle
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(fbuf_egr_read_issue_s3 && replay_read_s3));

  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(fbuf_egr_flit_valid_s5 && replay_read_s3));

  a_one_s5_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fbuf_egr_flit_valid_s5 && replay_valid_s5_q));

  a_replay_credit :
  assert property (@(posedge clk) disable iff (!rst_n) replay_read_s3 |-> credit_q != '0);

  a_replay_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_active_q |-> seq_t'(replay_seq - oldest_seq_q) <= sent_count);

  a_replay_read_unacked :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_read_s3 |-> seq_t'(replay_seq - oldest_seq_q) < sent_count);

  // the held pointer lies in the window of the previous cycle, before its acknowledges
  a_replay_pointer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_active_q && !replay_start_q |->
      seq_t'(replay_seq_q - oldest_last_q) <= seq_t'(next_seq_q - oldest_last_q));

  // every buffer flit in s5 leaves on the next cycle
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
  ) && link_flit.seq == $past(
      next_seq_q
  ));

  a_no_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fbuf_egr_flit_valid_s5 && !replay_valid_s5_q |=> !link_valid && link_flit == '0);

  // replayed flits leave in sequence with no gap or duplicate, and as first sent
  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> seq_in_order);

  a_seq_behind_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid && !first_send |-> 32'(seq_t'(frontier_q - link_flit.seq)) <= REPLAY_DEPTH);

  a_replay_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid && !first_send && !broken_q |-> copy_matches);

  a_broken_copy_stomped :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid && broken_q |-> !first_send && stomp_matches);

endmodule

bind ro_egress ro_egress_checker u_egress_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .credit_q              (credit_q),
    .window_q              (window_q),
    .next_seq_q            (next_seq_q),
    .oldest_seq_q          (oldest_seq_q),
    .replay_active_q       (replay_active_q),
    .replay_start_q        (replay_start_q),
    .replay_seq_q          (replay_seq_q),
    .replay_seq            (replay_seq),
    .replay_read_s3        (replay_read_s3),
    .replay_valid_s4_q     (replay_valid_s4_q),
    .word_uncorrectable_s4 (word_uncorrectable_s4),
    .replay_valid_s5_q     (replay_valid_s5_q),
    .replay_broken_s5_q    (replay_broken_s5_q),
    .fatal_q               (fatal_q),
    .egr_fbuf_read_ok      (egr_fbuf_read_ok),
    .fbuf_egr_read_issue_s3(fbuf_egr_read_issue_s3),
    .fbuf_egr_flit_valid_s5(fbuf_egr_flit_valid_s5),
    .fbuf_egr_flit_s5      (fbuf_egr_flit_s5),
    .link_valid            (link_valid),
    .link_flit             (link_flit)
);
