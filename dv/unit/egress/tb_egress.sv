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
  logic egr_csr_fatal_link;
  logic fatal_link_seen;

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
      .egr_csr_fatal_link    (egr_csr_fatal_link),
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
  int source_limit;
  int issue_percent;
  int issued_count;
  buf_flit_t flit_s4;
  logic flit_valid_s4;
  buf_flit_t issued_flit;
  buf_flit_t expected_flits[$];
  buf_flit_t issued_flits[$];

  always @(negedge clk) begin
    fbuf_egr_read_issue_s3 <= 1'b0;
    if (rst_n && source_enable && egr_fbuf_read_ok && issued_count < source_limit
        && (int'($urandom_range(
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
        issued_flits.push_back(issued_flit);
        issued_count <= issued_count + 1;
      end
      fbuf_egr_flit_valid_s5 <= flit_valid_s4;
      fbuf_egr_flit_s5 <= flit_valid_s4 ? flit_s4 : '0;
    end
  end

  // link partner: a go-back-N receiver with credit return and an acknowledge path
  typedef struct {
    logic nak;
    seq_t seq;
    int   due;
  } ack_entry_t;

  int cycle_count;
  int received_count;
  int returned_count;
  int partner_held;
  bit return_enable;
  int return_budget;
  int return_percent;
  seq_t last_received_seq;
  seq_t frontier;
  int copy_count;
  int broken_count;
  bit allow_broken;
  buf_flit_t expected_flit;
  link_flit_t first_copy[int];
  int arrivals[int];
  int damage_mask[int];
  int damage_plan[int];
  flow_t stored_flow[int];

  bit receiver_auto;
  seq_t receiver_expected;
  int accepted_count;
  bit nak_pending;
  int ack_delay;
  int nak_delay;
  int last_due;
  ack_entry_t ack_queue[$];
  int lose_ack[int];
  int damage_ack_count;
  int first_copy_cycle;
  seq_t copy_seqs[$];
  int copy_cycles[$];
  int new_cycles[$];
  int nak_cycle;
  int advance_cycle;
  int advance_at_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
    end
  end

  function automatic bit same_content(input link_flit_t flit, input buf_flit_t expected);
    return flit.data === expected.data && flit.flow === expected.flow && flit.head === expected.head
        && flit.tail === expected.tail && flit.stomp === expected.stomp;
  endfunction

  // an uncorrectable copy: zero data, stomped tail, flow as stored and everything else as first sent
  function automatic bit stomp_copy(input link_flit_t flit, input link_flit_t first);
    flow_t flow;
    flow = stored_flow.exists(int'(first.seq)) ? stored_flow[int'(first.seq)] : first.flow;
    return flit.data === '0 && flit.flow === flow && flit.head === first.head && flit.tail === 1'b1
        && flit.stomp === 1'b1 && flit.seq === first.seq;
  endfunction

  function automatic void queue_ack(input logic nak, input seq_t seq, input int delay);
    ack_entry_t entry;
    entry.nak = nak;
    entry.seq = seq;
    entry.due = cycle_count + delay;
    if (entry.due < last_due) entry.due = last_due;
    last_due = entry.due;
    ack_queue.push_back(entry);
  endfunction

  // new flits at the frontier, copies behind it
  always @(posedge clk or negedge rst_n) begin
    bit first_send;
    bit damaged;
    int distance;
    if (!rst_n) begin
      received_count <= 0;
      frontier <= '0;
      copy_count <= 0;
      broken_count <= 0;
      first_copy_cycle <= -1;
    end else if (link_valid) begin
      first_send = link_flit.seq == frontier;
      damaged = link_flit.crc !== serial_crc32({link_flit.data, link_flit.flow, link_flit.head, link_flit.tail, link_flit.stomp,
           link_flit.seq});
      if (first_send) begin
        if (expected_flits.size() == 0) begin
          $error("link flit with nothing issued");
          errors++;
        end else begin
          expected_flit = expected_flits.pop_front();
          if (!same_content(link_flit, expected_flit)) begin
            $error("link flit %0d differs from the issued flit", received_count);
            errors++;
          end
        end
        if (damaged) begin
          $error("crc %h wrong on seq %0d", link_flit.crc, link_flit.seq);
          errors++;
        end
        first_copy[int'(link_flit.seq)] = link_flit;
        arrivals[int'(link_flit.seq)]   = 0;
        damage_mask.delete(int'(link_flit.seq));
        if (damage_plan.exists(int'(link_flit.seq))) begin
          damage_mask[int'(link_flit.seq)] = damage_plan[int'(link_flit.seq)];
          damage_plan.delete(int'(link_flit.seq));
        end
        frontier <= frontier + seq_t'(1);
        new_cycles.push_back(cycle_count);
      end else begin
        if (!first_copy.exists(int'(link_flit.seq))) begin
          $error("seq %0d resent before it was sent", link_flit.seq);
          errors++;
        end else if (damaged) begin
          $error("crc %h wrong on the copy of seq %0d", link_flit.crc, link_flit.seq);
          errors++;
        end else if (allow_broken && stomp_copy(link_flit, first_copy[int'(link_flit.seq)])) begin
          broken_count <= broken_count + 1;
        end else if (link_flit !== first_copy[int'(link_flit.seq)]) begin
          $error("resent seq %0d differs from its first transmission", link_flit.seq);
          errors++;
        end
        if (first_copy_cycle < 0) begin
          first_copy_cycle <= cycle_count;
          advance_at_copy  <= advance_cycle;
        end
        copy_count <= copy_count + 1;
        copy_seqs.push_back(link_flit.seq);
        copy_cycles.push_back(cycle_count);
      end

      // receiver rules of the specification
      if (damage_mask.exists(
              int'(link_flit.seq)
          ) && damage_mask[int'(link_flit.seq)][arrivals[int'(link_flit.seq)]]) begin
        damaged = 1'b1;
      end
      arrivals[int'(link_flit.seq)]++;
      distance = int'(seq_t'(link_flit.seq - receiver_expected));
      if (damaged || (distance != 0 && distance < REPLAY_DEPTH)) begin
        if (!nak_pending) begin
          nak_pending = 1'b1;
          if (receiver_auto) queue_ack(1'b1, receiver_expected, nak_delay);
        end
      end else if (distance == 0) begin
        if (accepted_count >= issued_flits.size()) begin
          $error("receiver accepted more flits than were issued");
          errors++;
        end else if (!same_content(
                link_flit, issued_flits[accepted_count]
            ) && !(allow_broken && stomp_copy(
                link_flit, first_copy[int'(link_flit.seq)]
            ))) begin
          $error("receiver accepted seq %0d with the content of another flit", link_flit.seq);
          errors++;
        end
        accepted_count++;
        receiver_expected = receiver_expected + seq_t'(1);
        nak_pending = 1'b0;
        if (receiver_auto) queue_ack(1'b0, link_flit.seq, ack_delay);
      end else if (receiver_auto) begin
        queue_ack(1'b0, receiver_expected - seq_t'(1), ack_delay);
      end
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
      if (return_budget >= 0 && amount > return_budget) amount = return_budget;
      if (return_budget >= 0) return_budget -= amount;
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

  // acknowledge path, in order, with losses and damage on request
  always @(negedge clk) begin
    ack_entry_t entry;
    if (rst_n && receiver_auto) begin
      ack_valid = 1'b0;
      ack = '0;
      if (ack_queue.size() != 0 && ack_queue[0].due <= cycle_count) begin
        entry = ack_queue.pop_front();
        if (!entry.nak && lose_ack.exists(int'(entry.seq)) && lose_ack[int'(entry.seq)] > 0) begin
          lose_ack[int'(entry.seq)]--;
        end else begin
          ack_valid = 1'b1;
          if (entry.nak) nak_cycle = cycle_count;
          ack.nak   = entry.nak;
          ack.seq   = entry.seq;
          ack.check = serial_crc8(entry.nak, entry.seq);
          if (damage_ack_count > 0) begin
            ack.check = ack.check ^ (8'h01 << $urandom_range(7));
            damage_ack_count--;
          end
        end
      end
    end
  end

  // events
  int flit_sent_count;
  int pkt_sent_count;
  int stomp_sent_count;
  int nak_count;
  int damaged_count;
  int replay_count;
  int timeout_count;
  int corrected_count;
  int uncorrectable_count;
  int limit_count;

  // fatal link status rises with the NAK limit report and holds until reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_link_seen <= 1'b0;
    end else begin
      fatal_link_seen <= egr_csr_fatal_link;
      if (egr_csr_fatal_link && !fatal_link_seen &&
          !(egr_guard_err_valid && egr_guard_err.err_type == ERR_NAK_LIMIT)) begin
        $error("fatal link status rose without the NAK limit report");
        errors++;
      end
      if (!egr_csr_fatal_link &&
          (fatal_link_seen || (egr_guard_err_valid && egr_guard_err.err_type == ERR_NAK_LIMIT))) begin
        $error("fatal link status low after the NAK limit");
        errors++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_sent_count <= 0;
      pkt_sent_count <= 0;
      stomp_sent_count <= 0;
      nak_count <= 0;
      damaged_count <= 0;
      replay_count <= 0;
      timeout_count <= 0;
      corrected_count <= 0;
      uncorrectable_count <= 0;
      limit_count <= 0;
    end else begin
      flit_sent_count <= flit_sent_count + int'(egr_events.flit_sent);
      pkt_sent_count <= pkt_sent_count + int'(egr_events.pkt_sent);
      stomp_sent_count <= stomp_sent_count + int'(egr_events.stomp_sent);
      nak_count <= nak_count + int'(egr_events.nak);
      damaged_count <= damaged_count + int'(egr_events.ack_damaged);
      replay_count <= replay_count + int'(egr_events.replay);
      timeout_count <= timeout_count + int'(egr_events.replay_timeout);
      corrected_count <= corrected_count + int'(egr_events.ecc_corrected);
      uncorrectable_count <= uncorrectable_count + int'(egr_events.ecc_uncorrectable);
      limit_count <= limit_count + int'(egr_guard_err_valid && egr_guard_err.err_type == ERR_NAK_LIMIT);
      if (egr_events.pkt_sent !== (link_valid && link_flit.tail)) begin
        $error("pkt_sent event wrong");
        errors++;
      end
      if (egr_events.stomp_sent !== (link_valid && link_flit.tail && link_flit.stomp)) begin
        $error("stomp_sent event wrong");
        errors++;
      end
      if (egr_events.ack_damaged && !egr_events.replay_timeout && !egr_guard_err_valid) begin
        $error("damaged acknowledge counted but not reported");
        errors++;
      end
    end
  end

  // each report goes with its event
  always @(posedge clk) begin
    if (rst_n && egr_guard_err_valid) begin
      if (egr_guard_err.flow != '0) begin
        $error("link report with a flow");
        errors++;
      end
      case (egr_guard_err.err_type)
        ERR_ACK_DAMAGED:
        if (!egr_events.ack_damaged) begin
          $error("damaged acknowledge reported without its event");
          errors++;
        end
        ERR_NAK:
        if (!egr_events.nak) begin
          $error("NAK reported without its event");
          errors++;
        end
        ERR_REPLAY_TIMEOUT:
        if (!egr_events.replay_timeout) begin
          $error("timeout reported without its event");
          errors++;
        end
        ERR_NAK_LIMIT:
        if (!egr_events.nak && !egr_events.replay_timeout) begin
          $error("NAK limit reported without a NAK or timeout");
          errors++;
        end
        default: begin
          $error("link logged as %s", egr_guard_err.err_type.name());
          errors++;
        end
      endcase
    end
  end

  // credit and window bookkeeping against the unit
  bit   exact_credit;
  int   model_credit;
  int   acked_count;
  seq_t model_oldest;
  seq_t ack_distance;
  seq_t sent_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_count  = 0;
      model_oldest = '0;
    end else if (ack_valid && ack.check == serial_crc8(ack.nak, ack.seq)) begin
      ack_distance = ack.seq - model_oldest;
      sent_count   = frontier + seq_t'(link_valid && link_flit.seq == frontier) - model_oldest;
      if (!ack.nak && ack_distance < sent_count) begin
        acked_count   = acked_count + int'(ack_distance) + 1;
        model_oldest  = ack.seq + seq_t'(1);
        advance_cycle = cycle_count;
      end else if (ack.nak && ack_distance <= sent_count) begin
        acked_count  = acked_count + int'(ack_distance);
        model_oldest = ack.seq;
      end
    end
  end

  // replayed flits take credits too, and up to three of them can be read but not yet counted
  always @(negedge clk) begin
    if (rst_n) begin
      model_credit = LINK_CREDITS - issued_count - copy_count + returned_count;
      if (int'(u_dut.credit_q) > model_credit || int'(u_dut.credit_q) < model_credit - 3
          || (exact_credit && int'(u_dut.credit_q) != model_credit)) begin
        $error("credits %0d, model %0d", u_dut.credit_q, model_credit);
        errors++;
      end
      if (int'(u_dut.window_q) != issued_count - acked_count) begin
        $error("window %0d, model %0d", u_dut.window_q, issued_count - acked_count);
        errors++;
      end
      if (partner_held > LINK_CREDITS) begin
        $error("more than LINK_CREDITS flits without a credit");
        errors++;
      end
      if (egr_fbuf_read_ok && issued_count - acked_count == REPLAY_DEPTH) begin
        $error("read_ok with the window full");
        errors++;
      end
      if (exact_credit && egr_fbuf_read_ok !== (model_credit != 0
          && issued_count - acked_count != REPLAY_DEPTH)) begin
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

  // replay tests

  int mark_replay;
  int mark_timeout;
  int mark_nak;
  int mark_copy;
  int mark_corrected;

  task automatic mark_counts();
    mark_replay = replay_count;
    mark_timeout = timeout_count;
    mark_nak = nak_count;
    mark_copy = copy_count;
    mark_corrected = corrected_count;
  endtask

  task automatic expect_counts(input string what, input int replays, input int timeouts,
                               input int naks);
    if (replay_count - mark_replay != replays || timeout_count - mark_timeout != timeouts
        || nak_count - mark_nak != naks) begin
      $error("%s: %0d replays, %0d timeouts, %0d NAKs; expected %0d, %0d, %0d", what,
             replay_count - mark_replay, timeout_count - mark_timeout, nak_count - mark_nak,
             replays, timeouts, naks);
      errors++;
    end
  endtask

  task automatic start_receiver(input int ack_cycles, input int nak_cycles);
    @(negedge clk);
    receiver_auto = 1'b1;
    ack_delay = ack_cycles;
    nak_delay = nak_cycles;
    return_enable = 1'b1;
    return_percent = 100;
    issue_percent = 100;
  endtask

  // send a burst and wait until every flit is accepted, acknowledged and its credit back
  task automatic send_burst(input string what, input int count);
    int waited;
    source_limit = issued_count + count;
    source_enable = 1'b1;
    waited = 0;
    while (!(accepted_count == source_limit && model_oldest == frontier
             && ack_queue.size() == 0 && partner_held == 0 && !link_valid
             && issued_count == source_limit)) begin
      @(negedge clk);
      waited++;
      if (waited > 40 * REPLAY_DEPTH + 4 * int'(cfg.replay_timeout) + 2000) begin
        $error("%s: stuck with %0d of %0d flits accepted", what, accepted_count, source_limit);
        errors++;
        break;
      end
    end
    source_enable = 1'b0;
    repeat (4) @(negedge clk);
    if (int'(u_dut.window_q) != 0 || int'(u_dut.credit_q) != LINK_CREDITS
        || !egr_fbuf_read_ok) begin
      $error("%s: after the burst window %0d credits %0d read_ok %0b", what, u_dut.window_q,
             u_dut.credit_q, egr_fbuf_read_ok);
      errors++;
    end
  endtask

  function automatic seq_t ahead(input int count);
    return frontier + seq_t'(count);
  endfunction

  task automatic damage(input seq_t seq, input int arrival_mask);
    damage_plan[int'(seq)] = arrival_mask;
  endtask

  task automatic clear_faults();
    damage_plan.delete();
    lose_ack.delete();
    stored_flow.delete();
    damage_ack_count = 0;
    allow_broken = 1'b0;
  endtask

  task automatic wait_link_seq(input seq_t seq);
    int waited;
    waited = 0;
    while (!(link_valid && link_flit.seq == seq)) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        $error("seq %0d never reached the link", seq);
        errors++;
        break;
      end
    end
    @(negedge clk);
  endtask

  task automatic replay_tests();
    int   burst;
    int   copies;
    seq_t target;

    burst = 5 * REPLAY_DEPTH;
    cfg.replay_timeout = LIMIT_W'(200);
    cfg.nak_limit = 8'd8;
    exact_credit = 1'b0;
    start_receiver(20, 20);

    // clean burst, no replay
    mark_counts();
    send_burst("clean burst", burst);
    expect_counts("clean burst", 0, 0, 0);

    // one damaged flit with flits behind it gives one NAK and one replay
    clear_faults();
    mark_counts();
    damage(ahead(3), 'b1);
    send_burst("nak", burst);
    expect_counts("nak", 1, 0, 1);

    // lost and damaged ACKs are covered by the next ACK
    clear_faults();
    mark_counts();
    lose_ack[int'(ahead(2))] = 1;
    lose_ack[int'(ahead(4))] = 1;
    send_burst("lost ack", burst);
    expect_counts("lost ack", 0, 0, 0);
    mark_counts();
    damage_ack_count = 2;
    send_burst("damaged ack", burst);
    expect_counts("damaged ack", 0, 0, 0);

    // lost last ACK: the timer resends and the copies are acknowledged again
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(60);
    mark_counts();
    copies = REPLAY_DEPTH < 4 ? REPLAY_DEPTH : 4;
    lose_ack[int'(ahead(copies-1))] = 1;
    first_copy_cycle = -1;
    send_burst("lost last ack", copies);
    expect_counts("lost last ack", 1, 1, 0);
    if (copy_count - mark_copy != 1) begin
      $error("lost last ack: %0d copies, expected the last flit only", copy_count - mark_copy);
      errors++;
    end
    if (first_copy_cycle != advance_at_copy + int'(cfg.replay_timeout) + 5) begin
      $error("lost last ack: copy in cycle_count %0d, last ACK in cycle_count %0d",
             first_copy_cycle, advance_at_copy);
      errors++;
    end

    // NAK during a replay restarts it from its own seq: the replay gets two credits, and the NAK
    // of the second copy arrives while it waits for more
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(400);
    start_receiver(REPLAY_DEPTH + 8, REPLAY_DEPTH + 8);
    mark_counts();
    target = ahead(0);
    damage(target, 'b1);
    damage(target + seq_t'(1), 'b10);
    return_budget = 2;
    source_limit  = issued_count + REPLAY_DEPTH;
    source_enable = 1'b1;
    wait_link_seq(target + seq_t'(1));
    wait_link_seq(target + seq_t'(1));
    repeat (REPLAY_DEPTH + 30) @(negedge clk);
    if (replay_count - mark_replay != 2 || copy_count - mark_copy != 2) begin
      $error("nak during replay: %0d replays, %0d copies before credits return",
             replay_count - mark_replay, copy_count - mark_copy);
      errors++;
    end
    return_budget = -1;
    send_burst("nak during replay", 0);
    expect_counts("nak during replay", 2, 0, 2);
    start_receiver(20, 20);

    // timer replay while the receiver holds everything: with one credit the replay resends one
    // damaged copy and waits, and the NAK of the next seq ends it
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(60);
    start_receiver(20, 2);
    mark_counts();
    for (int i = 0; i < REPLAY_DEPTH; i++) lose_ack[int'(ahead(i))] = 1;
    damage(ahead(0), 'b10);
    return_budget = LINK_CREDITS - REPLAY_DEPTH + 1;
    source_limit  = issued_count + REPLAY_DEPTH;
    source_enable = 1'b1;
    while (nak_count == mark_nak) @(negedge clk);
    repeat (10) @(negedge clk);
    return_budget = -1;
    send_burst("nak of next during replay", 0);
    expect_counts("nak of next during replay", 1, 1, 1);
    if (copy_count - mark_copy != 1) begin
      $error("nak of next during replay: %0d copies, expected 1", copy_count - mark_copy);
      errors++;
    end
    start_receiver(20, 20);

    // an early timer: ACKs arrive during the replay and end it
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(8);
    mark_counts();
    return_percent = 30;
    send_burst("ack during replay", burst);
    return_percent = 100;
    if (replay_count == mark_replay) begin
      $error("ack during replay: the early timer never fired");
      errors++;
    end

    // replay of a full window: NAK slower than the window fill
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(400);
    start_receiver(150, 120);
    mark_counts();
    damage(ahead(0), 'b1);
    send_burst("window full", REPLAY_DEPTH + 2);
    expect_counts("window full", 1, 0, 1);
    if (copy_count - mark_copy != REPLAY_DEPTH) begin
      $error("window full: %0d copies, expected %0d", copy_count - mark_copy, REPLAY_DEPTH);
      errors++;
    end

    // credits exhausted during a replay: the replay waits and the timer stays stopped
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(150);
    start_receiver(20, LINK_CREDITS + 40);
    mark_counts();
    target = ahead(0);
    damage(target, 'b1);
    source_limit  = issued_count + LINK_CREDITS;
    source_enable = 1'b1;
    return_enable = 1'b0;
    wait_link_seq(target);
    nak_cycle = cycle_count;
    repeat (200) @(negedge clk);
    if (copy_count != mark_copy || timeout_count != mark_timeout || replay_count != mark_replay + 1)
    begin
      $error("no credits: %0d copies, %0d timeouts, %0d replays", copy_count - mark_copy,
             timeout_count - mark_timeout, replay_count - mark_replay);
      errors++;
    end
    return_enable = 1'b1;
    send_burst("credits exhausted", 0);
    expect_counts("credits exhausted", 1, 0, 1);

    // NAK timing: first copy four cycles after the NAK when nothing is in the pipeline
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(400);
    start_receiver(30, 30);
    mark_counts();
    target = ahead(0);
    damage(target, 'b1);
    first_copy_cycle = -1;
    send_burst("nak timing", 1);
    expect_counts("nak timing", 1, 0, 1);
    if (first_copy_cycle != nak_cycle + 4) begin
      $error("nak timing: copy in cycle_count %0d, NAK in cycle_count %0d", first_copy_cycle,
             nak_cycle);
      errors++;
    end

    // single-bit errors in a data word and in the side array are corrected on replay
    clear_faults();
    start_receiver(150, 20);
    mark_counts();
    target = ahead(0);
    damage(target, 'b1);
    source_limit  = issued_count + 2;
    source_enable = 1'b1;
    wait_link_seq(target);
    u_dut.u_replay_data.flip_bit(target[$clog2(REPLAY_DEPTH)-1:0], 8'(2 * WORD_W + 17));
    wait_link_seq(target + seq_t'(1));
    u_dut.u_replay_side.flip_bit(target[$clog2(REPLAY_DEPTH)-1:0] + 1'b1, 3);
    send_burst("single-bit error", 0);
    expect_counts("single-bit error", 1, 0, 1);
    if (corrected_count - mark_corrected != 2) begin
      $error("single-bit error: %0d corrections, expected 2", corrected_count - mark_corrected);
      errors++;
    end
    start_receiver(20, 20);
  endtask

  // acknowledges sent by hand in chosen cycles against a replay or the timer
  task automatic manual_receiver();
    @(negedge clk);
    receiver_auto = 1'b0;
    ack_queue.delete();
    ack_valid = 1'b0;
    ack = '0;
    return_enable = 1'b1;
    return_percent = 100;
    issue_percent = 100;
  endtask

  // issue flits, wait until they are on the link and every credit is back
  task automatic send_unacked(input int count);
    source_limit  = issued_count + count;
    source_enable = 1'b1;
    while (issued_count != source_limit || expected_flits.size() != 0 || link_valid
           || partner_held != 0) begin
      @(negedge clk);
    end
    source_enable = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_copies(input string what, input seq_t expected[$]);
    if (copy_seqs != expected) begin
      $error("%s: copies %p, expected %p", what, copy_seqs, expected);
      errors++;
    end
  endtask

  task automatic wait_seq_on_link(input seq_t seq);
    while (!(link_valid && link_flit.seq == seq)) @(negedge clk);
  endtask

  task automatic ack_timing_test();
    seq_t first;
    seq_t expected[$];
    int count;
    int nak_at;
    int new_before;
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(400);
    cfg.nak_limit = 8'd8;
    manual_receiver();
    count = REPLAY_DEPTH < 4 ? REPLAY_DEPTH : 4;

    // NAK of s, then an ACK past s in the next cycle: the copy of s is read in the ACK's cycle
    // and leaves, then the replay goes on after the ACK
    first = frontier;
    send_unacked(count);
    copy_seqs.delete();
    mark_counts();
    send_ack(1'b1, first, 1'b0);
    send_ack(1'b0, first + seq_t'(1), 1'b0);
    repeat (count + 10) @(negedge clk);
    expected = {first};
    for (int i = 2; i < count; i++) expected.push_back(first + seq_t'(i));
    expect_copies("ack past the replay start", expected);
    send_ack(1'b0, first + seq_t'(count - 1), 1'b0);
    repeat (4) @(negedge clk);
    expect_counts("ack past the replay start", 1, 0, 1);

    // an ACK of every flit in the cycle of the first replay read ends the replay, and the new
    // flits waiting behind it follow the copy without a gap
    first = frontier;
    send_unacked(count);
    copy_seqs.delete();
    new_cycles.delete();
    copy_cycles.delete();
    mark_counts();
    send_ack(1'b1, first, 1'b0);
    source_limit  = issued_count + 2;
    source_enable = 1'b1;
    send_ack(1'b0, first + seq_t'(count - 1), 1'b0);
    repeat (12) @(negedge clk);
    source_enable = 1'b0;
    expect_copies("ack of all during a replay", '{first});
    if (new_cycles.size() != 2 || copy_cycles.size() != 1 || new_cycles[0] != copy_cycles[0] + 1)
    begin
      $error("ack of all during a replay: copy in %p, new flits in %p", copy_cycles, new_cycles);
      errors++;
    end
    send_ack(1'b0, frontier - seq_t'(1), 1'b0);
    repeat (4) @(negedge clk);
    expect_counts("ack of all during a replay", 1, 0, 1);

    // NAK while two new flits are read: both leave first, the first copy six cycles after the NAK
    first = frontier;
    send_unacked(1);
    copy_seqs.delete();
    copy_cycles.delete();
    new_cycles.delete();
    mark_counts();
    source_limit  = issued_count + 2;
    source_enable = 1'b1;
    @(negedge clk);
    nak_at = cycle_count;
    send_ack(1'b1, first, 1'b0);
    repeat (12) @(negedge clk);
    source_enable = 1'b0;
    expect_copies("nak with two new flits", '{first, first + seq_t'(1), first + seq_t'(2)});
    if (new_cycles.size() != 2 || copy_cycles.size() != 3 || copy_cycles[0] != nak_at + 6
        || new_cycles[1] >= copy_cycles[0]) begin
      $error("nak with two new flits: NAK in %0d, new flits in %p, copies in %p", nak_at,
             new_cycles, copy_cycles);
      errors++;
    end
    send_ack(1'b0, frontier - seq_t'(1), 1'b0);
    repeat (4) @(negedge clk);
    expect_counts("nak with two new flits", 1, 0, 1);

    // The timer counts from the cycle a flit is on the link. An ACK in the cycle in which the
    // count reaches REPLAY_TIMEOUT is taken and no replay starts. One cycle later the timer
    // has expired, and a repeated ACK of o-1 in the expiry cycle does not stop it.
    cfg.replay_timeout = LIMIT_W'(64);
    first = frontier;
    copy_seqs.delete();
    mark_counts();
    source_limit  = issued_count + 1;
    source_enable = 1'b1;
    wait_seq_on_link(first);
    source_enable = 1'b0;
    repeat (64) @(negedge clk);
    send_ack(1'b0, first, 1'b0);
    repeat (10) @(negedge clk);
    expect_copies("ack as the timer expires", '{});
    expect_counts("ack as the timer expires", 0, 0, 0);

    first = frontier;
    mark_counts();
    source_limit  = issued_count + 1;
    source_enable = 1'b1;
    wait_seq_on_link(first);
    source_enable = 1'b0;
    repeat (65) @(negedge clk);
    send_ack(1'b0, first, 1'b0);
    repeat (10) @(negedge clk);
    expect_copies("ack after the timer expired", '{first});
    expect_counts("ack after the timer expired", 1, 1, 0);

    first = frontier;
    copy_seqs.delete();
    mark_counts();
    source_limit  = issued_count + 1;
    source_enable = 1'b1;
    wait_seq_on_link(first);
    source_enable = 1'b0;
    repeat (64) @(negedge clk);
    send_ack(1'b0, first - seq_t'(1), 1'b0);
    repeat (10) @(negedge clk);
    expect_copies("repeated ack as the timer expires", '{first});
    expect_counts("repeated ack as the timer expires", 1, 1, 0);
    send_ack(1'b0, first, 1'b0);
    repeat (4) @(negedge clk);

    cfg.replay_timeout = LIMIT_W'(200);
    start_receiver(20, 20);
  endtask

  // NAK 0 as the first acknowledge after reset. The repeat number holds 0 out of reset, which
  // must not make this a replay in a row, so NAK_LIMIT 0 refuses it and 1 lets it start.
  task automatic first_nak_test(input logic [7:0] limit);
    int count;
    int limit_reports;
    logic [15:0] limit_info;
    seq_t expected[$];
    exact_credit = 1'b0;
    cfg.nak_limit = limit;
    cfg.replay_timeout = LIMIT_W'(400);
    manual_receiver();
    count = REPLAY_DEPTH < 4 ? REPLAY_DEPTH : 4;
    send_unacked(count);
    copy_seqs.delete();
    mark_counts();
    limit_reports = 0;
    limit_info = '1;
    send_ack(1'b1, '0, 1'b0);
    repeat (count + 12) begin
      if (egr_guard_err_valid && egr_guard_err.err_type == ERR_NAK_LIMIT) begin
        limit_reports++;
        limit_info = egr_guard_err.info;
      end
      @(negedge clk);
    end
    if (limit == 0) begin
      expect_copies("first NAK, NAK_LIMIT 0", '{});
      expect_counts("first NAK, NAK_LIMIT 0", 0, 0, 1);
      if (limit_reports != 1 || limit_info != '0 || !egr_csr_fatal_link) begin
        $error("first NAK, NAK_LIMIT 0: %0d limit reports, information %0d, fatal %0b",
               limit_reports, limit_info, egr_csr_fatal_link);
        errors++;
      end
    end else begin
      for (int i = 0; i < count; i++) expected.push_back(seq_t'(i));
      expect_copies("first NAK, NAK_LIMIT 1", expected);
      expect_counts("first NAK, NAK_LIMIT 1", 1, 0, 1);
      if (limit_reports != 0 || egr_csr_fatal_link) begin
        $error("first NAK, NAK_LIMIT 1: %0d limit reports, fatal %0b", limit_reports,
               egr_csr_fatal_link);
        errors++;
      end
    end
    exact_credit = 1'b1;
  endtask

  // reset the unit in an idle moment, with the receiver starting again from sequence number 0
  task automatic restart_unit();
    source_enable = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    receiver_expected = '0;
    accepted_count = 0;
    issued_flits.delete();
    expected_flits.delete();
    nak_pending = 1'b0;
    ack_queue.delete();
    last_due = 0;
    source_limit = 1 << 30;
    return_enable = 1'b0;
    cfg = '0;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Double errors in the data of one copy and in the flow and stomp bits of the next: both go
  // out as stomped tails with a good crc, the receiver takes them and the link carries on.
  task automatic broken_copy_test();
    seq_t target;
    int mark_broken;
    int mark_uncorrectable;
    logic [$clog2(REPLAY_DEPTH)-1:0] slot;
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(400);
    cfg.nak_limit = 8'd2;
    start_receiver(150, 20);
    mark_counts();
    mark_broken = broken_count;
    mark_uncorrectable = uncorrectable_count;
    allow_broken = 1'b1;
    target = ahead(0);
    slot = target[$clog2(REPLAY_DEPTH)-1:0];
    damage(target, 'b1);
    source_limit  = issued_count + 3;
    source_enable = 1'b1;
    wait_link_seq(target);
    u_dut.u_replay_data.flip_bit(slot, 8'(WORD_W + 3));
    u_dut.u_replay_data.flip_bit(slot, 8'(WORD_W + 40));
    wait_link_seq(target + seq_t'(1));
    u_dut.u_replay_side.flip_bit(slot + 1'b1, 0);
    u_dut.u_replay_side.flip_bit(slot + 1'b1, 3);
    stored_flow[int'(seq_t'(target + seq_t'(1)))] = first_copy[int'(seq_t'(target + seq_t'(1)))].flow ^ flow_t'(1);
    send_burst("broken copy", 0);
    expect_counts("broken copy", 1, 0, 1);
    if (broken_count - mark_broken != 2 || uncorrectable_count - mark_uncorrectable != 2
        || limit_count != 0 || egr_csr_fatal_link) begin
      $error("broken copy: %0d stomped copies, %0d uncorrectable, %0d limit reports",
             broken_count - mark_broken, uncorrectable_count - mark_uncorrectable, limit_count);
      errors++;
    end
    start_receiver(20, 20);
  endtask

  // a flit damaged on every arrival: one NAK, then timer replays until the limit ends the link
  task automatic nak_limit_test();
    seq_t target;
    int   silent_from;
    clear_faults();
    cfg.replay_timeout = LIMIT_W'(64);
    cfg.nak_limit = 8'd2;
    start_receiver(150, 20);
    mark_counts();
    target = ahead(0);
    damage(target, -1);
    source_limit  = issued_count + 1;
    source_enable = 1'b1;
    wait_link_seq(target);
    if (egr_csr_fatal_link) begin
      $error("fatal link status before the NAK limit");
      errors++;
    end
    repeat (400) @(negedge clk);
    expect_counts("nak limit", 2, 2, 1);
    if (limit_count != 1 || copy_count - mark_copy != 2) begin
      $error("nak limit: %0d limit reports, %0d copies", limit_count, copy_count - mark_copy);
      errors++;
    end
    silent_from   = received_count;
    source_limit  = issued_count + 4;
    source_enable = 1'b1;
    repeat (100) @(negedge clk);
    if (received_count != silent_from || egr_fbuf_read_ok) begin
      $error("link not silent after the NAK limit");
      errors++;
    end
    if (!egr_csr_fatal_link) begin
      $error("fatal link status low after the NAK limit");
      errors++;
    end
    source_enable = 1'b0;
  endtask

  // guard with a buffer model that keeps its counts consistent
  count_t fbuf_free_count;
  count_t fbuf_guard_read_count;
  count_t ing_guard_open_count;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;
  logic fbuf_guard_starved;
  logic guard_fbuf_stall_stomp;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  // report ports of the guard in rank order: intake, buffer, scheduler, egress
  localparam int ReportPorts = NUM_ING_REPORTS + NUM_FBUF_REPORTS + 2;
  localparam int SchedPort = NUM_ING_REPORTS + NUM_FBUF_REPORTS;
  localparam int EgressPort = SchedPort + 1;

  logic [ReportPorts-1:0] report_valid;
  err_report_t [ReportPorts-1:0] report;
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
      .fbuf_drain_end_valid        (fbuf_drain_end_valid),
      .fbuf_drain_end              (fbuf_drain_end),
      .fbuf_guard_starved          (fbuf_guard_starved),
      .guard_fbuf_stall_stomp      (guard_fbuf_stall_stomp),
      .ing_guard_err_valid         (report_valid[NUM_ING_REPORTS-1:0]),
      .ing_guard_err               (report[NUM_ING_REPORTS-1:0]),
      .fbuf_guard_err_valid        (report_valid[NUM_ING_REPORTS+:NUM_FBUF_REPORTS]),
      .fbuf_guard_err              (report[NUM_ING_REPORTS+:NUM_FBUF_REPORTS]),
      .sched_guard_err_valid       (report_valid[SchedPort]),
      .sched_guard_err             (report[SchedPort]),
      .egr_guard_err_valid         (report_valid[EgressPort]),
      .egr_guard_err               (report[EgressPort]),
      .guard_csr_log_valid         (guard_csr_log_valid),
      .guard_csr_log_entry         (guard_csr_log_entry),
      .guard_csr_log_count         (guard_csr_log_count),
      .guard_csr_log_overflow      (guard_csr_log_overflow),
      .csr_guard_log_pop           (csr_guard_log_pop),
      .csr_guard_log_clear_overflow(csr_guard_log_clear_overflow),
      .guard_csr_fatal_accounting  (guard_csr_fatal_accounting),
      .guard_events                (guard_events)
  );

  bit     buffer_enable;
  bit     buffer_leak;
  bit     buffer_early;
  logic   write_valid;
  logic   write_tail;
  logic   read_valid;
  logic   early_end;
  logic   added_end;
  count_t engine_count;
  count_t drain_unreported;
  int     drain_left;
  int     drain_total;
  logic   drain_report;
  int     drain_report_len;
  int     stored_lengths   [$];
  int     head_length;
  int     added_ends;
  int     drained_flits;
  bit     early_pick;

  // Early ends stop a packet at a read (stomp) or with an added flit, and the rest of the packet
  // is freed one flit a cycle and reported as a drain end, as the buffer does.
  always @(negedge clk) begin
    write_valid <= 1'b0;
    write_tail  <= 1'b0;
    read_valid  <= 1'b0;
    early_end   <= 1'b0;
    added_end   <= 1'b0;
    if (rst_n && buffer_enable) begin
      if (fbuf_free_count > 1 && $urandom_range(1) == 1) begin
        write_valid <= 1'b1;
        write_tail  <= ing_guard_open_count == count_t'(MAX_PKT_LEN - 1) || $urandom_range(3) == 0;
      end
      if (stored_lengths.size() != 0 && $urandom_range(1) == 1) begin
        early_pick = $urandom_range(5) == 0;
        if (buffer_early && early_pick && drain_left == 0 && !drain_report &&
            head_length - int'(engine_count) >= 2) begin
          if ($urandom_range(1) == 1) begin
            early_end  <= 1'b1;
            read_valid <= 1'b1;
          end else begin
            added_end <= 1'b1;
          end
        end else begin
          read_valid <= 1'b1;
        end
      end
    end
  end

  assign ing_guard_pkt_in_valid_s1 = write_valid && write_tail;
  assign ing_guard_pkt_in_s1 = '{flow : '0, len: len_t'(ing_guard_open_count + 1)};
  assign fbuf_pkt_end_valid_s3 = (read_valid && int'(engine_count) + 1 == head_length) ||
      early_end || added_end;
  assign fbuf_pkt_end_s3 = '{
          flow : '0,
          len: len_t'(engine_count + 1),
          stomp: early_end || added_end,
          ecc_error: 1'b0,
          added: added_end
      };
  assign fbuf_guard_read_count = engine_count + drain_unreported;
  assign fbuf_drain_end_valid = drain_report;
  assign fbuf_drain_end = '{flow : '0, len: len_t'(drain_report_len)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fbuf_free_count <= count_t'(BUF_FLITS);
      ing_guard_open_count <= '0;
      engine_count <= '0;
      drain_unreported <= '0;
      drain_left <= 0;
      drain_total <= 0;
      drain_report <= 1'b0;
      drain_report_len <= 0;
      stored_lengths.delete();
      head_length <= 0;
    end else begin
      fbuf_free_count <= fbuf_free_count - count_t'(write_valid) + count_t'(read_valid)
          + count_t'(drain_left != 0) + count_t'(buffer_leak);
      if (write_valid) begin
        ing_guard_open_count <= write_tail ? '0 : ing_guard_open_count + 1;
        if (write_tail) stored_lengths.push_back(int'(ing_guard_open_count) + 1);
      end
      if (fbuf_pkt_end_valid_s3) begin
        engine_count <= '0;
        void'(stored_lengths.pop_front());
        if (early_end || added_end) begin
          drain_left  <= head_length - int'(engine_count) - int'(read_valid);
          drain_total <= head_length - int'(engine_count) - int'(read_valid);
        end
        if (added_end) added_ends++;
      end else if (read_valid) begin
        engine_count <= engine_count + 1;
      end
      drain_report <= drain_left == 1;
      if (drain_left != 0) begin
        drain_left <= drain_left - 1;
        drained_flits++;
        if (drain_left == 1) drain_report_len <= drain_total;
      end
      drain_unreported <= drain_unreported + count_t'(drain_left != 0)
          - (drain_report ? count_t'(drain_report_len) : '0);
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

  int stall_count;
  int stomp_count;

  always @(posedge clk) begin
    if (rst_n) begin
      stall_count += int'(guard_events.stall_timeout);
      stomp_count += int'(guard_fbuf_stall_stomp);
    end
  end

  // the information field of a stall report, the packet length, is not predicted here
  function automatic err_report_t make_stall_report();
    err_report_t value;
    value = guard_csr_log_entry;
    value.err_type = ERR_STALL;
    value.flow = '0;
    return value;
  endfunction

  // starved cycles in a row, then a gap of one cycle
  task automatic starve(input int cycles);
    fbuf_guard_starved = 1'b1;
    repeat (cycles) @(negedge clk);
    fbuf_guard_starved = 1'b0;
    @(negedge clk);
  endtask

  task automatic expect_stomps(input string what, input int expected, input int stomps_before);
    if (stomp_count - stomps_before != expected) begin
      $error("%s: %0d stall stomps, expected %0d", what, stomp_count - stomps_before, expected);
      errors++;
    end
  endtask

  task automatic stall_test();
    int stomps_before;
    int fired_at;
    cfg.stall_limit = 16'd5;
    @(negedge clk);

    // interrupted runs never reach the limit
    stomps_before = stomp_count;
    for (int run = 0; run < 10; run++) starve(4);
    expect_stomps("runs of four", 0, stomps_before);

    // the pulse follows the cycle in which the fifth starved cycle is counted
    stomps_before = stomp_count;
    fbuf_guard_starved = 1'b1;
    fired_at = -1;
    for (int cycle = 0; cycle < 7; cycle++) begin
      @(posedge clk);
      if (guard_fbuf_stall_stomp && fired_at < 0) fired_at = cycle;
      @(negedge clk);
      if (guard_fbuf_stall_stomp) fbuf_guard_starved = 1'b0;
    end
    fbuf_guard_starved = 1'b0;
    if (fired_at != 5) begin
      $error("stall stomp in cycle %0d of the stall, expected 5", fired_at);
      errors++;
    end
    expect_stomps("one run of the limit", 1, stomps_before);

    // starvation that goes on after the pulse starts a new count
    stomps_before = stomp_count;
    starve(11);
    expect_stomps("eleven starved cycles", 2, stomps_before);

    // a limit of zero turns the watchdog off
    cfg.stall_limit = '0;
    stomps_before   = stomp_count;
    starve(200);
    expect_stomps("disabled watchdog", 0, stomps_before);
    cfg.stall_limit = 16'(STALL_LIMIT_RESET);
    if (guard_csr_log_valid || stall_count != 0) begin
      $error("stall stomp pulse logged or counted without an added flit");
      errors++;
    end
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

    // early ends and drains keep the accounting balanced, and each added flit is a stall timeout
    stall_test();
    buffer_early = 1'b1;
    buffer_enable = 1'b1;
    added_ends = 0;
    drained_flits = 0;
    stall_count = 0;
    for (int round = 0; round < 2000; round++) begin
      @(negedge clk);
      while (guard_csr_log_valid) pop_expect(make_stall_report());
    end
    buffer_enable = 1'b0;
    repeat (MAX_PKT_LEN * 2 + 4) @(negedge clk);
    while (guard_csr_log_valid) pop_expect(make_stall_report());
    buffer_early = 1'b0;
    if (added_ends == 0 || drained_flits == 0 || stall_count != added_ends) begin
      $error("%0d added ends, %0d drained flits, %0d stall timeouts counted", added_ends,
             drained_flits, stall_count);
      errors++;
    end
    if (guard_csr_fatal_accounting) begin
      $error("accounting fault raised across drains");
      errors++;
    end

    // a report on every port in one cycle is logged in rank order
    report_valid <= '1;
    for (int port = 0; port < ReportPorts; port++) begin
      report[port] <= make_report(ERR_PARITY, port + 1);
      expected.push_back(make_report(ERR_PARITY, port + 1));
    end
    @(negedge clk);
    report_valid <= '0;
    if (int'(guard_csr_log_count) != ReportPorts || guard_csr_log_overflow) begin
      $error("log count %0d overflow %0b after %0d reports", guard_csr_log_count,
             guard_csr_log_overflow, ReportPorts);
      errors++;
    end
    while (expected.size() != 0) pop_expect(expected.pop_front());

    // Fill past the depth, the first ERRLOG_DEPTH stay. The second cycle finds room for only
    // part of its reports.
    tag = 0;
    for (int cycle = 0; cycle < ERRLOG_DEPTH / ReportPorts + 2; cycle++) begin
      for (int port = 0; port < ReportPorts; port++) begin
        tag++;
        report[port] <= make_report(ERR_STALL, tag);
        if (tag <= ERRLOG_DEPTH) expected.push_back(make_report(ERR_STALL, tag));
      end
      report_valid <= '1;
      @(negedge clk);
    end
    report_valid <= '0;
    @(negedge clk);
    if (int'(guard_csr_log_count) != ERRLOG_DEPTH || !guard_csr_log_overflow) begin
      $error("full log count %0d overflow %0b", guard_csr_log_count, guard_csr_log_overflow);
      errors++;
    end

    // a pop and two reports in one cycle on a full log: the first in rank takes the popped entry
    report_valid <= '0;
    report_valid[NUM_ING_REPORTS] <= 1'b1;
    report_valid[EgressPort] <= 1'b1;
    report[NUM_ING_REPORTS] <= make_report(ERR_ECC_CORRECTED, 98);
    report[EgressPort] <= make_report(ERR_NAK, 99);
    expected.push_back(make_report(ERR_ECC_CORRECTED, 98));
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
  // One-step error log model from the interface specification, stepped with the guard while
  // log_model_on is set. Only the report ports are modeled, so the stall and accounting sources
  // must stay quiet while it runs.
  bit log_model_on;
  err_report_t log_model[$];
  logic log_model_overflow;

  always @(posedge clk or negedge rst_n) begin
    int room;
    bit refused;
    if (!rst_n) begin
      log_model.delete();
      log_model_overflow = 1'b0;
    end else if (log_model_on) begin
      if (csr_guard_log_pop && log_model.size() != 0) void'(log_model.pop_front());
      room = ERRLOG_DEPTH - log_model.size();
      refused = 1'b0;
      for (int port = 0; port < ReportPorts; port++) begin
        if (report_valid[port] && room > 0) begin
          log_model.push_back(report[port]);
          room--;
        end else if (report_valid[port]) begin
          refused = 1'b1;
        end
      end
      if (refused) log_model_overflow = 1'b1;
      else if (csr_guard_log_clear_overflow) log_model_overflow = 1'b0;
    end
  end

  always @(negedge clk) begin
    err_report_t front;
    if (rst_n && log_model_on) begin
      front = log_model.size() != 0 ? log_model[0] : '0;
      if (int'(guard_csr_log_count) != log_model.size() || guard_csr_log_entry !== front ||
          guard_csr_log_valid !== (log_model.size() != 0) ||
          guard_csr_log_overflow !== log_model_overflow) begin
        $error("error log count %0d entry %h overflow %0b, model %0d %h %0b", guard_csr_log_count,
               guard_csr_log_entry, guard_csr_log_overflow, log_model.size(), front,
               log_model_overflow);
        errors++;
      end
    end
  end

  // reports on the first ports, a pop and a flag clear in one cycle, given on a falling edge
  task automatic log_cycle(input int reports, input int first_tag, input bit pop, input bit clear);
    logic [ReportPorts-1:0] valid;
    err_report_t [ReportPorts-1:0] cycle_report;
    valid = '0;
    cycle_report = '0;
    for (int port = 0; port < reports; port++) begin
      valid[port] = 1'b1;
      cycle_report[port] = make_report(ERR_PARITY, first_tag + port);
    end
    report_valid <= valid;
    report <= cycle_report;
    csr_guard_log_pop = pop;
    csr_guard_log_clear_overflow = clear;
    @(negedge clk);
    report_valid <= '0;
    csr_guard_log_pop = 1'b0;
    csr_guard_log_clear_overflow = 1'b0;
  endtask

  task automatic expect_log(input string what, input int count, input int tag);
    err_report_t expected;
    expected = tag < 0 ? '0 : make_report(ERR_PARITY, tag);
    if (int'(guard_csr_log_count) != count || guard_csr_log_entry !== expected) begin
      $error("%s: log count %0d entry %h, expected %0d and %h", what, guard_csr_log_count,
             guard_csr_log_entry, count, expected);
      errors++;
    end
  endtask

  task automatic expect_overflow(input string what, input logic expected);
    if (guard_csr_log_overflow !== expected) begin
      $error("%s: overflow flag %0b, expected %0b", what, guard_csr_log_overflow, expected);
      errors++;
    end
  endtask

  // pops the tags in order, then finds the log empty
  task automatic drain_log(input string what, input int tags[$]);
    foreach (tags[i]) pop_expect(make_report(ERR_PARITY, tags[i]));
    expect_log(what, 0, -1);
  endtask

  // Reports that meet pops and reads in the cycles around their write. Each case starts from an
  // empty log, and the model compares the ports in every cycle.
  task automatic log_write_test();
    restart_unit();
    buffer_enable = 1'b0;
    buffer_early = 1'b0;
    fbuf_guard_starved = 1'b0;
    log_model_on = 1'b1;

    // 8 reports into an empty log, then a pop with 9 reports, the last one into the popped entry
    log_cycle(8, 100, 1'b0, 1'b0);
    expect_log("eight reports", 8, 100);
    log_cycle(9, 200, 1'b1, 1'b0);
    expect_log("pop with nine reports", 16, 101);
    expect_overflow("pop with nine reports", 1'b0);
    pop_expect(make_report(ERR_PARITY, 101));
    expect_log("second pop", 15, 102);
    pop_expect(make_report(ERR_PARITY, 102));
    expect_log("third pop", 14, 103);
    drain_log("nine reports after a pop", {
              103, 104, 105, 106, 107, 200, 201, 202, 203, 204, 205, 206, 207, 208});

    // a pop in the cycle in which the only entry is pending
    log_cycle(1, 300, 1'b0, 1'b0);
    expect_log("one report", 1, 300);
    log_cycle(0, 0, 1'b1, 1'b0);
    expect_log("pop of the pending entry", 0, -1);

    // pops of pending entries with reports in the same and the next cycle
    log_cycle(1, 310, 1'b0, 1'b0);
    expect_log("one report", 1, 310);
    log_cycle(2, 320, 1'b1, 1'b0);
    expect_log("pop with two reports", 2, 320);
    log_cycle(1, 330, 1'b1, 1'b0);
    expect_log("pop with one report", 2, 321);
    drain_log("pops of pending entries", {321, 330});

    // reads in the cycle after an accept, into an empty and a stored log
    log_cycle(3, 400, 1'b0, 1'b0);
    expect_log("read after three reports", 3, 400);
    @(negedge clk);
    expect_log("read two cycles after", 3, 400);
    log_cycle(2, 410, 1'b0, 1'b0);
    expect_log("read after two more reports", 5, 400);
    drain_log("reads after an accept", {400, 401, 402, 410, 411});

    // a full log with six pending entries, then pops with more reports than room
    log_cycle(9, 500, 1'b0, 1'b0);
    log_cycle(1, 510, 1'b0, 1'b0);
    @(negedge clk);
    log_cycle(6, 520, 1'b0, 1'b0);
    expect_log("full log", 16, 500);
    expect_overflow("full log", 1'b0);
    log_cycle(3, 530, 1'b1, 1'b0);
    expect_log("pop with three reports", 16, 501);
    expect_overflow("pop with three reports", 1'b1);
    log_cycle(2, 540, 1'b1, 1'b1);
    expect_log("pop with two reports and a clear", 16, 502);
    expect_overflow("refusal with a clear", 1'b1);
    log_cycle(0, 0, 1'b0, 1'b1);
    expect_overflow("clear", 1'b0);
    drain_log("full log", {
              502, 503, 504, 505, 506, 507, 508, 510, 520, 521, 522, 523, 524, 525, 530, 540});

    // reset between the accept and the write, then the log starts empty
    log_cycle(2, 600, 1'b0, 1'b0);
    @(negedge clk);
    log_cycle(3, 610, 1'b0, 1'b0);
    expect_log("before reset", 5, 600);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_log("after reset", 0, -1);
    expect_overflow("after reset", 1'b0);
    @(negedge clk);
    expect_log("idle after reset", 0, -1);
    log_cycle(1, 620, 1'b0, 1'b0);
    expect_log("first report after reset", 1, 620);
    log_cycle(8, 630, 1'b0, 1'b0);
    expect_log("reports after reset", 9, 620);
    drain_log("after reset", {620, 630, 631, 632, 633, 634, 635, 636, 637});

    // reset in the cycle after an accept into an empty log, with a report in that cycle
    log_cycle(4, 700, 1'b0, 1'b0);
    report_valid <= ReportPorts'(1);
    report <= make_report(ERR_PARITY, 710);
    rst_n = 1'b0;
    @(negedge clk);
    report_valid <= '0;
    rst_n = 1'b1;
    expect_log("reset with a pending report", 0, -1);
    @(negedge clk);
    expect_log("idle after reset", 0, -1);
    log_cycle(2, 720, 1'b0, 1'b0);
    drain_log("after a second reset", {720, 721});

    log_model_on = 1'b0;
  endtask

  // cycle watchdog: a hung link, for example one declared broken, fails the test instead of
  // running into the wall-clock limit
  localparam int WatchdogCycles = 100_000;
  int total_cycles;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles == WatchdogCycles) begin
      $error("cycle watchdog: no end after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  initial begin
    string test_name;
    seq_t  oldest;
    seq_t  future_seq;

    cfg = '0;
    rst_n = 1'b0;
    source_enable = 1'b0;
    source_limit = 1 << 30;
    return_budget = -1;
    return_enable = 1'b0;
    exact_credit = 1'b1;
    receiver_auto = 1'b0;
    receiver_expected = '0;
    accepted_count = 0;
    nak_pending = 1'b0;
    ack_delay = 20;
    nak_delay = 20;
    last_due = 0;
    nak_cycle = 0;
    advance_cycle = 0;
    allow_broken = 1'b0;
    damage_ack_count = 0;
    issue_percent = 100;
    return_percent = 100;
    ack_valid = 1'b0;
    ack = '0;
    buffer_enable = 1'b0;
    buffer_leak = 1'b0;
    buffer_early = 1'b0;
    fbuf_guard_starved = 1'b0;
    stall_count = 0;
    stomp_count = 0;
    report_valid = '0;
    report = '0;
    csr_guard_log_pop = 1'b0;
    csr_guard_log_clear_overflow = 1'b0;
    log_model_on = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "egress";
    short_message = '0;
    long_message  = '0;
    ack_message   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    first_nak_test(8'd0);
    restart_unit();
    first_nak_test(8'd1);
    restart_unit();

    // nothing counted at the first edge out of reset
    if (flit_sent_count != 0 || pkt_sent_count != 0 || stomp_sent_count != 0 || nak_count != 0 ||
        damaged_count != 0 || replay_count != 0 || timeout_count != 0 || corrected_count != 0 ||
        uncorrectable_count != 0) begin
      $error("events counted out of reset: timeouts %0d replays %0d naks %0d", timeout_count,
             replay_count, nak_count);
      errors++;
    end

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
    if (damaged_count == 0 || nak_count != 0) begin
      $error("damaged %0d nak %0d", damaged_count, nak_count);
      errors++;
    end

    replay_tests();
    ack_timing_test();
    guard_test();
    broken_copy_test();
    nak_limit_test();

    $display("flits %0d, copies %0d, packets %0d, stomps %0d, damaged acks %0d, replays %0d",
             received_count, copy_count, pkt_sent_count, stomp_sent_count, damaged_count,
             replay_count);
    log_write_test();
    $display("cycles %0d", total_cycles);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $error("TEST %s FAILED with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
