module ro_formal_replay
  import ro_pkg::*;
#(
    parameter int SideW = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   link_valid,
    input seq_t                   link_seq,
    input logic                   ack_valid,
    input link_ack_t              ack,
    input logic                   read_issue_s3,
    input logic                   replay_read_s3,
    input logic                   replay_start,
    input logic                   timer_expired,
    input logic                   limit_exceeded,
    input logic                   fatal_q,
    input seq_t                   next_seq_q,
    input seq_t                   oldest_seq_q,
    input seq_t                   replay_seq,
    input logic                   replay_active_q,
    input logic                   replay_start_q,
    input seq_t                   replay_seq_q,
    input logic                   write_valid_s5,
    input logic      [DATA_W-1:0] write_data_s5,
    input logic      [ SideW-1:0] write_side_s5,
    input logic                   read_valid_s4,
    input logic      [DATA_W-1:0] read_data_s4,
    input logic      [ SideW-1:0] read_side_s4
);

  localparam int PipeDepth = 3;

  typedef logic [WINDOW_W-1:0] window_t;

  // link sequence as the partner sees it
  seq_t new_seq_q;
  seq_t new_count;
  seq_t oldest_q;
  seq_t oldest_d;
  logic [ACK_CHECK_W-1:0] ack_check;
  logic ack_good;
  seq_t ack_distance;
  logic ack_advance;
  logic nak_taken;
  logic ack_taken;
  window_t acked_count;

  // replay order, kept at the read and carried to the link
  logic replay_on_q;
  logic replay_on_d;
  seq_t replay_next_q;
  seq_t replay_next_d;
  seq_t start_value;
  logic [PipeDepth-1:0] new_pipe_q;
  logic [PipeDepth-1:0] replay_pipe_q;
  seq_t replay_seq_pipe_q[PipeDepth];
  logic link_new;
  logic link_replay;

  // copies as written, one per window slot
  localparam int SlotW = $clog2(REPLAY_DEPTH);

  logic [REPLAY_DEPTH-1:0] copy_valid_q;
  logic [DATA_W-1:0] copy_data_q[REPLAY_DEPTH];
  logic [SideW-1:0] copy_side_q[REPLAY_DEPTH];
  logic [SlotW-1:0] write_slot;
  logic [SlotW-1:0] read_slot;

  ro_crc8 #(
      .MESSAGE_W(SEQ_W + 1)
  ) u_ack_crc (
      .message({ack.nak, ack.seq}),
      .crc    (ack_check)
  );

  assign link_new = new_pipe_q[PipeDepth-1];
  assign link_replay = replay_pipe_q[PipeDepth-1];
  assign new_count = new_seq_q + seq_t'(link_new);
  assign write_slot = new_count[SlotW-1:0];
  assign read_slot = replay_seq_pipe_q[0][SlotW-1:0];

  // acknowledges taken
  assign ack_good = ack_valid && ack.check == ack_check;
  assign ack_distance = ack.seq - oldest_q;
  assign ack_advance = ack_good && !ack.nak && ack_distance < seq_t'(new_count - oldest_q);
  assign nak_taken = ack_good && ack.nak && ack_distance <= seq_t'(new_count - oldest_q);
  assign ack_taken = ack_advance || nak_taken;
  assign acked_count = window_t'(ack_distance) + window_t'(ack_advance);
  assign oldest_d = ack_taken ? oldest_q + seq_t'(acked_count) : oldest_q;

  // replay pointer, from the start through acknowledged skips
  assign start_value = nak_taken && ack.seq != new_count ? ack.seq : oldest_q;

  always_comb begin
    replay_next_d = replay_next_q;
    if (replay_start) begin
      replay_next_d = start_value;
    end else if (replay_on_q && ack_taken &&
                 acked_count > window_t'(seq_t'(replay_next_q - oldest_q))) begin
      replay_next_d = oldest_d;
    end else if (replay_read_s3) begin
      replay_next_d = replay_next_q + seq_t'(1);
    end
  end

  assign replay_on_d = replay_start || (replay_on_q && replay_next_d != new_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_seq_q <= '0;
      oldest_q <= '0;
      replay_on_q <= 1'b0;
      replay_next_q <= '0;
      new_pipe_q <= '0;
      replay_pipe_q <= '0;
      copy_valid_q <= '0;
    end else begin
      new_seq_q <= new_count;
      oldest_q <= oldest_d;
      replay_on_q <= replay_on_d;
      replay_next_q <= replay_next_d;
      new_pipe_q <= {new_pipe_q[PipeDepth-2:0], read_issue_s3};
      replay_pipe_q <= {replay_pipe_q[PipeDepth-2:0], replay_read_s3};
      if (write_valid_s5) begin
        copy_valid_q[write_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    replay_seq_pipe_q[0] <= replay_next_q;
    for (int stage = 1; stage < PipeDepth; stage++) begin
      replay_seq_pipe_q[stage] <= replay_seq_pipe_q[stage-1];
    end
    if (write_valid_s5) begin
      copy_data_q[write_slot] <= write_data_s5;
      copy_side_q[write_slot] <= write_side_s5;
    end
  end

  // every read reaches the link, new flits numbered in turn
  always_comb begin
    if (rst_n) begin
      assert (link_valid == (link_new || link_replay));
      assert (!(link_new && link_replay));
      if (link_new) begin
        assert (link_seq == new_seq_q);
      end
    end
  end

  // a replay starts on a NAK or the timer, from the NAK's number or the oldest flit
  always_comb begin
    if (rst_n) begin
      if (replay_start) begin
        assert ((nak_taken && ack.seq != new_count) || timer_expired);
      end
      if (nak_taken && ack.seq != new_count && !fatal_q && !limit_exceeded) begin
        assert (replay_start);
      end
    end
  end

  // replayed flits in order from the start, each unacknowledged when it is read
  always_comb begin
    if (rst_n) begin
      if (replay_read_s3) begin
        assert (replay_on_q);
        assert (seq_t'(replay_next_q - oldest_q) < seq_t'(new_count - oldest_q));
      end
      if (link_replay) begin
        assert (link_seq == replay_seq_pipe_q[PipeDepth-1]);
      end
    end
  end

  // A replay reads back the data and check bits written with its sequence number. A clean word
  // then decodes to itself, which the secded task proves. The copies are checked in a task of
  // their own, because the data RAM keeps the order proof from closing.
`ifdef RO_FORMAL_REPLAY_COPY
  always_comb begin
    if (rst_n && read_valid_s4) begin
      assert (copy_valid_q[read_slot]);
      assert (read_data_s4 == copy_data_q[read_slot]);
      assert (read_side_s4 == copy_side_q[read_slot]);
    end
  end
`endif

  // helpers for the induction, the egress state against the model
  always_comb begin
    if (rst_n) begin
      assert (next_seq_q == new_count);
      assert (oldest_seq_q == oldest_q);
      assert (!replay_active_q || replay_on_q);
      assert (fatal_q || replay_active_q == replay_on_q);
      if (replay_active_q) begin
        assert (replay_seq == replay_next_q);
      end
      if (replay_active_q && !replay_start_q) begin
        assert (32'(seq_t'(next_seq_q - replay_seq_q)) <= REPLAY_DEPTH + 1);
      end
    end
  end

endmodule

bind ro_egress ro_formal_replay #(
    .SideW(SIDE_W)
) u_formal_replay (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_valid     (link_valid),
    .link_seq       (link_flit.seq),
    .ack_valid      (ack_valid),
    .ack            (ack),
    .read_issue_s3  (fbuf_egr_read_issue_s3),
    .replay_read_s3 (replay_read_s3),
    .replay_start   (replay_start),
    .timer_expired  (timer_expired),
    .limit_exceeded (limit_exceeded),
    .fatal_q        (fatal_q),
    .next_seq_q     (next_seq_q),
    .oldest_seq_q   (oldest_seq_q),
    .replay_seq     (replay_seq),
    .replay_active_q(replay_active_q),
    .replay_start_q (replay_start_q),
    .replay_seq_q   (replay_seq_q),
    .write_valid_s5 (fbuf_egr_flit_valid_s5),
    .write_data_s5  (fbuf_egr_flit_s5.data),
    .write_side_s5  (write_side_s5),
    .read_valid_s4  (replay_valid_s4_q),
    .read_data_s4   (read_data_s4),
    .read_side_s4   (read_side_s4)
);
