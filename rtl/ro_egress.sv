module ro_egress
  import ro_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // replay timeout and nak limit are read once the replay buffer is in
    input  csr_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              egr_fbuf_read_ok,
    input  logic                              fbuf_egr_read_issue_s3,
    input  logic                              fbuf_egr_flit_valid_s5,
    input  buf_flit_t                         fbuf_egr_flit_s5,
    output logic                              link_valid,
    output link_flit_t                        link_flit,
    input  logic        [CREDIT_RETURN_W-1:0] link_credit_return,
    input  logic                              ack_valid,
    input  link_ack_t                         ack,
    output logic                              egr_guard_err_valid,
    output err_report_t                       egr_guard_err,
    output tm_events_t                        egr_events
);

  localparam int MESSAGE_W = $bits(link_flit_t) - CRC_W;
  localparam int ACK_MESSAGE_W = $bits(link_ack_t) - ACK_CHECK_W;

  typedef logic [LINK_CREDIT_W-1:0] link_credit_t;
  typedef logic [WINDOW_W-1:0] window_t;

  link_credit_t credit_q;
  link_credit_t credit_d;
  logic credit_en;

  window_t window_q;
  window_t window_d;
  logic window_en;

  seq_t next_seq_q;
  seq_t next_seq_d;
  logic next_seq_en;

  seq_t oldest_seq_q;
  seq_t oldest_seq_d;
  logic oldest_seq_en;

  logic [ACK_CHECK_W-1:0] ack_expected_check;
  logic ack_check_ok;
  seq_t ack_distance;
  seq_t sent_count;
  logic ack_outstanding;
  logic ack_accept;
  logic ack_damaged;
  logic ack_nak;
  window_t acked_count;

  link_flit_t flit_s5;
  logic [CRC_W-1:0] crc_s5;

  logic link_valid_q;
  link_flit_t link_flit_q;
  link_flit_t link_flit_d;
  logic link_flit_en;

  logic ack_damaged_q;
  logic ack_nak_q;
  err_report_t err_q;
  err_report_t err_d;

  // read permission
  assign egr_fbuf_read_ok = (credit_q != '0) && (window_q != window_t'(REPLAY_DEPTH));

  // link credits
  assign credit_en = fbuf_egr_read_issue_s3 || (link_credit_return != '0);
  assign credit_d  = credit_q - link_credit_t'(fbuf_egr_read_issue_s3)
      + link_credit_t'(link_credit_return);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= link_credit_t'(LINK_CREDITS);
    end else if (credit_en) begin
      credit_q <= credit_d;
    end
  end

  // acknowledge check
  ro_crc8 #(
      .MESSAGE_W(ACK_MESSAGE_W)
  ) u_ack_crc (
      .message({ack.nak, ack.seq}),
      .crc    (ack_expected_check)
  );

  assign ack_check_ok = ack.check == ack_expected_check;
  assign ack_damaged = ack_valid && !ack_check_ok;
  assign ack_nak = ack_valid && ack_check_ok && ack.nak;

  // a good ack is taken only for a flit on the link and not yet acknowledged
  assign ack_distance = ack.seq - oldest_seq_q;
  assign sent_count = next_seq_q - oldest_seq_q;
  assign ack_outstanding = ack_distance < sent_count;
  assign ack_accept = ack_valid && ack_check_ok && !ack.nak && ack_outstanding;
  assign acked_count = window_t'(ack_distance) + window_t'(1);

  assign oldest_seq_en = ack_accept;
  assign oldest_seq_d = ack.seq + seq_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_seq_q <= '0;
    end else if (oldest_seq_en) begin
      oldest_seq_q <= oldest_seq_d;
    end
  end

  // replay window, reserved at the read issue
  assign window_en = fbuf_egr_read_issue_s3 || ack_accept;
  assign window_d  = window_q + window_t'(fbuf_egr_read_issue_s3) - (ack_accept ? acked_count : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (window_en) begin
      window_q <= window_d;
    end
  end

  // sequence number and crc
  assign next_seq_en = fbuf_egr_flit_valid_s5;
  assign next_seq_d  = next_seq_q + seq_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (next_seq_en) begin
      next_seq_q <= next_seq_d;
    end
  end

  always_comb begin
    flit_s5 = '0;
    flit_s5.data = fbuf_egr_flit_s5.data;
    flit_s5.flow = fbuf_egr_flit_s5.flow;
    flit_s5.head = fbuf_egr_flit_s5.head;
    flit_s5.tail = fbuf_egr_flit_s5.tail;
    flit_s5.stomp = fbuf_egr_flit_s5.stomp;
    flit_s5.seq = next_seq_q;
  end

  ro_crc32 #(
      .MESSAGE_W(MESSAGE_W)
  ) u_link_crc (
      .message(flit_s5[$bits(link_flit_t)-1:CRC_W]),
      .crc    (crc_s5)
  );

  // link register, cleared on the cycle after the last flit
  assign link_flit_en = fbuf_egr_flit_valid_s5 || link_valid_q;

  always_comb begin
    link_flit_d = '0;
    if (fbuf_egr_flit_valid_s5) begin
      link_flit_d = flit_s5;
      link_flit_d.crc = crc_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= fbuf_egr_flit_valid_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_flit_q <= '0;
    end else if (link_flit_en) begin
      link_flit_q <= link_flit_d;
    end
  end

  assign link_valid = link_valid_q;
  assign link_flit  = link_flit_q;

  // acknowledge events and error report
  always_comb begin
    err_d = '0;
    err_d.err_type = ERR_ACK_DAMAGED;
    err_d.info = 16'(ack.seq);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_damaged_q <= 1'b0;
      ack_nak_q <= 1'b0;
    end else begin
      ack_damaged_q <= ack_damaged;
      ack_nak_q <= ack_nak;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (ack_damaged) begin
      err_q <= err_d;
    end
  end

  assign egr_guard_err_valid = ack_damaged_q;
  assign egr_guard_err = err_q;

  always_comb begin
    egr_events = '0;
    egr_events.flit_sent = link_valid_q;
    egr_events.pkt_sent = link_valid_q && link_flit_q.tail;
    egr_events.stomp_sent = link_valid_q && link_flit_q.tail && link_flit_q.stomp;
    egr_events.nak = ack_nak_q;
    egr_events.ack_damaged = ack_damaged_q;
  end

endmodule
