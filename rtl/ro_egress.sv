module ro_egress
  import ro_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the link limits are read here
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
    output logic                              egr_csr_fatal_link,
    output tm_events_t                        egr_events
);

  localparam int MESSAGE_W = $bits(link_flit_t) - CRC_W;
  localparam int ACK_MESSAGE_W = $bits(link_ack_t) - ACK_CHECK_W;
  localparam int SLOT_W = $clog2(REPLAY_DEPTH);
  localparam int REPEAT_W = 9;

  typedef logic [LINK_CREDIT_W-1:0] link_credit_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [REPEAT_W-1:0] repeat_t;
  typedef logic [LIMIT_W-1:0] timer_t;

  typedef struct packed {
    flow_t flow;
    logic head;
    logic tail;
    logic stomp;
  } replay_fields_t;

  localparam int FIELDS_W = $bits(replay_fields_t);

  // check bits of the four data words and of the fields, kept beside the data
  typedef struct packed {
    logic [NUM_WORDS-1:0][ECC_W-1:0] data_check;
    logic [ECC_W-1:0]                fields_check;
    replay_fields_t                  fields;
  } replay_side_t;

  localparam int SIDE_W = $bits(replay_side_t);

  // credits, window and sequence numbers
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

  logic issue_s4_q;
  logic issue_s5_q;
  logic read_issue_s3;

  // acknowledges
  logic [ACK_CHECK_W-1:0] ack_expected_check;
  logic ack_check_ok;
  logic ack_good;
  logic ack_damaged;
  logic ack_nak;
  window_t ack_distance;
  seq_t sent_count;
  logic sent_wrapped;
  logic ack_from_oldest;
  logic ack_before_next;
  logic ack_at_next;
  logic ack_in_sent;
  logic ack_in_reach;
  logic ack_advance;
  logic nak_accept;
  logic ack_taken;
  logic ack_covers_all;
  window_t acked_count;

  // replay control
  logic replay_active_q;
  logic replay_active_d;
  seq_t replay_seq_q;
  seq_t replay_seq;
  seq_t replay_seq_next;
  logic replay_behind;
  logic replay_from_oldest;
  logic replay_at_end;
  logic replay_at_last;
  logic replay_read_s3;
  logic replay_start;
  logic start_request;
  logic nak_start;
  seq_t start_seq;
  logic same_start;

  timer_t timer_q;
  timer_t timer_d;
  logic timer_run;
  logic timer_expired;

  seq_t repeat_seq_q;
  repeat_t repeat_count_q;
  repeat_t repeat_count_d;
  logic repeat_en;
  logic limit_if_repeat;
  logic limit_if_first;
  logic limit_exceeded;
  logic fatal_q;

  // replay buffer
  logic ram_ce;
  slot_t ram_addr;
  replay_fields_t write_fields_s5;
  replay_side_t write_side_s5;
  logic [DATA_W-1:0] read_data_s4;
  replay_side_t read_side_s4;
  logic [DATA_W-1:0] corrected_data_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  // the fields fill the low bits of a word whose upper bits are never stored
  logic [WORD_W-1:0] corrected_fields_word_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_WORDS:0] word_corrected_s4;
  logic [NUM_WORDS:0] word_uncorrectable_s4;
  logic replay_valid_s4_q;
  seq_t replay_seq_s4_q;

  logic replay_valid_s5_q;
  seq_t replay_seq_s5_q;
  logic [DATA_W-1:0] replay_data_s5_q;
  replay_fields_t replay_fields_s5_q;
  logic replay_broken_s5_q;
  logic replay_corrected_s5_q;

  // link stage
  link_flit_t flit_s5;
  logic [CRC_W-1:0] crc_s5;
  logic flit_valid_s5;

  logic link_valid_q;
  link_flit_t link_flit_q;
  link_flit_t link_flit_d;
  logic link_flit_en;

  // events and reports
  logic ack_damaged_q;
  logic ack_nak_q;
  logic replay_start_q;
  logic timer_expired_q;
  logic err_valid_q;
  logic err_valid_d;
  err_report_t err_q;
  err_report_t err_d;

  // read permission
  assign egr_fbuf_read_ok = (credit_q != '0) && (window_q != window_t'(REPLAY_DEPTH))
      && !replay_active_q && !fatal_q;

  assign read_issue_s3 = fbuf_egr_read_issue_s3 || replay_read_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s4_q <= 1'b0;
      issue_s5_q <= 1'b0;
    end else begin
      issue_s4_q <= fbuf_egr_read_issue_s3;
      issue_s5_q <= issue_s4_q;
    end
  end

  // link credits
  assign credit_en = read_issue_s3 || (link_credit_return != '0);
  assign credit_d  = credit_q - link_credit_t'(read_issue_s3) + link_credit_t'(link_credit_return);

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
  assign ack_good = ack_valid && ack_check_ok;
  assign ack_damaged = ack_valid && !ack_check_ok;
  assign ack_nak = ack_good && ack.nak;

  // an ACK is taken for a flit already numbered, a NAK also for the next one
  assign ack_distance = window_t'(ack.seq - oldest_seq_q);
  assign sent_count = next_seq_q - oldest_seq_q;

  // The window tests compare the number with o and n directly rather than through the distance,
  // because a subtraction from the port would put a carry chain ahead of the replay decision.
  assign sent_wrapped = next_seq_q < oldest_seq_q;
  assign ack_from_oldest = ack.seq >= oldest_seq_q;
  assign ack_before_next = ack.seq < next_seq_q;
  assign ack_at_next = ack.seq == next_seq_q;
  assign ack_in_sent = sent_wrapped ? (ack_from_oldest || ack_before_next)
                                    : (ack_from_oldest && ack_before_next);
  assign ack_in_reach = ack_in_sent || ack_at_next;

  assign ack_advance = ack_good && !ack.nak && ack_in_sent;
  assign nak_accept = ack_nak && ack_in_reach;
  assign ack_taken = ack_advance || nak_accept;
  assign acked_count = ack_distance + window_t'(ack_advance);

  assign oldest_seq_en = ack_taken;
  assign oldest_seq_d = oldest_seq_q + seq_t'(acked_count);

  // compared with n directly, so that the end of a replay does not wait for oldest_seq_d
  assign ack_covers_all = (ack_advance && (ack.seq == next_seq_q - seq_t'(1)))
      || (nak_accept && (ack.seq == next_seq_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_seq_q <= '0;
    end else if (oldest_seq_en) begin
      oldest_seq_q <= oldest_seq_d;
    end
  end

  // replay window, reserved at the buffer read
  assign window_en = fbuf_egr_read_issue_s3 || ack_taken;
  assign window_d  = window_q + window_t'(fbuf_egr_read_issue_s3) - (ack_taken ? acked_count : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (window_en) begin
      window_q <= window_d;
    end
  end

  // replay timer
  assign timer_run = (sent_count != '0) && !replay_active_q && !fatal_q
      && (cfg.replay_timeout != '0);
  assign timer_expired = timer_run && !ack_taken && (timer_q >= cfg.replay_timeout);
  assign timer_d = (timer_run && !ack_taken && !timer_expired) ? timer_q + timer_t'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_d;
    end
  end

  // replay start, a NAK first
  assign nak_start = nak_accept && (ack.seq != next_seq_q);
  assign start_request = nak_start || timer_expired;
  assign start_seq = nak_start ? ack.seq : oldest_seq_q;

  // replays in a row from one sequence number, whatever started them
  assign same_start = (repeat_count_q != '0)
      && (nak_start ? (ack.seq == repeat_seq_q) : (oldest_seq_q == repeat_seq_q));

  always_comb begin
    repeat_count_d = repeat_count_q;
    if (ack_advance) begin
      repeat_count_d = '0;
    end else if (start_request) begin
      repeat_count_d = same_start ? repeat_count_q + repeat_t'(1) : repeat_t'(1);
    end
  end

  // both outcomes of the limit compare come from registers, the acknowledge only selects
  assign limit_if_repeat = repeat_count_q + repeat_t'(1) > repeat_t'(cfg.nak_limit);
  assign limit_if_first = cfg.nak_limit == '0;
  assign limit_exceeded = start_request && !fatal_q
      && (same_start ? limit_if_repeat : limit_if_first);
  assign replay_start = start_request && !fatal_q && !limit_exceeded;
  assign repeat_en = (ack_advance || start_request) && !fatal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_seq_q   <= '0;
      repeat_count_q <= '0;
    end else if (repeat_en) begin
      repeat_seq_q   <= start_seq;
      repeat_count_q <= repeat_count_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (limit_exceeded) begin
      fatal_q <= 1'b1;
    end
  end

  // The replay pointer takes the acknowledges of the previous cycle only here, to keep them off
  // the path from the ack port. A start begins at o, which the NAK or the timer left at the start
  // number, and a pointer that an acknowledge has passed moves up to o. The held pointer lies at
  // most REPLAY_DEPTH behind o, and never ahead of n, so one subtraction tells which.
  assign replay_behind = seq_t'(oldest_seq_q - replay_seq_q - seq_t'(1)) < seq_t'(REPLAY_DEPTH);
  assign replay_from_oldest = replay_start_q || replay_behind;
  assign replay_seq = replay_from_oldest ? oldest_seq_q : replay_seq_q;

  // both candidates compared with n and n-1 beside the select
  assign replay_at_end = replay_from_oldest ? (oldest_seq_q == next_seq_q)
      : (replay_seq_q == next_seq_q);
  assign replay_at_last = replay_from_oldest ? (oldest_seq_q == next_seq_q - seq_t'(1))
      : (replay_seq_q == next_seq_q - seq_t'(1));

  // The first replay read waits until no buffer flit is in s4 or s5, because the s5 flit writes
  // the single-port replay RAM and both must be numbered before the replay end is known.
  assign replay_read_s3 = replay_active_q && !fatal_q && (credit_q != '0) && !issue_s4_q
      && !issue_s5_q && !replay_at_end;

  assign replay_seq_next = replay_seq + seq_t'(replay_read_s3);

  assign replay_active_d = !fatal_q && !limit_exceeded && (replay_start
      || (replay_active_q && !(replay_read_s3 ? replay_at_last : replay_at_end) && !ack_covers_all));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
    end else begin
      replay_active_q <= replay_active_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_seq_q <= '0;
    end else if (replay_active_q) begin
      replay_seq_q <= replay_seq_next;
    end
  end

  // replay buffer, written with each new flit in s5 and read only while replaying
  assign ram_ce = fbuf_egr_flit_valid_s5 || replay_read_s3;
  assign ram_addr = fbuf_egr_flit_valid_s5 ? slot_t'(next_seq_q) : slot_t'(replay_seq);

  assign write_fields_s5 = '{
          flow : fbuf_egr_flit_s5.flow,
          head: fbuf_egr_flit_s5.head,
          tail: fbuf_egr_flit_s5.tail,
          stomp: fbuf_egr_flit_s5.stomp
      };
  assign write_side_s5.fields = write_fields_s5;

  ro_secded_enc u_fields_enc (
      .data (WORD_W'(write_fields_s5)),
      .check(write_side_s5.fields_check)
  );

  // data in the macro, check bits and fields in flops beside it
  ro_ram_sp #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(DATA_W)
  ) u_replay_data (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (fbuf_egr_flit_valid_s5),
      .addr (ram_addr),
      .wdata(fbuf_egr_flit_s5.data),
      .rdata(read_data_s4)
  );

  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_data_word
    ro_secded_enc u_enc (
        .data (fbuf_egr_flit_s5.data[word*WORD_W+:WORD_W]),
        .check(write_side_s5.data_check[word])
    );

    ro_secded_dec u_dec (
        .data          (read_data_s4[word*WORD_W+:WORD_W]),
        .check         (read_side_s4.data_check[word]),
        .corrected_data(corrected_data_s4[word*WORD_W+:WORD_W]),
        .corrected     (word_corrected_s4[word]),
        .uncorrectable (word_uncorrectable_s4[word])
    );
  end

  ro_ram_sp #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(SIDE_W)
  ) u_replay_side (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (fbuf_egr_flit_valid_s5),
      .addr (ram_addr),
      .wdata(write_side_s5),
      .rdata(read_side_s4)
  );

  ro_secded_dec u_fields_dec (
      .data          (WORD_W'(read_side_s4.fields)),
      .check         (read_side_s4.fields_check),
      .corrected_data(corrected_fields_word_s4),
      .corrected     (word_corrected_s4[NUM_WORDS]),
      .uncorrectable (word_uncorrectable_s4[NUM_WORDS])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_s4_q <= 1'b0;
      replay_valid_s5_q <= 1'b0;
    end else begin
      replay_valid_s4_q <= replay_read_s3;
      replay_valid_s5_q <= replay_valid_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_read_s3) begin
      replay_seq_s4_q <= replay_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_valid_s4_q) begin
      replay_seq_s5_q <= replay_seq_s4_q;
      replay_data_s5_q <= corrected_data_s4;
      replay_fields_s5_q <= replay_fields_t'(corrected_fields_word_s4[FIELDS_W-1:0]);
      replay_broken_s5_q <= |word_uncorrectable_s4;
      replay_corrected_s5_q <= |word_corrected_s4;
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

  assign flit_valid_s5 = fbuf_egr_flit_valid_s5 || replay_valid_s5_q;

  // A copy with an uncorrectable error leaves as a stomped tail of zero data with a good crc, so
  // the receiver accepts it and ends the packet. Dropping it instead would stall the receiver on
  // its pending NAK until the NAK limit breaks the link. Flow and head go out as stored, even when
  // their own check bits show a double error.
  always_comb begin
    flit_s5 = '0;
    if (replay_valid_s5_q && replay_broken_s5_q) begin
      flit_s5.data  = '0;
      flit_s5.flow  = replay_fields_s5_q.flow;
      flit_s5.head  = replay_fields_s5_q.head;
      flit_s5.tail  = 1'b1;
      flit_s5.stomp = 1'b1;
      flit_s5.seq   = replay_seq_s5_q;
    end else if (replay_valid_s5_q) begin
      flit_s5.data  = replay_data_s5_q;
      flit_s5.flow  = replay_fields_s5_q.flow;
      flit_s5.head  = replay_fields_s5_q.head;
      flit_s5.tail  = replay_fields_s5_q.tail;
      flit_s5.stomp = replay_fields_s5_q.stomp;
      flit_s5.seq   = replay_seq_s5_q;
    end else begin
      flit_s5.data  = fbuf_egr_flit_s5.data;
      flit_s5.flow  = fbuf_egr_flit_s5.flow;
      flit_s5.head  = fbuf_egr_flit_s5.head;
      flit_s5.tail  = fbuf_egr_flit_s5.tail;
      flit_s5.stomp = fbuf_egr_flit_s5.stomp;
      flit_s5.seq   = next_seq_q;
    end
  end

  ro_crc32 #(
      .MESSAGE_W(MESSAGE_W)
  ) u_link_crc (
      .message(flit_s5[$bits(link_flit_t)-1:CRC_W]),
      .crc    (crc_s5)
  );

  // link register, cleared on the cycle after the last flit
  assign link_flit_en = flit_valid_s5 || link_valid_q;

  always_comb begin
    link_flit_d = '0;
    if (flit_valid_s5) begin
      link_flit_d = flit_s5;
      link_flit_d.crc = crc_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= flit_valid_s5;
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

  // error report, one a cycle, the fatal one first. A refused replay always comes with a NAK or a
  // timer expiry, so the report is valid without the limit compare, which only picks the type and
  // the number at the end.
  assign err_valid_d = ack_nak || timer_expired || ack_damaged;

  always_comb begin
    err_d = '0;
    if (ack_nak) begin
      err_d.err_type = ERR_NAK;
      err_d.info = 16'(ack.seq);
    end else if (timer_expired) begin
      err_d.err_type = ERR_REPLAY_TIMEOUT;
      err_d.info = 16'(oldest_seq_q);
    end else if (ack_damaged) begin
      err_d.err_type = ERR_ACK_DAMAGED;
      err_d.info = 16'(ack.seq);
    end
    if (limit_exceeded) begin
      err_d.err_type = ERR_NAK_LIMIT;
      err_d.info = 16'(start_seq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      ack_damaged_q <= 1'b0;
      ack_nak_q <= 1'b0;
      replay_start_q <= 1'b0;
      timer_expired_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid_d;
      ack_damaged_q <= ack_damaged;
      ack_nak_q <= ack_nak;
      replay_start_q <= replay_start;
      timer_expired_q <= timer_expired;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (err_valid_d) begin
      err_q <= err_d;
    end
  end

  assign egr_csr_fatal_link = fatal_q;

  assign egr_guard_err_valid = err_valid_q;
  assign egr_guard_err = err_q;

  always_comb begin
    egr_events = '0;
    egr_events.flit_sent = link_valid_q;
    egr_events.pkt_sent = link_valid_q && link_flit_q.tail;
    egr_events.stomp_sent = link_valid_q && link_flit_q.tail && link_flit_q.stomp;
    egr_events.ecc_corrected = replay_valid_s5_q && replay_corrected_s5_q && !replay_broken_s5_q;
    egr_events.ecc_uncorrectable = replay_valid_s5_q && replay_broken_s5_q;
    egr_events.replay = replay_start_q;
    egr_events.nak = ack_nak_q;
    egr_events.ack_damaged = ack_damaged_q;
    egr_events.replay_timeout = timer_expired_q;
  end

endmodule
