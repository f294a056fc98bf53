module tb_fbuf;
  import ro_pkg::*;

  localparam int RAM_W = DATA_W + NUM_WORDS * ECC_W;
  localparam int CODE_W = WORD_W + ECC_W;
  localparam int REPORT_PORTS = NUM_FBUF_REPORTS;

  typedef enum int {
    PHASE_LONE,
    PHASE_LONE_GAPS,
    PHASE_FEW,
    PHASE_MANY,
    PHASE_SLOW,
    PHASE_BURST,
    PHASE_FULL,
    PHASE_SCRIPT,
    PHASE_DRAIN
  } phase_e;

  logic clk;
  logic rst_n;
  csr_cfg_t cfg;
  logic ing_fbuf_write_valid_s1;
  buf_write_t ing_fbuf_write_s1;
  addr_t fbuf_ing_write_addr_s1;
  logic fbuf_ing_write_stall_s1;
  count_t fbuf_free_count;
  logic sched_fbuf_append_valid_s2;
  pq_append_t sched_fbuf_append_s2;
  logic sched_fbuf_pop_valid_s2;
  flow_t sched_fbuf_pop_flow_s2;
  logic fbuf_sched_pop_last_s2;
  queue_head_t fbuf_alist_ahead_head_s2;
  queue_head_t fbuf_alist_activate_head_s2;
  queue_head_t fbuf_alist_requeue_head_s2;
  logic pop_appended_s2;
  logic fbuf_sched_need_s2;
  logic egr_fbuf_read_ok;
  logic fbuf_egr_read_issue_s3;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  count_t fbuf_guard_read_count;
  logic fbuf_ing_abort_valid;
  flow_t fbuf_ing_abort_flow;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;
  logic fbuf_guard_starved;
  logic guard_fbuf_stall_stomp;
  logic fbuf_egr_flit_valid_s5;
  buf_flit_t fbuf_egr_flit_s5;
  logic [REPORT_PORTS-1:0] fbuf_guard_err_valid;
  err_report_t [REPORT_PORTS-1:0] fbuf_guard_err;
  tm_events_t fbuf_events;

  ro_fbuf u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .cfg                           (cfg),
      .ing_fbuf_write_valid_s1       (ing_fbuf_write_valid_s1),
      .ing_fbuf_write_s1             (ing_fbuf_write_s1),
      .fbuf_ing_write_addr_s1        (fbuf_ing_write_addr_s1),
      .fbuf_ing_write_stall_s1       (fbuf_ing_write_stall_s1),
      .fbuf_free_count               (fbuf_free_count),
      .sched_fbuf_append_valid_s2    (sched_fbuf_append_valid_s2),
      .sched_fbuf_append_s2          (sched_fbuf_append_s2),
      .sched_fbuf_pop_valid_s2       (sched_fbuf_pop_valid_s2),
      .sched_fbuf_pop_flow_s2        (sched_fbuf_pop_flow_s2),
      .fbuf_sched_pop_last_s2        (fbuf_sched_pop_last_s2),
      .ebrr_fbuf_activate_flow_s2    (sched_fbuf_append_s2.flow),
      .ebrr_fbuf_requeue_flow_s2     (sched_fbuf_pop_flow_s2),
      .ebrr_fbuf_release_flow_s2     (sched_fbuf_pop_flow_s2),
      .alist_fbuf_ahead_flow_s2      (sched_fbuf_pop_flow_s2),
      .fbuf_alist_ahead_head_s2      (fbuf_alist_ahead_head_s2),
      .fbuf_alist_activate_head_s2   (fbuf_alist_activate_head_s2),
      .fbuf_alist_requeue_head_s2    (fbuf_alist_requeue_head_s2),
      .alist_fbuf_dequeue_head_s2    (fbuf_alist_requeue_head_s2),
      .alist_fbuf_dequeue_appended_s2(pop_appended_s2),
      .fbuf_sched_need_s2            (fbuf_sched_need_s2),
      .egr_fbuf_read_ok              (egr_fbuf_read_ok),
      .fbuf_egr_read_issue_s3        (fbuf_egr_read_issue_s3),
      .fbuf_pkt_end_valid_s3         (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3               (fbuf_pkt_end_s3),
      .fbuf_guard_read_count         (fbuf_guard_read_count),
      .fbuf_ing_abort_valid          (fbuf_ing_abort_valid),
      .fbuf_ing_abort_flow           (fbuf_ing_abort_flow),
      .fbuf_drain_end_valid          (fbuf_drain_end_valid),
      .fbuf_drain_end                (fbuf_drain_end),
      .fbuf_guard_starved            (fbuf_guard_starved),
      .guard_fbuf_stall_stomp        (guard_fbuf_stall_stomp),
      .fbuf_egr_flit_valid_s5        (fbuf_egr_flit_valid_s5),
      .fbuf_egr_flit_s5              (fbuf_egr_flit_s5),
      .fbuf_guard_err_valid          (fbuf_guard_err_valid),
      .fbuf_guard_err                (fbuf_guard_err),
      .fbuf_events                   (fbuf_events)
  );

  // the scheduler's lists hand the buffer the popped flow's queue state, here from a lookup port
  assign pop_appended_s2 = sched_fbuf_append_valid_s2 &&
      sched_fbuf_append_s2.flow == sched_fbuf_pop_flow_s2;

  // codec on its own, for the exhaustive error patterns
  logic [WORD_W-1:0] codec_data;
  logic [ECC_W-1:0] codec_check;
  logic [CODE_W-1:0] codec_received;
  logic [WORD_W-1:0] codec_corrected_data;
  logic codec_corrected;
  logic codec_uncorrectable;

  ro_secded_enc u_codec_enc (
      .data (codec_data),
      .check(codec_check)
  );

  ro_secded_dec u_codec_dec (
      .data          (codec_received[WORD_W-1:0]),
      .check         (codec_received[CODE_W-1:WORD_W]),
      .corrected_data(codec_corrected_data),
      .corrected     (codec_corrected),
      .uncorrectable (codec_uncorrectable)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flit and packet records, indexed by id in write order
  logic [DATA_W-1:0] flit_data[$];
  flow_t flit_flow[$];
  bit flit_head[$];
  bit flit_tail[$];
  bit flit_marked[$];
  bit flit_single_error[$];
  bit flit_double_error[$];
  bit flit_written[$];
  addr_t flit_addr[$];
  int flit_position[$];
  int flit_cycle[$];
  int flit_granted[$];
  int packet_first[$];
  int packet_length[$];
  bit flit_poison[$];
  bit flit_forced[$];
  bit flit_read[$];
  int flit_packet[$];

  // scheduler view: packets appended per flow, and the flits owed to the read engine and the link
  int flow_queue[NUM_FLOWS][$];
  int read_order[$];
  int link_order[$];

  // ingress state
  bit open_valid;
  int open_packet;
  int open_next;
  bit arrival_valid;
  int arrival_packet;
  addr_t arrival_addr;
  int inject_flit;
  bit inject_double;
  int write_flit_now;
  int held_flit;
  bit held_poison;
  bit held_stomp;

  // phase settings
  phase_e phase;
  int lone_flow;
  int flow_span;
  int max_length;
  int min_length;
  int gap_percent;
  int read_percent;
  int pop_percent;
  int inject_percent;
  bit burst_on;

  // scripted traffic, a negative value or zero leaves the choice random
  int fixed_flow;
  int fixed_length;
  int pop_only;
  int write_budget;
  int head_gap;
  int head_gap_left;
  int pop_first;
  bit pattern_on;
  bit pattern_long;
  int pattern_short_flow;
  int pattern_long_flow;
  int force_poison_position;
  int force_double_position;

  // early ends: the packet in service, a double-bit error read in the last cycle, an end owed by
  // such an error, a stall stomp owed, and the flits owed to the drain in the order it frees them
  int service_packet;
  int service_read;
  int ecc_flit;
  bit ecc_end_due;
  int ecc_end_packet;
  int ecc_end_read;
  bit stall_pulse;
  bit stall_owed;
  bit abort_now;
  int added_flow[$];
  addr_t owed_addr[$];
  bit owed_last[$];
  int owed_flow[$];
  int owed_count;
  bit drain_end_due;
  int drain_end_flow;
  int drain_end_len;
  int unreported;

  // scrub view: the flit held at each address, reports owed by the scrub, visits and drops
  int addr_flit[BUF_FLITS];
  bit scrub_report_corrected[$];
  addr_t scrub_report_addr[$];
  int scrub_double_reports[BUF_FLITS];
  int scrub_reported_flit[BUF_FLITS];
  int scrub_visits[BUF_FLITS];
  int scrub_passes;
  int scrub_writes;
  int scrub_reports;
  int scrub_trigger_state;
  addr_t scrub_trigger_addr;
  int scrub_triggers;
  int scrub_rate_addr;
  int scrub_rate_cycles[$];
  bit force_stomp_next;
  bit write_on_ecc_end;

  // per-flow balance of stored flits against flits ended and drained
  int flow_stored[NUM_FLOWS];
  int flow_released[NUM_FLOWS];
  int pop_order[$];

  // results
  int errors;
  int cycles;
  int written;
  int issued;
  int sent;
  int lone_cycles;
  int lone_sent;
  int cut_through;
  int next_cycle_reads;
  int own_successor;
  int pop_empty_appended;
  int pop_one_appended;
  int stalled_writes;
  int lost_reads;
  int single_injected;
  int double_injected;
  int single_seen;
  int double_seen;
  int marked_seen;
  int drained;
  int longest_drain;
  int poison_ends;
  int ecc_ends_at_error;
  int ecc_ends_after;
  int stall_ends;
  int aborts;
  int pairs_seen;

  // the buffer's reports of the current cycle
  err_report_t cycle_reports[$];

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int ram_bit(int word, int code_bit);
    return (code_bit < WORD_W) ? word * WORD_W + code_bit : DATA_W + word * ECC_W + code_bit - WORD_W;
  endfunction

  task automatic flip(addr_t addr, int bit_index);
    int index;
    index = int'(addr[BANK_ADDR_W-1:0]);
    case (int'(addr[ADDR_W-1-:BANK_W]))
      0: u_dut.g_bank[0].u_ram.flip_bit(index, bit_index);
      1: u_dut.g_bank[1].u_ram.flip_bit(index, bit_index);
      2: u_dut.g_bank[2].u_ram.flip_bit(index, bit_index);
      default: u_dut.g_bank[3].u_ram.flip_bit(index, bit_index);
    endcase
  endtask

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycles, message);
  endtask

  // The corrected port carries only the corrected report of a read. The other port carries the
  // uncorrectable report of a read or the scrub's report.
  task automatic collect_reports();
    cycle_reports.delete();
    for (int port = 0; port < REPORT_PORTS; port++) begin
      if (fbuf_guard_err_valid[port]) begin
        if (port == FBUF_REPORT_CORRECTED &&
            fbuf_guard_err[port].err_type != ERR_ECC_CORRECTED) begin
          fail($sformatf("report type %0d on port %0d", fbuf_guard_err[port].err_type, port));
        end
        cycle_reports.push_back(fbuf_guard_err[port]);
      end
    end
  endtask

  function automatic string report_text(err_report_t report);
    return $sformatf("type %0d flow %0d info %0d", report.err_type, report.flow, report.info);
  endfunction

  // the reports of this cycle against the expected ones, in any order
  task automatic check_reports(string what, err_report_t expected[$]);
    err_report_t unmatched[$];
    bit found;
    unmatched = cycle_reports;
    foreach (expected[index]) begin
      found = 1'b0;
      foreach (unmatched[other]) begin
        if (!found && unmatched[other] == expected[index]) begin
          unmatched.delete(other);
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("%s: report %s missing", what, report_text(expected[index])));
      end
    end
    foreach (unmatched[index]) begin
      fail($sformatf("%s: unexpected report %s", what, report_text(unmatched[index])));
    end
  endtask

  task automatic set_phase(phase_e next_phase);
    phase = next_phase;
    lone_flow = pick(0, NUM_FLOWS - 1);
    min_length = 1;
    fixed_flow = -1;
    fixed_length = 0;
    pop_only = -1;
    pop_first = -1;
    pattern_on = 1'b0;
    write_budget = -1;
    force_poison_position = -1;
    force_double_position = -1;
    head_gap = 0;
    head_gap_left = 0;
    case (phase)
      PHASE_LONE: begin
        flow_span = 1;
        max_length = (MAX_PKT_LEN < 2) ? MAX_PKT_LEN : 2;
        gap_percent = 0;
        read_percent = 100;
        pop_percent = 100;
        inject_percent = 0;
      end
      PHASE_LONE_GAPS: begin
        flow_span = 1;
        max_length = (MAX_PKT_LEN < 3) ? MAX_PKT_LEN : 3;
        gap_percent = 25;
        read_percent = 85;
        pop_percent = 100;
        inject_percent = 0;
      end
      PHASE_FEW: begin
        flow_span = (NUM_FLOWS < 4) ? NUM_FLOWS : 4;
        max_length = MAX_PKT_LEN;
        gap_percent = 20;
        read_percent = 80;
        pop_percent = 90;
        inject_percent = 4;
      end
      PHASE_MANY: begin
        flow_span = NUM_FLOWS;
        max_length = (MAX_PKT_LEN < 8) ? MAX_PKT_LEN : 8;
        gap_percent = 5;
        read_percent = 60;
        pop_percent = 70;
        inject_percent = 4;
      end
      PHASE_SLOW: begin
        flow_span = NUM_FLOWS;
        max_length = MAX_PKT_LEN;
        gap_percent = 0;
        read_percent = 15;
        pop_percent = 100;
        inject_percent = 4;
      end
      PHASE_BURST: begin
        flow_span = (NUM_FLOWS < 16) ? NUM_FLOWS : 16;
        max_length = MAX_PKT_LEN;
        gap_percent = 10;
        read_percent = 100;
        pop_percent = 100;
        inject_percent = 4;
      end
      PHASE_FULL: begin
        flow_span = NUM_FLOWS;
        max_length = MAX_PKT_LEN;
        min_length = MAX_PKT_LEN;
        gap_percent = 30;
        read_percent = 60;
        pop_percent = 100;
        inject_percent = 0;
      end
      PHASE_SCRIPT: begin
        gap_percent = 0;
        read_percent = 0;
        pop_percent = 100;
        inject_percent = 0;
      end
      default: begin
        read_percent = 100;
        pop_percent = 100;
        inject_percent = 0;
      end
    endcase
  endtask

  function automatic int new_packet();
    int packet;
    int length;
    flow_t flow;
    packet = packet_first.size();
    length = chance(50) ? pick(1, (max_length < 3) ? max_length : 3) : pick(1, max_length);
    length = (length < min_length) ? min_length : length;
    flow   = flow_t'((flow_span == 1) ? lone_flow : pick(0, flow_span - 1));
    if (fixed_length > 0) begin
      length = fixed_length;
    end
    if (fixed_flow >= 0) begin
      flow = flow_t'(fixed_flow);
    end
    if (pattern_on) begin
      flow = flow_t'(pattern_long ? pattern_long_flow : pattern_short_flow);
      length = pattern_long ? 3 : 1;
      pattern_long = !pattern_long;
    end
    packet_first.push_back(flit_data.size());
    packet_length.push_back(length);
    for (int position = 0; position < length; position++) begin
      flit_data.push_back(random_data());
      flit_flow.push_back(flow);
      flit_head.push_back(position == 0);
      flit_tail.push_back(position == length - 1);
      flit_marked.push_back(1'b0);
      flit_poison.push_back(1'b0);
      flit_forced.push_back(1'b0);
      flit_read.push_back(1'b0);
      flit_packet.push_back(packet);
      flit_single_error.push_back(1'b0);
      flit_double_error.push_back(1'b0);
      flit_written.push_back(1'b0);
      flit_addr.push_back('0);
      flit_position.push_back(position);
      flit_cycle.push_back(0);
      flit_granted.push_back(0);
    end
    return packet;
  endfunction

  // ingress: one packet open at a time, a head only with MAX_PKT_LEN entries free, and a stalled
  // flit offered again in the next cycle
  task automatic drive_write(output int flit);
    bit poison;
    bit stomp;
    flit = -1;
    ing_fbuf_write_valid_s1 = 1'b0;
    ing_fbuf_write_s1 = '0;
    if (held_flit >= 0) begin
      flit = held_flit;
      poison = held_poison;
      stomp = held_stomp;
      held_flit = -1;
      offer_write(flit, poison, stomp);
      return;
    end
    if (chance(gap_percent) || write_budget == 0) begin
      return;
    end
    if (head_gap_left > 0) begin
      head_gap_left--;
      return;
    end
    if (write_on_ecc_end && !ecc_end_due) begin
      return;
    end
    if (!open_valid) begin
      if (phase == PHASE_DRAIN || (phase != PHASE_SCRIPT && int'(fbuf_free_count) < MAX_PKT_LEN)) begin
        return;
      end
      open_packet = new_packet();
      open_next   = packet_first[open_packet];
      open_valid  = 1'b1;
    end
    flit = open_next;
    if (write_budget > 0) begin
      write_budget--;
    end
    if (flit_head[flit] && !flit_tail[flit]) begin
      head_gap_left = head_gap;
    end
    poison = chance(inject_percent / 2) || flit_position[flit] == force_poison_position;
    stomp = chance(inject_percent / 2) || force_stomp_next;
    force_stomp_next = 1'b0;
    flit_marked[flit] = poison || stomp;
    flit_poison[flit] = poison;
    offer_write(flit, poison, stomp);
  endtask

  task automatic offer_write(inout int flit, input bit poison, input bit stomp);
    ing_fbuf_write_s1 = '{
        data: flit_data[flit],
        flow : flit_flow[flit],
        head: flit_head[flit],
        tail: flit_tail[flit],
        poison: poison,
        stomp: stomp
    };
    if (fbuf_ing_write_stall_s1) begin
      stalled_writes++;
      held_flit = flit;
      held_poison = poison;
      held_stomp = stomp;
      flit = -1;
    end else begin
      ing_fbuf_write_valid_s1 = 1'b1;
    end
  endtask

  // scheduler: the append is applied before the pop, and a pop only with need
  task automatic drive_pop();
    int candidates[$];
    int flow;
    sched_fbuf_pop_valid_s2 = 1'b0;
    sched_fbuf_pop_flow_s2  = '0;
    if (!fbuf_sched_need_s2 || !chance(pop_percent)) begin
      return;
    end
    for (int index = 0; index < NUM_FLOWS; index++) begin
      if (flow_queue[index].size() != 0 && (pop_only < 0 || index == pop_only)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    if (pop_first >= 0 && flow_queue[pop_first].size() != 0) begin
      candidates = '{pop_first};
    end
    if (candidates.size() == 1) begin
      flow = candidates[0];
    end else if (sched_fbuf_append_valid_s2 && chance(
            50
        ) && (pop_only < 0 || int'(sched_fbuf_append_s2.flow) == pop_only)) begin
      flow = int'(sched_fbuf_append_s2.flow);
    end else begin
      flow = candidates[pick(0, candidates.size()-1)];
    end
    sched_fbuf_pop_valid_s2 = 1'b1;
    sched_fbuf_pop_flow_s2  = flow_t'(flow);
  endtask

  // the flit added by a stall stomp: zero data, tail and stomp, no ECC event
  task automatic check_added();
    int flow;
    flow = added_flow.pop_front();
    if (fbuf_egr_flit_s5.data !== '0 || int'(fbuf_egr_flit_s5.flow) != flow ||
        fbuf_egr_flit_s5.head !== 1'b0 || fbuf_egr_flit_s5.tail !== 1'b1 ||
        fbuf_egr_flit_s5.stomp !== 1'b1) begin
      fail($sformatf(
           "added flit: flow %0d head %0b tail %0b stomp %0b",
           fbuf_egr_flit_s5.flow,
           fbuf_egr_flit_s5.head,
           fbuf_egr_flit_s5.tail,
           fbuf_egr_flit_s5.stomp
           ));
    end
    if (fbuf_events.ecc_corrected || fbuf_events.ecc_uncorrectable || cycle_reports.size() != 0) begin
      check_scrub_report();
    end
  endtask

  // an ECC report that no read explains must be the oldest one owed by the scrub
  task automatic check_scrub_report();
    bit corrected;
    addr_t addr;
    err_report_t expected[$];
    if (scrub_report_addr.size() == 0) begin
      fail("ECC report with no read and no scrub decision");
      return;
    end
    corrected = scrub_report_corrected.pop_front();
    addr = scrub_report_addr.pop_front();
    scrub_reports++;
    if (fbuf_events.ecc_corrected !== corrected || fbuf_events.ecc_uncorrectable !== !corrected) begin
      fail($sformatf(
           "scrub report: events %0b %0b, expected corrected %0b at %0d",
           fbuf_events.ecc_corrected,
           fbuf_events.ecc_uncorrectable,
           corrected,
           addr
           ));
    end
    expected.push_back('{
        err_type: corrected ? ERR_ECC_CORRECTED : ERR_ECC_UNCORRECTABLE,
        flow : '0,
        info: 16'(addr)
    });
    check_reports("scrub report", expected);
  endtask

  // Scrub decisions are checked when they are taken, against the flit held at the address.
  task automatic check_scrub();
    int flit;
    addr_t addr;
    addr = u_dut.scrub_addr_q;
    flit = addr_flit[addr];
    if (u_dut.scrub_done) begin
      scrub_visits[addr]++;
      if (int'(addr) == scrub_rate_addr) begin
        scrub_rate_cycles.push_back(cycles);
      end
      if (int'(addr) == BUF_FLITS - 1) begin
        scrub_passes++;
      end
    end
    if (u_dut.scrub_write) begin
      scrub_writes++;
      if (flit < 0 || !flit_single_error[flit] || flit_read[flit]) begin
        fail($sformatf("scrub write-back at address %0d without a stored single-bit fault", addr));
      end else begin
        flit_single_error[flit] = 1'b0;
      end
    end
    if (u_dut.scrub_report_load) begin
      scrub_report_corrected.push_back(u_dut.scrub_write);
      scrub_report_addr.push_back(addr);
      if (!u_dut.scrub_write) begin
        scrub_double_reports[addr]++;
        if (flit < 0 || !flit_double_error[flit]) begin
          fail($sformatf("scrub reports a double-bit error at address %0d without one", addr));
        end
        if (flit >= 0 && scrub_reported_flit[addr] == flit) begin
          fail($sformatf("scrub reports address %0d again before it is written", addr));
        end
        scrub_reported_flit[addr] = flit;
      end
    end
  endtask

  task automatic check_output();
    int flit;
    bit expect_stomp;
    bit expect_tail;
    err_report_t expected[$];
    collect_reports();
    if (!fbuf_egr_flit_valid_s5) begin
      if (fbuf_events.ecc_corrected || fbuf_events.ecc_uncorrectable || cycle_reports.size() != 0) begin
        check_scrub_report();
      end
      return;
    end
    if (link_order.size() == 0) begin
      fail("unexpected flit out");
      return;
    end
    flit = link_order.pop_front();
    sent++;
    if (phase == PHASE_LONE) begin
      lone_sent++;
    end
    if (flit < 0) begin
      check_added();
      return;
    end
    // a double-bit flit leaves as it is when the flit behind it ends the packet
    expect_tail = flit_tail[flit] || flit_poison[flit] || flit_forced[flit];
    expect_stomp = flit_marked[flit] || flit_forced[flit] || (flit_double_error[flit] && expect_tail);
    if (!flit_double_error[flit] && fbuf_egr_flit_s5.data !== flit_data[flit]) begin
      fail($sformatf("flit %0d data mismatch", flit));
    end
    if (fbuf_egr_flit_s5.flow !== flit_flow[flit] || fbuf_egr_flit_s5.head !== flit_head[flit] ||
        fbuf_egr_flit_s5.tail !== expect_tail || fbuf_egr_flit_s5.stomp !== expect_stomp) begin
      fail($sformatf(
           "flit %0d: flow %0d head %0b tail %0b stomp %0b, expected %0d %0b %0b %0b",
           flit,
           fbuf_egr_flit_s5.flow,
           fbuf_egr_flit_s5.head,
           fbuf_egr_flit_s5.tail,
           fbuf_egr_flit_s5.stomp,
           flit_flow[flit],
           flit_head[flit],
           expect_tail,
           expect_stomp
           ));
    end
    if (flit_marked[flit]) begin
      marked_seen++;
    end
    if (!flit_single_error[flit] && !flit_double_error[flit] && (fbuf_events.ecc_corrected ||
        fbuf_events.ecc_uncorrectable || cycle_reports.size() != 0)) begin
      check_scrub_report();
      return;
    end
    if (fbuf_events.ecc_corrected !== flit_single_error[flit] ||
        fbuf_events.ecc_uncorrectable !== flit_double_error[flit]) begin
      fail($sformatf(
           "flit %0d: ECC events %0b %0b, expected %0b %0b",
           flit,
           fbuf_events.ecc_corrected,
           fbuf_events.ecc_uncorrectable,
           flit_single_error[flit],
           flit_double_error[flit]
           ));
    end
    // a flit with both kinds of error gives one report of each
    if (flit_single_error[flit] || flit_double_error[flit]) begin
      if (flit_double_error[flit]) begin
        expected.push_back('{
            err_type: ERR_ECC_UNCORRECTABLE,
            flow : flit_flow[flit],
            info: 16'(flit_addr[flit])
        });
      end
      if (flit_single_error[flit]) begin
        expected.push_back('{
            err_type: ERR_ECC_CORRECTED,
            flow : flit_flow[flit],
            info: 16'(flit_addr[flit])
        });
      end
      check_reports($sformatf("flit %0d", flit), expected);
      single_seen += int'(flit_single_error[flit]);
      double_seen += int'(flit_double_error[flit]);
      pairs_seen += int'(flit_single_error[flit] && flit_double_error[flit]);
    end else if (cycle_reports.size() != 0) begin
      fail($sformatf("flit %0d: unexpected error report", flit));
    end
  endtask

  // The rest of an ended packet leaves the read order. Its stored flits, the one written in this
  // cycle included, are owed to the drain, and a packet still open is aborted at intake.
  function automatic bit end_packet(int packet, int read);
    int first;
    int count;
    int flit;
    bit open_now;
    first = packet_first[packet];
    while (read_order.size() != 0 && flit_packet[read_order[0]] == packet) begin
      void'(read_order.pop_front());
    end
    open_now = open_valid && open_packet == packet &&
        !(write_flit_now >= 0 && flit_tail[write_flit_now]);
    count = 0;
    for (int position = read; position < packet_length[packet]; position++) begin
      flit = first + position;
      if (flit_written[flit] || flit == write_flit_now) begin
        owed_addr.push_back(flit == write_flit_now ? fbuf_ing_write_addr_s1 : flit_addr[flit]);
        owed_flow.push_back(int'(flit_flow[first]));
        owed_last.push_back(1'b0);
        count++;
      end
    end
    if (count != 0) begin
      owed_last[owed_last.size()-1] = 1'b1;
    end
    if (open_now) begin
      aborts++;
      abort_now = 1'b1;
    end
    return open_now;
  endfunction

  task automatic check_end(string what, int packet, int length, bit stomp, bit ecc_error,
                           bit added);
    if (!fbuf_pkt_end_valid_s3 || int'(fbuf_pkt_end_s3.flow) != int'(flit_flow[packet_first[packet]])
        || int'(fbuf_pkt_end_s3.len) != length || fbuf_pkt_end_s3.stomp !== stomp ||
        fbuf_pkt_end_s3.ecc_error !== ecc_error || fbuf_pkt_end_s3.added !== added) begin
      fail($sformatf(
           "%s of packet %0d: end %0b flow %0d len %0d stomp %0b ecc %0b added %0b, expected len %0d",
           what,
           packet,
           fbuf_pkt_end_valid_s3,
           fbuf_pkt_end_s3.flow,
           fbuf_pkt_end_s3.len,
           fbuf_pkt_end_s3.stomp,
           fbuf_pkt_end_s3.ecc_error,
           fbuf_pkt_end_s3.added,
           length
           ));
    end
  endtask

  task automatic check_abort(bit expected, int packet);
    if (fbuf_ing_abort_valid !== expected || (expected &&
        int'(fbuf_ing_abort_flow) != int'(flit_flow[packet_first[packet]]))) begin
      fail($sformatf(
           "abort %0b flow %0d, expected %0b", fbuf_ing_abort_valid, fbuf_ing_abort_flow, expected
           ));
    end
  endtask

  task automatic check_issue();
    int flit;
    int packet;
    bit end_now;
    bit after_error;

    // a double-bit error ends its packet two cycles after the read, with no read in that cycle
    if (ecc_end_due) begin
      ecc_end_due = 1'b0;
      if (fbuf_egr_read_issue_s3) begin
        fail("read in the cycle of a double-bit error end");
      end
      check_end("double-bit error end", ecc_end_packet, ecc_end_read, 1'b1, 1'b1, 1'b0);
      check_abort(end_packet(ecc_end_packet, ecc_end_read), ecc_end_packet);
      return;
    end

    if (!fbuf_egr_read_issue_s3) begin
      if (fbuf_pkt_end_valid_s3) begin
        fail("packet end without a read");
      end
      check_abort(1'b0, 0);
      if (ecc_flit >= 0) begin
        flit_forced[ecc_flit] = 1'b1;
        ecc_end_due = 1'b1;
        ecc_end_packet = flit_packet[ecc_flit];
        ecc_end_read = flit_position[ecc_flit] + 1;
        ecc_ends_at_error++;
        ecc_flit = -1;
      end
      // the read engine needs a cycle after the grant and two after the write of a flit
      if (egr_fbuf_read_ok && read_order.size() != 0 && flit_written[read_order[0]] &&
          cycles >= flit_cycle[read_order[0]] + 2 && cycles > flit_granted[read_order[0]] &&
          !stall_owed && !u_dut.drain_full) begin
        lost_reads++;
      end
      return;
    end
    if (!egr_fbuf_read_ok) begin
      fail("read without permission");
    end

    // stall stomp: the added flit takes the read slot, no RAM is read
    if (stall_owed) begin
      stall_owed = 1'b0;
      stall_ends++;
      if (u_dut.bank_read_s3 != '0) begin
        fail("RAM read for the added flit");
      end
      check_end("stall stomp", service_packet, service_read + 1, 1'b1, 1'b0, 1'b1);
      link_order.push_back(-1);
      added_flow.push_back(int'(flit_flow[packet_first[service_packet]]));
      check_abort(end_packet(service_packet, service_read), service_packet);
      return;
    end

    if (read_order.size() == 0) begin
      fail("read with nothing granted");
      return;
    end
    flit = read_order.pop_front();
    packet = flit_packet[flit];
    flit_read[flit] = 1'b1;
    addr_flit[flit_addr[flit]] = -1;
    issued++;
    if (!flit_written[flit]) begin
      fail($sformatf("flit %0d read before it was written", flit));
    end
    if (flit_head[flit] && !flit_written[flit+packet_length_of(flit)-1]) begin
      cut_through++;
    end
    if (flit_cycle[flit] == cycles - 1) begin
      next_cycle_reads++;
    end
    if (int'(fbuf_guard_read_count) != flit_position[flit] + unreported) begin
      fail($sformatf(
           "read count %0d at flit position %0d with %0d drained",
           fbuf_guard_read_count,
           flit_position[flit],
           unreported
           ));
    end
    service_packet = packet;
    service_read = flit_position[flit] + 1;

    // the flit read right behind a double-bit error becomes the last
    after_error = ecc_flit >= 0;
    if (after_error) begin
      flit_forced[flit] = 1'b1;
      ecc_flit = -1;
    end

    end_now = flit_tail[flit] || flit_poison[flit];
    if (end_now) begin
      check_end("packet end", packet, flit_position[flit] + 1, flit_marked[flit], 1'b0, 1'b0);
    end else if (fbuf_pkt_end_valid_s3) begin
      fail($sformatf("flit %0d: packet end on a flit that is not the last", flit));
    end
    if (end_now && !flit_tail[flit]) begin
      poison_ends++;
      check_abort(end_packet(packet, flit_position[flit] + 1), packet);
    end else begin
      check_abort(1'b0, 0);
    end
    if (after_error && !end_now) begin
      ecc_end_due = 1'b1;
      ecc_end_packet = packet;
      ecc_end_read = flit_position[flit] + 1;
      ecc_ends_after++;
    end
    if (flit_double_error[flit] && !end_now && !flit_forced[flit]) begin
      ecc_flit = flit;
    end
    link_order.push_back(flit);
  endtask

  // drain frees in link order, one report per packet in the cycle after its last free
  task automatic check_drain();
    if (fbuf_drain_end_valid !== drain_end_due || (drain_end_due &&
        (int'(fbuf_drain_end.flow) != drain_end_flow || int'(fbuf_drain_end.len) != drain_end_len)))
    begin
      fail($sformatf(
           "drain end %0b flow %0d len %0d, expected %0b flow %0d len %0d",
           fbuf_drain_end_valid,
           fbuf_drain_end.flow,
           fbuf_drain_end.len,
           drain_end_due,
           drain_end_flow,
           drain_end_len
           ));
    end
    if (drain_end_due) begin
      flow_released[drain_end_flow] += drain_end_len;
      unreported -= drain_end_len;
      drain_end_due = 1'b0;
    end
    if (u_dut.drain_free_valid) begin
      if (owed_addr.size() == 0 || u_dut.drain_free_addr !== owed_addr[0]) begin
        fail($sformatf("drain frees address %0d", u_dut.drain_free_addr));
      end else begin
        owed_count++;
        drained++;
        addr_flit[u_dut.drain_free_addr] = -1;
        unreported++;
        if (owed_last[0]) begin
          drain_end_due = 1'b1;
          drain_end_flow = owed_flow[0];
          drain_end_len = owed_count;
          longest_drain = (owed_count > longest_drain) ? owed_count : longest_drain;
          owed_count = 0;
        end
        void'(owed_addr.pop_front());
        void'(owed_last.pop_front());
        void'(owed_flow.pop_front());
      end
    end
  endtask

  function automatic int packet_length_of(int flit);
    int start;
    start = flit - flit_position[flit];
    for (int index = packet_first.size() - 1; index >= 0; index--) begin
      if (packet_first[index] == start) begin
        return packet_length[index];
      end
    end
    return 1;
  endfunction

  // one clock cycle: drive after the falling edge, check just before the rising edge
  task automatic step();
    int flit;
    int expected_free;
    int packet;
    int queued;
    @(negedge clk);
    cycles++;

    if (inject_flit >= 0) begin
      if (chance(60) && !inject_double) begin
        flit_single_error[inject_flit] = 1'b1;
        single_injected++;
        flip(flit_addr[inject_flit], pick(0, RAM_W - 1));
      end else begin
        int word;
        int first_bit;
        int second_bit;
        word = pick(0, NUM_WORDS - 1);
        first_bit = pick(0, CODE_W - 1);
        second_bit = (first_bit + pick(1, CODE_W - 1)) % CODE_W;
        flit_double_error[inject_flit] = 1'b1;
        double_injected++;
        flip(flit_addr[inject_flit], ram_bit(word, first_bit));
        flip(flit_addr[inject_flit], ram_bit(word, second_bit));
      end
      inject_flit   = -1;
      inject_double = 1'b0;
    end

    sched_fbuf_append_valid_s2 = arrival_valid;
    sched_fbuf_append_s2 = '0;
    if (arrival_valid) begin
      sched_fbuf_append_s2 = '{
          flow : flit_flow[packet_first[arrival_packet]],
          head_addr: arrival_addr,
          single: packet_length[arrival_packet] == 1 || flit_poison[packet_first[arrival_packet]]
      };
      flow_queue[sched_fbuf_append_s2.flow].push_back(arrival_packet);
    end

    if (phase == PHASE_BURST && chance(3)) begin
      burst_on = !burst_on;
    end
    // Reads are held off while a packet fills the buffer, so that the free entries gather in the
    // bank the read engine waits on and the next reads collide with the writes.
    if (phase == PHASE_BURST) begin
      egr_fbuf_read_ok = burst_on;
    end else if (phase == PHASE_FULL && open_valid && int'(fbuf_free_count) > NUM_BANKS * 2) begin
      egr_fbuf_read_ok = 1'b0;
    end else begin
      egr_fbuf_read_ok = chance(read_percent);
    end

    // a directed read waits for the scrub to reach a chosen step at a chosen address
    if (scrub_trigger_state >= 0) begin
      egr_fbuf_read_ok = int'(u_dut.scrub_state_q) == scrub_trigger_state &&
          u_dut.scrub_addr_q == scrub_trigger_addr && (scrub_trigger_state != 0 ||
          (u_dut.scrub_due_q && !u_dut.scrub_report_valid_q));
      if (egr_fbuf_read_ok) begin
        scrub_trigger_state = -1;
        scrub_triggers++;
      end
    end

    guard_fbuf_stall_stomp = stall_pulse;
    if (stall_pulse) begin
      stall_owed = 1'b1;
    end

    #1;
    drive_write(flit);
    write_flit_now = flit;
    drive_pop();

    #1;
    expected_free = BUF_FLITS - written + issued + drained;
    if (int'(fbuf_free_count) != expected_free) begin
      fail($sformatf("free count %0d, expected %0d", fbuf_free_count, expected_free));
    end

    if (sched_fbuf_pop_valid_s2) begin
      queued = flow_queue[sched_fbuf_pop_flow_s2].size();
      if (sched_fbuf_append_valid_s2 && sched_fbuf_append_s2.flow == sched_fbuf_pop_flow_s2) begin
        if (queued == 1) begin
          pop_empty_appended++;
        end else if (queued == 2) begin
          pop_one_appended++;
        end
      end
      if (fbuf_sched_pop_last_s2 !== (queued == 1)) begin
        fail($sformatf(
             "pop of flow %0d with %0d packets: last %0b",
             sched_fbuf_pop_flow_s2,
             queued,
             fbuf_sched_pop_last_s2
             ));
      end
      packet = flow_queue[sched_fbuf_pop_flow_s2].pop_front();
      for (int position = 0; position < packet_length[packet]; position++) begin
        read_order.push_back(packet_first[packet] + position);
        flit_granted[packet_first[packet]+position] = cycles;
      end
    end

    check_scrub();
    if (fbuf_pkt_end_valid_s3) begin
      flow_released[fbuf_pkt_end_s3.flow] += int'(fbuf_pkt_end_s3.len) - int'(fbuf_pkt_end_s3.added);
    end
    check_issue();
    check_output();
    check_drain();

    arrival_valid = 1'b0;
    if (flit >= 0) begin
      written++;
      flit_written[flit] = 1'b1;
      flit_addr[flit] = fbuf_ing_write_addr_s1;
      addr_flit[fbuf_ing_write_addr_s1] = flit;
      flow_stored[flit_flow[flit]]++;
      flit_cycle[flit] = cycles;
      if (!flit_head[flit] && flit_addr[flit-1] == fbuf_ing_write_addr_s1) begin
        own_successor++;
      end
      if (flit_head[flit]) begin
        arrival_valid  = 1'b1;
        arrival_packet = open_packet;
        arrival_addr   = fbuf_ing_write_addr_s1;
      end
      if (flit_tail[flit]) begin
        open_valid = 1'b0;
      end else begin
        open_next++;
      end
      if (chance(inject_percent)) begin
        inject_flit = flit;
      end
      if (flit_position[flit] == force_double_position) begin
        inject_flit   = flit;
        inject_double = 1'b1;
      end
    end

    // an aborted packet is not written any further
    if (abort_now) begin
      abort_now  = 1'b0;
      open_valid = 1'b0;
      if (held_flit >= 0 && flit_packet[held_flit] == service_packet) begin
        held_flit = -1;
      end
    end

    if (phase == PHASE_LONE) begin
      lone_cycles++;
    end
  endtask

  function automatic bit all_done();
    int queued;
    queued = 0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      queued += flow_queue[flow].size();
    end
    return !open_valid && !arrival_valid && queued == 0 && read_order.size() == 0 &&
        link_order.size() == 0 && !fbuf_egr_flit_valid_s5 && owed_addr.size() == 0 &&
        !drain_end_due && !ecc_end_due && ecc_flit < 0 && !stall_owed &&
        int'(u_dut.scrub_state_q) == 0 && !u_dut.scrub_report_valid_q &&
        scrub_report_addr.size() == 0;
  endfunction

  // The buffer is filled but for one entry, which the head of a 2-flit packet takes. Its tail
  // comes two cycles later and waits until the read of the head frees that entry again.
  task automatic run_own_successor();
    int successors_before;
    successors_before = own_successor;
    set_phase(PHASE_SCRIPT);
    pop_only = 0;
    fixed_flow = NUM_FLOWS - 1;
    fixed_length = 1;
    write_budget = BUF_FLITS - 1;
    repeat (BUF_FLITS + 4) step();
    read_percent = 100;
    fixed_flow = 0;
    fixed_length = 2;
    head_gap = 2;
    write_budget = 2;
    repeat (8) step();
    if (own_successor == successors_before) begin
      fail("tail not written at the address of its head");
    end
    pop_only = -1;
    write_budget = 0;
    repeat (BUF_FLITS + 8) step();
  endtask

  task automatic write_all();
    for (int guard = 0; write_budget != 0 || open_valid || held_flit >= 0; guard++) begin
      if (guard == 4 * BUF_FLITS) begin
        fail($sformatf("%0d flits still to write", write_budget));
        break;
      end
      step();
    end
  endtask

  // Bank concentration. With reads and grants held, 1-flit packets of flow A land in bank 0 and 3-flit
  // packets of flow B in banks 1 to 3 until MAX_PKT_LEN entries are free. A is then read alone
  // from bank 0 while B fills the other banks, so every free entry ends up in bank 0, and a packet
  // of MAX_PKT_LEN flits is written while A still waits there.
  task automatic run_bank_concentration();
    localparam int FlowA = 1;
    localparam int FlowB = 2;
    localparam int FlowLong = 3;
    int lost_before;
    int stalled_before;
    int start_cycle;
    int long_head;
    int long_packet;
    int long_written;
    lost_before = lost_reads;
    stalled_before = stalled_writes;
    set_phase(PHASE_SCRIPT);
    pop_percent = 0;
    pattern_on = 1'b1;
    pattern_long = 1'b0;
    pattern_short_flow = FlowA;
    pattern_long_flow = FlowB;
    write_budget = BUF_FLITS - MAX_PKT_LEN;
    write_all();
    repeat (2) step();
    for (int flit = 0; flit < flit_data.size(); flit++) begin
      if (int'(flit_flow[flit]) == FlowA && flit_addr[flit][ADDR_W-1-:BANK_W] != '0) begin
        fail($sformatf("flit %0d of flow A in bank %0d", flit, flit_addr[flit][ADDR_W-1-:BANK_W]));
      end
    end
    if (int'(fbuf_free_count) != MAX_PKT_LEN) begin
      fail($sformatf("%0d entries free after the fill", fbuf_free_count));
    end

    start_cycle = cycles;
    pattern_on = 1'b0;
    read_percent = 100;
    pop_percent = 100;
    pop_first = FlowA;
    fixed_flow = FlowB;
    fixed_length = 3;
    write_budget = 3 * MAX_PKT_LEN / NUM_BANKS;
    write_all();

    long_head = flit_data.size();
    long_packet = packet_first.size();
    fixed_flow = FlowLong;
    fixed_length = MAX_PKT_LEN;
    write_budget = MAX_PKT_LEN;
    write_all();
    long_written = cycles;

    write_budget = 0;
    pop_first = -1;
    for (int guard = 0; guard < 4 * BUF_FLITS && !all_done(); guard++) step();
    $display("MEASURE bank concentration: %0d read cycles lost, %0d writes stalled",
             lost_reads - lost_before, stalled_writes - stalled_before);
    $display("MEASURE bank concentration: long packet written in %0d cycles from its head",
             long_written - flit_cycle[long_head] + 1);
    $display("MEASURE bank concentration: %0d flits read in %0d cycles", issued,
             cycles - start_cycle);
    if (packet_length[long_packet] != MAX_PKT_LEN) begin
      fail("long packet not built");
    end
    if (lost_reads != lost_before) begin
      fail($sformatf("%0d read cycles lost to bank conflicts", lost_reads - lost_before));
    end
  endtask

  // Directed early ends. A complete packet of MAX_PKT_LEN flits ended at its second flit is
  // drained whole; an open one ended at its second flit is aborted and its stored rest drained; a
  // double-bit error ends its packet at the next flit read right behind it, or at its own flit.
  task automatic run_stomp();
    int count_before;
    set_phase(PHASE_SCRIPT);
    read_percent = 100;

    pop_percent = 0;
    fixed_flow = 1;
    fixed_length = MAX_PKT_LEN;
    force_poison_position = 1;
    write_budget = MAX_PKT_LEN;
    write_all();
    force_poison_position = -1;
    count_before = drained;
    pop_percent = 100;
    repeat (MAX_PKT_LEN + 10) step();
    if (drained - count_before != MAX_PKT_LEN - 2) begin
      fail($sformatf(
           "%0d flits drained of a packet ended at its second flit", drained - count_before));
    end

    count_before = aborts;
    fixed_flow = 2;
    head_gap = 2;
    force_poison_position = 1;
    write_budget = 3;
    repeat (12) step();
    force_poison_position = -1;
    head_gap = 0;
    write_budget = 0;
    repeat (MAX_PKT_LEN + 10) step();
    if (aborts - count_before != 1) begin
      fail("open packet ended at a poisoned flit not aborted");
    end

    pop_percent = 0;
    fixed_flow = 3;
    force_double_position = 1;
    write_budget = MAX_PKT_LEN;
    write_all();
    repeat (2) step();
    pop_percent = 100;
    repeat (MAX_PKT_LEN + 10) step();

    count_before = aborts;
    fixed_length = 4;
    write_budget = 2;
    repeat (12) step();
    force_double_position = -1;
    write_budget = 0;
    repeat (10) step();
    if (aborts - count_before != 1) begin
      fail("open packet ended by a double-bit error not aborted");
    end
  endtask

  // The stall stomp ends a starved packet with an added flit in the next cycle with read
  // permission. The packet is still open at intake, so it is aborted there.
  task automatic run_stall();
    set_phase(PHASE_SCRIPT);
    read_percent = 100;
    fixed_flow   = 3;
    fixed_length = 4;
    write_budget = 2;
    repeat (10) step();
    if (!fbuf_guard_starved) begin
      fail("starved packet not reported");
    end
    read_percent = 0;
    step();
    if (fbuf_guard_starved) begin
      fail("starvation reported without read permission");
    end
    stall_pulse = 1'b1;
    step();
    stall_pulse = 1'b0;
    repeat (3) step();
    if (stall_owed == 1'b0) begin
      fail("added flit sent without read permission");
    end
    read_percent = 100;
    repeat (8) step();

    // the same with the next flits stored but not read when the stomp comes
    fixed_length = MAX_PKT_LEN;
    write_budget = 2;
    repeat (10) step();
    read_percent = 0;
    write_budget = 1;
    repeat (3) step();
    stall_pulse = 1'b1;
    step();
    stall_pulse  = 1'b0;
    read_percent = 100;
    write_budget = 0;
    repeat (MAX_PKT_LEN + 10) step();
  endtask

  // Scrub behind a held link. Single-bit faults in stored flits are corrected before the read,
  // double-bit faults are reported once in stored flits and never in free entries.
  task automatic run_scrub_hold();
    localparam int Interval = 2;
    int stored[$];
    int free_addr[$];
    int singles[$];
    int doubles[$];
    int passes;
    int reports_before;
    int writes_before;
    int index;
    set_phase(PHASE_SCRIPT);
    flow_span = (NUM_FLOWS < 8) ? NUM_FLOWS : 8;
    fixed_length = (MAX_PKT_LEN < 4) ? MAX_PKT_LEN : 4;
    pop_percent = 0;
    write_budget = BUF_FLITS / 2;
    write_all();
    repeat (2) step();

    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      if (addr_flit[addr] >= 0) begin
        stored.push_back(addr);
      end else begin
        free_addr.push_back(addr);
      end
    end
    stored.shuffle();
    free_addr.shuffle();
    for (int count = 0; count < stored.size() / 2; count++) begin
      if (count % 2 == 0) begin
        singles.push_back(stored[count]);
        flit_single_error[addr_flit[stored[count]]] = 1'b1;
        flip(addr_t'(stored[count]), pick(0, RAM_W - 1));
      end else begin
        doubles.push_back(stored[count]);
        flit_double_error[addr_flit[stored[count]]] = 1'b1;
        index = pick(0, NUM_WORDS - 1);
        flip(addr_t'(stored[count]), ram_bit(index, 3));
        flip(addr_t'(stored[count]), ram_bit(index, WORD_W + 2));
      end
    end
    for (int count = 0; count < 4 && count < free_addr.size(); count++) begin
      index = pick(0, NUM_WORDS - 1);
      flip(addr_t'(free_addr[count]), ram_bit(index, 0));
      flip(addr_t'(free_addr[count]), ram_bit(index, CODE_W - 1));
    end

    foreach (scrub_visits[addr]) begin
      scrub_visits[addr] = 0;
      scrub_double_reports[addr] = 0;
    end
    reports_before = scrub_reports;
    writes_before = scrub_writes;
    passes = scrub_passes;
    cfg.scrub_interval = LIMIT_W'(Interval);
    for (int guard = 0; scrub_passes < passes + 2; guard++) begin
      if (guard == 4 * BUF_FLITS * Interval) begin
        fail("scrub made no two passes");
        break;
      end
      step();
    end
    cfg.scrub_interval = '0;
    repeat (6) step();

    if (scrub_writes - writes_before != singles.size()) begin
      fail($sformatf(
           "%0d write-backs for %0d single-bit faults", scrub_writes - writes_before, singles.size()
           ));
    end
    foreach (singles[count]) begin
      if (flit_single_error[addr_flit[singles[count]]]) begin
        fail($sformatf("single-bit fault at address %0d not corrected", singles[count]));
      end
    end
    foreach (doubles[count]) begin
      if (scrub_visits[doubles[count]] < 2 || scrub_double_reports[doubles[count]] != 1) begin
        fail($sformatf(
             "double-bit fault at address %0d reported %0d times in %0d visits",
             doubles[count],
             scrub_double_reports[doubles[count]],
             scrub_visits[doubles[count]]
             ));
      end
    end
    if (scrub_reports - reports_before != singles.size() + doubles.size()) begin
      fail($sformatf("%0d scrub reports", scrub_reports - reports_before));
    end
    $display("MEASURE scrub hold: %0d single-bit and %0d double-bit faults in %0d stored flits",
             singles.size(), doubles.size(), stored.size());

    // the link opens with the scrub still running, reads of corrected flits see no error
    cfg.scrub_interval = LIMIT_W'(1);
    read_percent = 100;
    pop_percent = 100;
    repeat (BUF_FLITS + 4 * MAX_PKT_LEN) step();
    cfg.scrub_interval = '0;
  endtask

  // A corrected word is not written back when its flit is read while the scrub checks it or
  // waits to write it, or when the drain frees it.
  task automatic run_scrub_drop();
    int flit;
    int writes_before;
    int triggers_before;
    set_phase(PHASE_SCRIPT);
    fixed_flow = 1;
    fixed_length = 1;
    writes_before = scrub_writes;
    triggers_before = scrub_triggers;
    cfg.scrub_interval = LIMIT_W'(1);

    for (int state = 1; state <= 2; state++) begin
      write_budget = 1;
      write_all();
      repeat (3) step();
      flit = flit_data.size() - 1;
      flit_single_error[flit] = 1'b1;
      flip(flit_addr[flit], pick(0, RAM_W - 1));
      scrub_trigger_addr  = flit_addr[flit];
      scrub_trigger_state = state;
      for (int guard = 0; guard < 4 * BUF_FLITS && !flit_read[flit]; guard++) step();
      repeat (4) step();
    end

    // a poisoned head ends its packet, the drain frees the next flit while the scrub checks it
    fixed_length = 2;
    force_poison_position = 0;
    write_budget = 2;
    write_all();
    force_poison_position = -1;
    repeat (3) step();
    flit = flit_data.size() - 1;
    if (flit_addr[flit][ADDR_W-1-:BANK_W] == flit_addr[flit-1][ADDR_W-1-:BANK_W]) begin
      fail("poisoned head and its next flit in one bank");
    end
    flit_single_error[flit] = 1'b1;
    flip(flit_addr[flit], pick(0, RAM_W - 1));
    scrub_trigger_addr  = flit_addr[flit];
    scrub_trigger_state = 0;
    for (int guard = 0; guard < 4 * BUF_FLITS && addr_flit[flit_addr[flit]] == flit; guard++)
      step();
    repeat (4) step();
    cfg.scrub_interval = '0;

    if (scrub_triggers - triggers_before != 3 || scrub_writes != writes_before) begin
      fail($sformatf(
           "%0d of 3 directed reads, %0d write-backs",
           scrub_triggers - triggers_before,
           scrub_writes - writes_before
           ));
    end
  endtask

  // One double-bit fault in a stored flit behind a held link is visited at every pass, and with
  // only free entries around it a pass takes exactly BUF_FLITS x SCRUB_INTERVAL cycles.
  task automatic run_scrub_rate();
    localparam int Interval = 5;
    localparam int Reports = 3;
    int flit;
    int index;
    set_phase(PHASE_SCRIPT);
    fixed_flow   = 2 % NUM_FLOWS;
    fixed_length = 1;
    pop_percent  = 0;
    write_budget = 1;
    write_all();
    repeat (8) step();
    if (int'(fbuf_free_count) != BUF_FLITS - 1) begin
      fail($sformatf("scrub rate needs one stored flit, %0d entries free", fbuf_free_count));
    end

    flit = flit_data.size() - 1;
    flit_double_error[flit] = 1'b1;
    index = pick(0, NUM_WORDS - 1);
    flip(flit_addr[flit], ram_bit(index, 3));
    flip(flit_addr[flit], ram_bit(index, WORD_W + 2));
    scrub_rate_addr = int'(flit_addr[flit]);
    scrub_rate_cycles.delete();
    cfg.scrub_interval = LIMIT_W'(Interval);
    for (int guard = 0; scrub_rate_cycles.size() < Reports; guard++) begin
      if (guard == (Reports + 1) * BUF_FLITS * Interval) begin
        fail($sformatf(
             "%0d of %0d scrub visits of address %0d",
             scrub_rate_cycles.size(),
             Reports,
             scrub_rate_addr
             ));
        break;
      end
      step();
    end
    cfg.scrub_interval = '0;
    scrub_rate_addr = -1;

    for (int count = 1; count < scrub_rate_cycles.size(); count++) begin
      if (scrub_rate_cycles[count] - scrub_rate_cycles[count-1] != BUF_FLITS * Interval) begin
        fail($sformatf(
             "scrub pass of %0d cycles at interval %0d, expected %0d",
             scrub_rate_cycles[count] - scrub_rate_cycles[count-1],
             Interval,
             BUF_FLITS * Interval
             ));
      end
    end
    $display("MEASURE scrub pass %0d cycles at interval %0d",
             scrub_rate_cycles.size() > 1 ? scrub_rate_cycles[1] - scrub_rate_cycles[0] : 0,
             Interval);

    read_percent = 100;
    pop_percent  = 100;
    repeat (4 * MAX_PKT_LEN) step();
  endtask

  // A double-bit fault left in a stored flit over three passes gives one report. Once the flit is
  // read and its address is written again, a fault in the new flit is reported again.
  task automatic run_scrub_once();
    localparam int Interval = 2;
    localparam int Passes = 3;
    int flit;
    int index;
    int reports_before;
    int visits;
    addr_t addr;
    set_phase(PHASE_SCRIPT);
    fixed_flow   = 1 % NUM_FLOWS;
    fixed_length = 1;
    pop_percent  = 0;
    write_budget = 1;
    write_all();
    repeat (8) step();

    flit = flit_data.size() - 1;
    addr = flit_addr[flit];
    flit_double_error[flit] = 1'b1;
    index = pick(0, NUM_WORDS - 1);
    flip(addr, ram_bit(index, 5));
    flip(addr, ram_bit(index, WORD_W + 1));
    scrub_visits[addr] = 0;
    scrub_double_reports[addr] = 0;
    reports_before = scrub_reports;
    cfg.scrub_interval = LIMIT_W'(Interval);
    for (int guard = 0; scrub_visits[addr] < Passes; guard++) begin
      if (guard == (Passes + 1) * BUF_FLITS * Interval) begin
        fail($sformatf("%0d of %0d scrub visits of address %0d", scrub_visits[addr], Passes, addr));
        break;
      end
      step();
    end
    cfg.scrub_interval = '0;
    repeat (6) step();
    if (scrub_double_reports[addr] != 1 || scrub_reports - reports_before != 1) begin
      fail($sformatf(
           "double-bit fault at address %0d: %0d reports in %0d passes, %0d reports in all",
           addr,
           scrub_double_reports[addr],
           scrub_visits[addr],
           scrub_reports - reports_before
           ));
    end
    $display("MEASURE scrub reports of one double-bit fault in %0d passes: %0d",
             scrub_visits[addr], scrub_double_reports[addr]);

    // read the flit, then write flits with the link held until one lands at the address
    read_percent = 100;
    pop_percent  = 100;
    for (int guard = 0; guard < 4 * MAX_PKT_LEN && !flit_read[flit]; guard++) step();
    repeat (6) step();
    read_percent = 0;
    pop_percent  = 0;
    for (int count = 0; count < BUF_FLITS - MAX_PKT_LEN && addr_flit[addr] < 0; count++) begin
      write_budget = 1;
      write_all();
    end
    repeat (2) step();
    if (addr_flit[addr] < 0) begin
      fail($sformatf("no flit written at address %0d again", addr));
    end else begin
      flit = addr_flit[addr];
      flit_double_error[flit] = 1'b1;
      flip(addr, ram_bit(index, 7));
      flip(addr, ram_bit(index, WORD_W + 3));
      visits = scrub_visits[addr];
      cfg.scrub_interval = LIMIT_W'(Interval);
      for (int guard = 0; scrub_visits[addr] < visits + 2; guard++) begin
        if (guard == 3 * BUF_FLITS * Interval) begin
          fail($sformatf("no scrub visits of address %0d after the rewrite", addr));
          break;
        end
        step();
      end
      cfg.scrub_interval = '0;
      repeat (6) step();
      if (scrub_double_reports[addr] != 2) begin
        fail($sformatf(
             "rewritten address %0d: %0d double-bit reports, expected 2",
             addr,
             scrub_double_reports[addr]
             ));
      end
    end
    read_percent = 100;
    pop_percent  = 100;
    repeat (BUF_FLITS + 4 * MAX_PKT_LEN) step();
  endtask

  // Flow 0 holds two packets and both are popped. A third is appended alone, and a fourth is
  // appended in the cycle of the pop of the third, which must leave the fourth at the head. The
  // pop that emptied the queue left no pending head update but its flow in the pending register.
  task automatic run_queue_refill();
    set_phase(PHASE_SCRIPT);
    read_percent = 100;
    fixed_flow   = 0;
    fixed_length = 1;
    pop_percent  = 0;
    write_budget = 2;
    write_all();
    repeat (2) step();
    pop_percent = 100;
    pop_only = 0;
    repeat (6) step();
    pop_percent  = 0;
    write_budget = 2;
    step();
    step();
    pop_percent = 100;
    repeat (8) step();
    pop_only = -1;
  endtask

  // The stall stomp comes in the cycle in which the intake writes the stomp flit that closes the
  // packet after a missing tail. The added flit ends the packet and the stomp flit is drained.
  task automatic run_stall_on_tail();
    set_phase(PHASE_SCRIPT);
    read_percent = 100;
    fixed_flow   = 2;
    fixed_length = 3;
    write_budget = 2;
    repeat (8) step();
    if (!fbuf_guard_starved) begin
      fail("packet not starved before the stomp flit");
    end
    force_stomp_next = 1'b1;
    write_budget = 1;
    stall_pulse = 1'b1;
    step();
    stall_pulse  = 1'b0;
    write_budget = 0;
    repeat (8) step();
  endtask

  // A double-bit end comes in the cycle in which the intake links the next flit of the packet,
  // once a body flit and once the tail.
  task automatic run_ecc_end_on_link();
    set_phase(PHASE_SCRIPT);
    read_percent = 100;
    fixed_flow   = 3;
    for (int length = MAX_PKT_LEN; length >= 3; length = (length == 3) ? 0 : 3) begin
      fixed_length = length;
      force_double_position = 1;
      write_budget = 2;
      repeat (8) step();
      force_double_position = -1;
      write_on_ecc_end = 1'b1;
      write_budget = 1;
      repeat (6) step();
      write_on_ecc_end = 1'b0;
      write_budget = 0;
      repeat (MAX_PKT_LEN + 8) step();
    end
  endtask

  // A stored flit with a single-bit error in one word and a double-bit error in another, once
  // with the single-bit error in a check bit
  task automatic run_ecc_pair();
    int flits[$];
    int flit;
    int corrected_word;
    int broken_word;
    int pairs_before;
    set_phase(PHASE_SCRIPT);
    fixed_flow = NUM_FLOWS - 1;
    fixed_length = 1;
    pop_percent = 0;
    pairs_before = pairs_seen;
    for (int round = 0; round < 3; round++) begin
      write_budget = 1;
      write_all();
      repeat (4) step();
      flit = flit_data.size() - 1;
      flits.push_back(flit);
      corrected_word = pick(0, NUM_WORDS - 1);
      broken_word = (corrected_word + pick(1, NUM_WORDS - 1)) % NUM_WORDS;
      flit_single_error[flit] = 1'b1;
      flit_double_error[flit] = 1'b1;
      flip(flit_addr[flit], ram_bit(corrected_word, round == 2 ? WORD_W + pick(0, ECC_W - 1)
                                                                : pick(0, WORD_W - 1)));
      flip(flit_addr[flit], ram_bit(broken_word, 3));
      flip(flit_addr[flit], ram_bit(broken_word, WORD_W + 2));
    end
    read_percent = 100;
    pop_percent = 100;
    repeat (MAX_PKT_LEN + 12) step();
    foreach (flits[index]) begin
      if (!flit_read[flits[index]]) begin
        fail($sformatf("flit %0d with two faulty words not read", flits[index]));
      end
    end
    if (pairs_seen - pairs_before != flits.size()) begin
      fail($sformatf("%0d of %0d flits with two faulty words checked", pairs_seen - pairs_before,
                     flits.size()));
    end
  endtask

  task automatic check_codec(logic [CODE_W-1:0] error, bit expect_corrected,
                             bit expect_uncorrectable);
    codec_received = {codec_check, codec_data} ^ error;
    #1;
    if (codec_corrected !== expect_corrected || codec_uncorrectable !== expect_uncorrectable ||
        (!expect_uncorrectable && codec_corrected_data !== codec_data)) begin
      fail($sformatf(
           "codec: data %h error %h gives corrected %0b uncorrectable %0b",
           codec_data,
           error,
           codec_corrected,
           codec_uncorrectable
           ));
    end
  endtask

  // every single and double error pattern over a few data words
  task automatic run_codec();
    for (int word = 0; word < 12; word++) begin
      codec_data = (word == 0) ? '0 : (word == 1) ? '1 : {$urandom, $urandom};
      #1;
      check_codec('0, 1'b0, 1'b0);
      for (int first = 0; first < CODE_W; first++) begin
        check_codec(CODE_W'(1) << first, 1'b1, 1'b0);
        for (int second = first + 1; second < CODE_W; second++) begin
          check_codec((CODE_W'(1) << first) | (CODE_W'(1) << second), 1'b0, 1'b1);
        end
      end
    end
  endtask

  task automatic run_phase(phase_e next_phase, int length);
    set_phase(next_phase);
    repeat (length) step();
  endtask

  initial begin
    string test;
    int seed;
    int drain_cycles;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "fbuf_random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cfg = '0;
    rst_n = 1'b0;
    ing_fbuf_write_valid_s1 = 1'b0;
    ing_fbuf_write_s1 = '0;
    sched_fbuf_append_valid_s2 = 1'b0;
    sched_fbuf_append_s2 = '0;
    sched_fbuf_pop_valid_s2 = 1'b0;
    sched_fbuf_pop_flow_s2 = '0;
    egr_fbuf_read_ok = 1'b0;
    open_valid = 1'b0;
    arrival_valid = 1'b0;
    inject_flit = -1;
    inject_double = 1'b0;
    held_flit = -1;
    write_flit_now = -1;
    ecc_flit = -1;
    ecc_end_due = 1'b0;
    stall_pulse = 1'b0;
    stall_owed = 1'b0;
    abort_now = 1'b0;
    drain_end_due = 1'b0;
    guard_fbuf_stall_stomp = 1'b0;
    burst_on = 1'b1;
    scrub_trigger_state = -1;
    scrub_rate_addr = -1;
    force_stomp_next = 1'b0;
    write_on_ecc_end = 1'b0;
    foreach (addr_flit[addr]) begin
      addr_flit[addr] = -1;
      scrub_reported_flit[addr] = -1;
    end
    errors = 0;
    cycles = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "fbuf_lone": begin
        run_phase(PHASE_LONE, 2000);
        run_phase(PHASE_LONE_GAPS, 2000);
      end
      "fbuf_secded": begin
        run_codec();
      end
      "fbuf_corner": begin
        run_own_successor();
      end
      "fbuf_bank": begin
        run_bank_concentration();
      end
      "fbuf_stomp": begin
        run_stomp();
        run_stall();
      end
      "fbuf_scrub": begin
        run_scrub_hold();
        run_scrub_drop();
        run_scrub_rate();
        run_scrub_once();
      end
      "fbuf_ecc_pair": begin
        run_ecc_pair();
      end
      "fbuf_review": begin
        run_queue_refill();
        run_stall_on_tail();
        run_ecc_end_on_link();
      end
      default: begin
        run_bank_concentration();
        run_own_successor();
        run_phase(PHASE_LONE, 1000);
        run_phase(PHASE_LONE_GAPS, 1000);
        run_phase(PHASE_FEW, 4000);
        // the scrub runs at its fastest under traffic, next to the read path's own reports
        cfg.scrub_interval = LIMIT_W'(1);
        run_phase(PHASE_MANY, 4000);
        run_phase(PHASE_SLOW, 4000);
        run_phase(PHASE_BURST, 4000);
        run_phase(PHASE_FULL, 3000);
        run_phase(PHASE_LONE, 1000);
      end
    endcase

    cfg.scrub_interval = '0;
    set_phase(PHASE_DRAIN);
    drain_cycles = 0;
    while (!all_done() && drain_cycles < 20 * BUF_FLITS + 1000) begin
      step();
      drain_cycles++;
    end
    repeat (4) step();

    if (!all_done()) begin
      fail($sformatf(
           "not drained: %0d reads and %0d flits outstanding", read_order.size(), link_order.size()
           ));
    end
    if (int'(fbuf_free_count) != BUF_FLITS) begin
      fail($sformatf("free count %0d after the drain", fbuf_free_count));
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (flow_stored[flow] != flow_released[flow]) begin
        fail($sformatf(
             "flow %0d stored %0d flits and released %0d",
             flow,
             flow_stored[flow],
             flow_released[flow]
             ));
      end
    end
    // errors in flits that were drained are never seen
    single_injected = 0;
    double_injected = 0;
    foreach (flit_read[flit]) begin
      single_injected += int'(flit_read[flit] && flit_single_error[flit]);
      double_injected += int'(flit_read[flit] && flit_double_error[flit]);
    end
    if (single_seen != single_injected || double_seen != double_injected) begin
      fail($sformatf(
           "ECC errors seen %0d/%0d of %0d/%0d injected",
           single_seen,
           double_seen,
           single_injected,
           double_injected
           ));
    end
    if (lone_cycles > 0 && lone_sent * 100 < lone_cycles * 90) begin
      fail($sformatf("lone flow sent %0d flits in %0d cycles", lone_sent, lone_cycles));
    end
    if (test != "fbuf_corner" && test != "fbuf_secded" && test != "fbuf_bank" &&
        test != "fbuf_stomp" && test != "fbuf_scrub" && test != "fbuf_review" &&
        test != "fbuf_ecc_pair" &&
        (pop_empty_appended == 0 || pop_one_appended == 0 ||
                                  cut_through == 0 || next_cycle_reads == 0)) begin
      fail("same-cycle append and pop or cut-through not exercised");
    end
    if (test == "fbuf_random" && (stalled_writes == 0 || single_seen == 0 || double_seen == 0 ||
                                marked_seen == 0)) begin
      fail("stalled writes, ECC errors or marked flits not exercised");
    end
    if (test == "fbuf_random" && (poison_ends == 0 || ecc_ends_at_error + ecc_ends_after == 0 ||
                                drained == 0)) begin
      fail("early ends or drains not exercised");
    end
    if (test == "fbuf_stomp" && (ecc_ends_at_error == 0 || ecc_ends_after == 0 ||
                               stall_ends != 2 || longest_drain < MAX_PKT_LEN - 2)) begin
      fail("directed early ends incomplete");
    end

    $display("MEASURE flits %0d written %0d sent in %0d cycles", written, sent, cycles);
    $display("MEASURE lone flow %0d flits in %0d cycles", lone_sent, lone_cycles);
    $display("MEASURE cut-through %0d, pop of appended %0d/%0d", cut_through, pop_empty_appended,
             pop_one_appended);
    $display("MEASURE stalled writes %0d, read cycles lost %0d", stalled_writes, lost_reads);
    $display(
        "MEASURE reads in the cycle after the write %0d, flits at the address of their predecessor %0d",
        next_cycle_reads, own_successor);
    $display("MEASURE ECC corrected %0d uncorrectable %0d, marked %0d", single_seen, double_seen,
             marked_seen);
    $display(
        "MEASURE early ends: %0d poison, %0d double-bit at the flit, %0d after it, %0d stall, %0d aborts",
        poison_ends, ecc_ends_at_error, ecc_ends_after, stall_ends, aborts);
    $display("MEASURE drained %0d flits, longest drain %0d", drained, longest_drain);
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $display("TEST %s FAILED with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
