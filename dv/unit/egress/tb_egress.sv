module tb_egress;
  import ro_pkg::*;

  localparam int MESSAGE_W = $bits(link_flit_t) - CRC_W;
  localparam int ACK_MESSAGE_W = 1 + SEQ_W;
  localparam logic [31:0] LINK_POLY = 32'h1EDC6F41;
  localparam logic [7:0] ACK_POLY = 8'h07;
  localparam int SHORT_W = 37;

  logic clk = 1'b0;
  logic rst_n;

  csr_cfg_t cfg;
  logic egr_fbuf_read_ok;
  logic fbuf_egr_read_issue_s3;
  logic fbuf_egr_flit_valid_s5;
  buf_flit_t fbuf_egr_flit_s5;
  logic link_valid;
  link_flit_t link_flit;
  logic [CREDIT_RETURN_W-1:0] link_credit_return;
  logic ack_valid;
  link_ack_t ack;
  logic egr_guard_err_valid;
  err_report_t egr_guard_err;
  tm_events_t egr_events;

  int errors = 0;

  always #5 clk = ~clk;

  // reference definitions, one bit at a time
  function automatic logic [31:0] serial_crc32(input logic [MESSAGE_W-1:0] message);
    logic [31:0] crc;
    logic feedback;
    crc = 32'hFFFFFFFF;
    for (int i = MESSAGE_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ message[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ LINK_POLY;
    end
    return crc;
  endfunction

  function automatic logic [31:0] serial_crc32_short(input logic [SHORT_W-1:0] message);
    logic [31:0] crc;
    logic feedback;
    crc = 32'hFFFFFFFF;
    for (int i = SHORT_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ message[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ LINK_POLY;
    end
    return crc;
  endfunction

  function automatic logic [7:0] serial_crc8(input logic nak, input seq_t seq);
    logic [ACK_MESSAGE_W-1:0] message;
    logic [7:0] crc;
    logic feedback;
    message = {nak, seq};
    crc = 8'h00;
    for (int i = ACK_MESSAGE_W - 1; i >= 0; i--) begin
      feedback = crc[7] ^ message[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ ACK_POLY;
    end
    return crc;
  endfunction

  function automatic logic [255:0] random_data();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  ro_egress u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .egr_fbuf_read_ok      (egr_fbuf_read_ok),
      .fbuf_egr_read_issue_s3(fbuf_egr_read_issue_s3),
      .fbuf_egr_flit_valid_s5(fbuf_egr_flit_valid_s5),
      .fbuf_egr_flit_s5      (fbuf_egr_flit_s5),
      .link_valid            (link_valid),
      .link_flit             (link_flit),
      .link_credit_return    (link_credit_return),
      .ack_valid             (ack_valid),
      .ack                   (ack),
      .egr_guard_err_valid   (egr_guard_err_valid),
      .egr_guard_err         (egr_guard_err),
      .egr_events            (egr_events)
  );

  // crc modules on their own
  logic [      SHORT_W-1:0] short_message;
  logic [             31:0] short_crc;
  logic [    MESSAGE_W-1:0] long_message;
  logic [             31:0] long_crc;
  logic [ACK_MESSAGE_W-1:0] ack_message;
  logic [              7:0] ack_crc;

  ro_crc32 #(
      .MESSAGE_W(SHORT_W)
  ) u_short_crc (
      .message(short_message),
      .crc    (short_crc)
  );

  ro_crc32 #(
      .MESSAGE_W(MESSAGE_W)
  ) u_long_crc (
      .message(long_message),
      .crc    (long_crc)
  );

  ro_crc8 #(
      .MESSAGE_W(ACK_MESSAGE_W)
  ) u_ack_crc (
      .message(ack_message),
      .crc    (ack_crc)
  );

  // buffer model, fixed two cycles from read issue to s5
  bit source_enable;
  int issue_percent;
  int issued_count;
  buf_flit_t flit_s4;
  logic flit_valid_s4;
  buf_flit_t issued_flit;
  buf_flit_t expected_flits[$];

  always @(negedge clk) begin
    fbuf_egr_read_issue_s3 <= 1'b0;
    if (rst_n && source_enable && egr_fbuf_read_ok && (int'($urandom_range(
            99
        )) < issue_percent)) begin
      fbuf_egr_read_issue_s3 <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_s4 <= 1'b0;
      fbuf_egr_flit_valid_s5 <= 1'b0;
      flit_s4 <= '0;
      fbuf_egr_flit_s5 <= '0;
      issued_count <= 0;
    end else begin
      flit_valid_s4 <= fbuf_egr_read_issue_s3;
      if (fbuf_egr_read_issue_s3) begin
        issued_flit.data  = random_data();
        issued_flit.flow  = flow_t'($urandom);
        issued_flit.head  = 1'($urandom);
        issued_flit.tail  = 1'($urandom);
        issued_flit.stomp = $urandom_range(7) == 0;
        flit_s4 <= issued_flit;
        expected_flits.push_back(issued_flit);
        issued_count <= issued_count + 1;
      end
      fbuf_egr_flit_valid_s5 <= flit_valid_s4;
      fbuf_egr_flit_s5 <= flit_valid_s4 ? flit_s4 : '0;
    end
  end

  // link partner
  int received_count;
  int returned_count;
  int partner_held;
  bit return_enable;
  int return_percent;
  seq_t expected_seq;
  seq_t last_received_seq;
  int flit_sent_count;
  int pkt_sent_count;
  int stomp_sent_count;
  int nak_count;
  int damaged_count;
  buf_flit_t expected_flit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_count <= 0;
      expected_seq   <= '0;
    end else if (link_valid) begin
      if (expected_flits.size() == 0) begin
        $error("link flit with nothing issued");
        errors++;
      end else begin
        expected_flit = expected_flits.pop_front();
        if (link_flit.data !== expected_flit.data || link_flit.flow !== expected_flit.flow
            || link_flit.head !== expected_flit.head || link_flit.tail !== expected_flit.tail
            || link_flit.stomp !== expected_flit.stomp) begin
          $error("link flit %0d differs from the issued flit", received_count);
          errors++;
        end
      end
      if (link_flit.seq !== expected_seq) begin
        $error("seq %0d, expected %0d", link_flit.seq, expected_seq);
        errors++;
      end
      if (link_flit.crc !== serial_crc32(
              {link_flit.data, link_flit.flow, link_flit.head,
                                          link_flit.tail, link_flit.stomp, link_flit.seq}
          )) begin
        $error("crc %h wrong on seq %0d", link_flit.crc, link_flit.seq);
        errors++;
      end
      expected_seq <= expected_seq + seq_t'(1);
      last_received_seq <= link_flit.seq;
      received_count <= received_count + 1;
    end
  end

  always @(negedge clk) begin
    int amount;
    link_credit_return <= '0;
    if (rst_n && return_enable && (int'($urandom_range(99)) < return_percent)) begin
      amount = int'($urandom_range(3));
      if (amount > partner_held) amount = partner_held;
      link_credit_return <= CREDIT_RETURN_W'(unsigned'(amount));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_count <= 0;
    end else begin
      returned_count <= returned_count + int'(link_credit_return);
    end
  end

  assign partner_held = received_count - returned_count;

  // events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_sent_count <= 0;
      pkt_sent_count <= 0;
      stomp_sent_count <= 0;
      nak_count <= 0;
      damaged_count <= 0;
    end else begin
      flit_sent_count <= flit_sent_count + int'(egr_events.flit_sent);
      pkt_sent_count <= pkt_sent_count + int'(egr_events.pkt_sent);
      stomp_sent_count <= stomp_sent_count + int'(egr_events.stomp_sent);
      nak_count <= nak_count + int'(egr_events.nak);
      damaged_count <= damaged_count + int'(egr_events.ack_damaged);
      if (egr_events.pkt_sent !== (link_valid && link_flit.tail)) begin
        $error("pkt_sent event wrong");
        errors++;
      end
      if (egr_events.stomp_sent !== (link_valid && link_flit.tail && link_flit.stomp)) begin
        $error("stomp_sent event wrong");
        errors++;
      end
      if (egr_guard_err_valid !== egr_events.ack_damaged) begin
        $error("damaged acknowledge reported without its event");
        errors++;
      end
    end
  end

  // credit and window bookkeeping against the unit
  int   model_credit;
  int   acked_count;
  seq_t model_oldest;
  seq_t ack_distance;
  seq_t sent_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_count  = 0;
      model_oldest = '0;
    end else if (ack_valid && ack.check == serial_crc8(ack.nak, ack.seq) && !ack.nak) begin
      ack_distance = ack.seq - model_oldest;
      sent_count   = expected_seq + seq_t'(link_valid) - model_oldest;
      if (ack_distance < sent_count) begin
        acked_count  = acked_count + int'(ack_distance) + 1;
        model_oldest = ack.seq + seq_t'(1);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      model_credit = LINK_CREDITS - issued_count + returned_count;
      if (int'(u_dut.credit_q) != model_credit) begin
        $error("credits %0d, model %0d", u_dut.credit_q, model_credit);
        errors++;
      end
      if (int'(u_dut.window_q) != issued_count - acked_count) begin
        $error("window %0d, model %0d", u_dut.window_q, issued_count - acked_count);
        errors++;
      end
      if (issued_count - returned_count > LINK_CREDITS) begin
        $error("more than LINK_CREDITS flits without a credit");
        errors++;
      end
      if (egr_fbuf_read_ok !== (model_credit != 0 && issued_count - acked_count != REPLAY_DEPTH))
      begin
        $error("read_ok %0b with credits %0d window %0d", egr_fbuf_read_ok, model_credit,
               issued_count - acked_count);
        errors++;
      end
    end
  end

  // acknowledge driver, called on a falling edge
  task automatic send_ack(input logic nak, input seq_t seq, input bit damage);
    ack_valid = 1'b1;
    ack.nak   = nak;
    ack.seq   = seq;
    ack.check = serial_crc8(nak, seq) ^ (damage ? 8'h01 << $urandom_range(7) : 8'h00);
    @(negedge clk);
    ack_valid = 1'b0;
    ack = '0;
  endtask

  // partner acknowledge of everything received so far
  task automatic ack_received();
    send_ack(1'b0, last_received_seq, 1'b0);
  endtask

  task automatic wait_idle();
    source_enable = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  task automatic expect_ignored(input string what, input logic nak, input seq_t seq,
                                input bit damage);
    seq_t oldest;
    int   window;
    int   damaged_before;
    int   nak_before;
    oldest = u_dut.oldest_seq_q;
    window = int'(u_dut.window_q);
    damaged_before = damaged_count;
    nak_before = nak_count;
    send_ack(nak, seq, damage);
    @(negedge clk);
    if (u_dut.oldest_seq_q !== oldest || int'(u_dut.window_q) != window) begin
      $error("%s changed the window", what);
      errors++;
    end
    if (damaged_count != damaged_before + int'(damage)) begin
      $error("%s: ack_damaged count %0d, expected %0d", what, damaged_count,
             damaged_before + int'(damage));
      errors++;
    end
    if (nak_count != nak_before + int'(nak && !damage)) begin
      $error("%s: nak count wrong", what);
      errors++;
    end
  endtask

  // error report of a damaged acknowledge
  always @(posedge clk) begin
    if (rst_n && egr_guard_err_valid) begin
      if (egr_guard_err.err_type != ERR_ACK_DAMAGED || egr_guard_err.flow != '0) begin
        $error("damaged acknowledge logged as %s", egr_guard_err.err_type.name());
        errors++;
      end
    end
  end

  // guard with a buffer model that keeps its counts consistent
  count_t fbuf_free_count;
  count_t fbuf_guard_read_count;
  count_t ing_guard_open_count;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  logic [3:0] report_valid;
  err_report_t [3:0] report;
  logic guard_csr_log_valid;
  err_report_t guard_csr_log_entry;
  logic [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count;
  logic guard_csr_log_overflow;
  logic csr_guard_log_pop;
  logic csr_guard_log_clear_overflow;
  logic guard_csr_fatal_accounting;
  tm_events_t guard_events;

  ro_guard u_guard (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .fbuf_free_count             (fbuf_free_count),
      .fbuf_guard_read_count       (fbuf_guard_read_count),
      .ing_guard_open_count        (ing_guard_open_count),
      .ing_guard_pkt_in_valid_s1   (ing_guard_pkt_in_valid_s1),
      .ing_guard_pkt_in_s1         (ing_guard_pkt_in_s1),
      .fbuf_pkt_end_valid_s3       (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3             (fbuf_pkt_end_s3),
      .ing_guard_err_valid         (report_valid[0]),
      .ing_guard_err               (report[0]),
      .fbuf_guard_err_valid        (report_valid[1]),
      .fbuf_guard_err              (report[1]),
      .sched_guard_err_valid       (report_valid[2]),
      .sched_guard_err             (report[2]),
      .egr_guard_err_valid         (report_valid[3]),
      .egr_guard_err               (report[3]),
      .guard_csr_log_valid         (guard_csr_log_valid),
      .guard_csr_log_entry         (guard_csr_log_entry),
      .guard_csr_log_count         (guard_csr_log_count),
      .guard_csr_log_overflow      (guard_csr_log_overflow),
      .csr_guard_log_pop           (csr_guard_log_pop),
      .csr_guard_log_clear_overflow(csr_guard_log_clear_overflow),
      .guard_csr_fatal_accounting  (guard_csr_fatal_accounting),
      .guard_events                (guard_events)
  );

  bit   buffer_enable;
  bit   buffer_leak;
  logic write_valid;
  logic write_tail;
  logic read_valid;
  int   stored_lengths[$];
  int   head_length;

  always @(negedge clk) begin
    write_valid <= 1'b0;
    write_tail  <= 1'b0;
    read_valid  <= 1'b0;
    if (rst_n && buffer_enable) begin
      if (fbuf_free_count > 1 && $urandom_range(1) == 1) begin
        write_valid <= 1'b1;
        write_tail  <= ing_guard_open_count == count_t'(MAX_PKT_LEN - 1) || $urandom_range(3) == 0;
      end
      if (stored_lengths.size() != 0 && $urandom_range(1) == 1) begin
        read_valid <= 1'b1;
      end
    end
  end

  assign ing_guard_pkt_in_valid_s1 = write_valid && write_tail;
  assign ing_guard_pkt_in_s1 = '{flow : '0, len: len_t'(ing_guard_open_count + 1)};
  assign fbuf_pkt_end_valid_s3 = read_valid && (int'(fbuf_guard_read_count) + 1 == head_length);
  assign fbuf_pkt_end_s3 = '{flow : '0, len: len_t'(fbuf_guard_read_count + 1), stomp: 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fbuf_free_count <= count_t'(BUF_FLITS);
      ing_guard_open_count <= '0;
      fbuf_guard_read_count <= '0;
      stored_lengths.delete();
      head_length <= 0;
    end else begin
      fbuf_free_count <= fbuf_free_count - count_t'(write_valid) + count_t'(read_valid)
          + count_t'(buffer_leak);
      if (write_valid) begin
        ing_guard_open_count <= write_tail ? '0 : ing_guard_open_count + 1;
        if (write_tail) stored_lengths.push_back(int'(ing_guard_open_count) + 1);
      end
      if (read_valid) begin
        if (fbuf_pkt_end_valid_s3) begin
          fbuf_guard_read_count <= '0;
          void'(stored_lengths.pop_front());
        end else begin
          fbuf_guard_read_count <= fbuf_guard_read_count + 1;
        end
      end
      head_length <= stored_lengths.size() != 0 ? stored_lengths[0] : 0;
    end
  end

  function automatic err_report_t make_report(input err_type_e err_type, input int tag);
    err_report_t value;
    value.err_type = err_type;
    value.flow = flow_t'(tag);
    value.info = 16'(unsigned'(tag));
    return value;
  endfunction

  // pop the oldest entry and compare, called on a falling edge
  task automatic pop_expect(input err_report_t expected);
    if (!guard_csr_log_valid) begin
      $error("error log empty, expected %s", expected.err_type.name());
      errors++;
      return;
    end
    if (guard_csr_log_entry !== expected) begin
      $error("error log entry %h, expected %h", guard_csr_log_entry, expected);
      errors++;
    end
    csr_guard_log_pop = 1'b1;
    @(negedge clk);
    csr_guard_log_pop = 1'b0;
  endtask

  task automatic guard_test();
    err_report_t expected[$];
    int tag;

    // consistent traffic raises nothing
    buffer_enable = 1'b1;
    repeat (400) @(negedge clk);
    buffer_enable = 1'b0;
    repeat (MAX_PKT_LEN * 2 + 4) @(negedge clk);
    if (guard_csr_fatal_accounting || guard_csr_log_valid) begin
      $error("accounting fault raised on consistent counts");
      errors++;
    end

    // four reports in one cycle are logged in unit order
    report_valid <= 4'b1111;
    for (int unit = 0; unit < 4; unit++) begin
      report[unit] <= make_report(ERR_PARITY, unit + 1);
      expected.push_back(make_report(ERR_PARITY, unit + 1));
    end
    @(negedge clk);
    report_valid <= '0;
    if (int'(guard_csr_log_count) != 4) begin
      $error("log count %0d after four reports", guard_csr_log_count);
      errors++;
    end
    while (expected.size() != 0) pop_expect(expected.pop_front());

    // fill past the depth, the first ERRLOG_DEPTH stay
    tag = 0;
    for (int cycle = 0; cycle < ERRLOG_DEPTH / 4 + 2; cycle++) begin
      for (int unit = 0; unit < 4; unit++) begin
        tag++;
        report[unit] <= make_report(ERR_STALL, tag);
        if (tag <= ERRLOG_DEPTH) expected.push_back(make_report(ERR_STALL, tag));
      end
      report_valid <= 4'b1111;
      @(negedge clk);
    end
    report_valid <= '0;
    @(negedge clk);
    if (int'(guard_csr_log_count) != ERRLOG_DEPTH || !guard_csr_log_overflow) begin
      $error("full log count %0d overflow %0b", guard_csr_log_count, guard_csr_log_overflow);
      errors++;
    end

    // pop and report in one cycle on a full log both take effect
    report_valid <= 4'b0001;
    report[0] <= make_report(ERR_NAK, 99);
    expected.push_back(make_report(ERR_NAK, 99));
    pop_expect(expected.pop_front());
    report_valid <= '0;
    if (int'(guard_csr_log_count) != ERRLOG_DEPTH) begin
      $error("pop with a report changed the count to %0d", guard_csr_log_count);
      errors++;
    end

    // the flag stays until it is cleared
    csr_guard_log_clear_overflow <= 1'b1;
    @(negedge clk);
    csr_guard_log_clear_overflow <= 1'b0;
    if (guard_csr_log_overflow) begin
      $error("overflow flag not cleared");
      errors++;
    end
    while (expected.size() != 0) pop_expect(expected.pop_front());
    @(negedge clk);
    if (guard_csr_log_valid || guard_csr_log_entry !== '0) begin
      $error("log not empty after the pops");
      errors++;
    end

    // a lost free entry is fatal and logged once
    buffer_leak <= 1'b1;
    @(negedge clk);
    buffer_leak <= 1'b0;
    repeat (5) @(negedge clk);
    if (!guard_csr_fatal_accounting || int'(guard_csr_log_count) != 1) begin
      $error("accounting fault: fatal %0b, %0d log entries", guard_csr_fatal_accounting,
             guard_csr_log_count);
      errors++;
    end
    if (guard_csr_log_entry.err_type != ERR_ACCOUNTING
        || int'(guard_csr_log_entry.info) != BUF_FLITS + 1) begin
      $error("accounting entry %h", guard_csr_log_entry);
      errors++;
    end
    if (guard_events !== '0) begin
      $error("guard events driven");
      errors++;
    end
  endtask

  initial begin
    string test_name;
    seq_t  oldest;
    seq_t  future_seq;

    cfg = '0;
    rst_n = 1'b0;
    source_enable = 1'b0;
    return_enable = 1'b0;
    issue_percent = 100;
    return_percent = 100;
    ack_valid = 1'b0;
    ack = '0;
    buffer_enable = 1'b0;
    buffer_leak = 1'b0;
    report_valid = '0;
    report = '0;
    csr_guard_log_pop = 1'b0;
    csr_guard_log_clear_overflow = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "egress";
    short_message = '0;
    long_message  = '0;
    ack_message   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // crc modules against the serial definition
    for (int i = 0; i < 200; i++) begin
      short_message = SHORT_W'({$urandom, $urandom});
      long_message  = MESSAGE_W'({random_data(), $urandom});
      ack_message   = ACK_MESSAGE_W'($urandom);
      #1;
      if (short_crc !== serial_crc32_short(short_message)) begin
        $error("crc32 of %0d bits wrong for %h", SHORT_W, short_message);
        errors++;
      end
      if (long_crc !== serial_crc32(long_message)) begin
        $error("crc32 of %0d bits wrong", MESSAGE_W);
        errors++;
      end
      if (ack_crc !== serial_crc8(ack_message[SEQ_W], ack_message[SEQ_W-1:0])) begin
        $error("crc8 wrong for %h", ack_message);
        errors++;
      end
    end
    long_message = '0;
    #1;
    if (long_crc !== serial_crc32('0)) begin
      $error("crc32 of the zero message wrong");
      errors++;
    end

    // credits run out with no return and no ack
    @(negedge clk);
    source_enable = 1'b1;
    repeat (LINK_CREDITS + 10) @(negedge clk);
    if (issued_count != LINK_CREDITS || egr_fbuf_read_ok) begin
      $error("issued %0d flits on %0d credits", issued_count, LINK_CREDITS);
      errors++;
    end

    // credits back, the window fills while nothing is acknowledged
    return_enable = 1'b1;
    repeat (REPLAY_DEPTH + 40) @(negedge clk);
    if (issued_count != REPLAY_DEPTH || int'(u_dut.window_q) != REPLAY_DEPTH || egr_fbuf_read_ok)
    begin
      $error("window did not stop at %0d (issued %0d)", REPLAY_DEPTH, issued_count);
      errors++;
    end
    wait_idle();

    // partial ack frees part of the window
    oldest = u_dut.oldest_seq_q;
    send_ack(1'b0, oldest + seq_t'(2), 1'b0);
    if (u_dut.oldest_seq_q !== oldest + seq_t'(3)) begin
      $error("ack of three flits not taken");
      errors++;
    end

    // acknowledges that must not move the window
    oldest = u_dut.oldest_seq_q;
    expect_ignored("stale ack", 1'b0, oldest - seq_t'(1), 1'b0);
    expect_ignored("ack of an unsent seq", 1'b0, u_dut.next_seq_q, 1'b0);
    expect_ignored("damaged ack", 1'b0, oldest + seq_t'(1), 1'b1);
    expect_ignored("damaged nak", 1'b1, oldest, 1'b1);
    expect_ignored("nak", 1'b1, oldest, 1'b0);
    ack_received();
    expect_ignored("repeated ack", 1'b0, u_dut.next_seq_q - seq_t'(1), 1'b0);

    // random traffic with a cumulative ack now and then
    issue_percent  = 80;
    return_percent = 60;
    source_enable  = 1'b1;
    for (int round = 0; round < 300; round++) begin
      repeat ($urandom_range(1, 12)) @(negedge clk);
      case ($urandom_range(
          9
      ))
        0: send_ack(1'b0, last_received_seq, 1'b1);
        1: begin
          oldest = u_dut.oldest_seq_q;
          future_seq = oldest + seq_t'(REPLAY_DEPTH + 1);
          send_ack(1'b0, future_seq, 1'b0);
          if (u_dut.oldest_seq_q !== oldest) begin
            $error("ack beyond the window taken");
            errors++;
          end
        end
        default: ack_received();
      endcase
    end

    // drain
    wait_idle();
    ack_received();
    repeat (40) @(negedge clk);
    if (int'(u_dut.window_q) != 0 || int'(u_dut.credit_q) != LINK_CREDITS) begin
      $error("after the drain window %0d credits %0d", u_dut.window_q, u_dut.credit_q);
      errors++;
    end
    if (received_count != issued_count || expected_flits.size() != 0) begin
      $error("issued %0d flits, received %0d", issued_count, received_count);
      errors++;
    end
    if (flit_sent_count != received_count) begin
      $error("flit_sent counted %0d of %0d", flit_sent_count, received_count);
      errors++;
    end
    if (damaged_count == 0 || nak_count != 1) begin
      $error("damaged %0d nak %0d", damaged_count, nak_count);
      errors++;
    end

    guard_test();

    $display("flits %0d, packets %0d, stomps %0d, damaged acks %0d", received_count,
             pkt_sent_count, stomp_sent_count, damaged_count);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $error("TEST %s FAILED with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
