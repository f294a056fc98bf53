module tb_ingress;
  import ro_pkg::*;

  localparam int CAP = 4;
  localparam int SHORT_LIMIT = 4;
  localparam int END_WINDOW = 2;
  localparam int REPORT_PORTS = NUM_ING_REPORTS;
  localparam err_type_e PORT_TYPE[REPORT_PORTS] = '{
      ERR_PARITY, ERR_MISSING_TAIL, ERR_OVERLENGTH, ERR_XOFF_DISCARD, ERR_HEADLESS
  };
  localparam tm_events_t INGRESS_EVENTS = '{
      flit_in: 1'b1,
      pkt_in: 1'b1,
      discard_xoff: 1'b1,
      discard_headless: 1'b1,
      discard_nospace: 1'b1,
      parity_error: 1'b1,
      overlength: 1'b1,
      missing_tail: 1'b1,
      default: 1'b0
  };

  typedef struct packed {
    flow_t flow;
    len_t len;
  } stored_packet_t;

  logic clk;
  // the monitor samples reset on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  csr_cfg_t cfg;
  logic xbar_valid;
  xbar_flit_t xbar_flit;
  logic xbar_ready;
  logic [NUM_FLOWS-1:0] xbar_xoff;
  logic ing_fbuf_write_valid_s1;
  buf_write_t ing_fbuf_write_s1;
  addr_t fbuf_ing_write_addr_s1;
  logic fbuf_ing_write_stall_s1;
  count_t fbuf_free_count;
  logic ing_sched_lookup_valid_s1;
  flow_t ing_sched_lookup_flow_s1;
  logic ing_sched_arrival_valid_s2;
  arrival_t ing_sched_arrival_s2;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  logic fbuf_ing_abort_valid;
  flow_t fbuf_ing_abort_flow;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  count_t ing_guard_open_count;
  logic [REPORT_PORTS-1:0] ing_guard_err_valid;
  err_report_t [REPORT_PORTS-1:0] ing_guard_err;
  tm_events_t ing_events;
  logic csr_ing_cap_write_valid;
  flow_t csr_ing_cap_write_flow;
  count_t csr_ing_cap_write_value;
  flow_t csr_ing_cap_read_flow;
  count_t ing_csr_cap_read_value;

  // stub buffer
  addr_t write_addr_q;
  count_t free_q;
  count_t free_release;
  int stall_percent;
  logic stall_now;

  // scoreboard
  buf_write_t expected_writes[$];
  stored_packet_t stored_packets[$];
  err_report_t reports[$];
  int errors;
  int write_total;
  int packet_flits;
  logic head_written_q;
  addr_t head_addr_q;
  flow_t head_flow_q;
  logic head_single_q;
  int count_flit_in;
  int count_pkt_in;
  int count_parity;
  int count_headless;
  int count_xoff;
  int count_nospace;
  int count_overlength;
  int count_missing_tail;
  int stall_cycles;

  always #5 clk = ~clk;

  // a hung handshake ends the run here rather than at the wall-clock limit
  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: no end of test after 200000 cycles");
  end

  ro_ingress u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .xbar_valid                (xbar_valid),
      .xbar_flit                 (xbar_flit),
      .xbar_ready                (xbar_ready),
      .xbar_xoff                 (xbar_xoff),
      .ing_fbuf_write_valid_s1   (ing_fbuf_write_valid_s1),
      .ing_fbuf_write_s1         (ing_fbuf_write_s1),
      .fbuf_ing_write_addr_s1    (fbuf_ing_write_addr_s1),
      .fbuf_ing_write_stall_s1   (fbuf_ing_write_stall_s1),
      .fbuf_free_count           (fbuf_free_count),
      .ing_sched_lookup_valid_s1 (ing_sched_lookup_valid_s1),
      .ing_sched_lookup_flow_s1  (ing_sched_lookup_flow_s1),
      .ing_sched_arrival_valid_s2(ing_sched_arrival_valid_s2),
      .ing_sched_arrival_s2      (ing_sched_arrival_s2),
      .fbuf_pkt_end_valid_s3     (fbuf_pkt_end_valid_s3),
      .fbuf_pkt_end_s3           (fbuf_pkt_end_s3),
      .fbuf_ing_abort_valid      (fbuf_ing_abort_valid),
      .fbuf_ing_abort_flow       (fbuf_ing_abort_flow),
      .fbuf_drain_end_valid      (fbuf_drain_end_valid),
      .fbuf_drain_end            (fbuf_drain_end),
      .ing_guard_pkt_in_valid_s1 (ing_guard_pkt_in_valid_s1),
      .ing_guard_pkt_in_s1       (ing_guard_pkt_in_s1),
      .ing_guard_open_count      (ing_guard_open_count),
      .ing_guard_err_valid       (ing_guard_err_valid),
      .ing_guard_err             (ing_guard_err),
      .ing_events                (ing_events),
      .csr_ing_cap_write_valid   (csr_ing_cap_write_valid),
      .csr_ing_cap_write_flow    (csr_ing_cap_write_flow),
      .csr_ing_cap_write_value   (csr_ing_cap_write_value),
      .csr_ing_cap_read_flow     (csr_ing_cap_read_flow),
      .ing_csr_cap_read_value    (ing_csr_cap_read_value)
  );

  // stub buffer: address counter and registered free count
  assign fbuf_ing_write_addr_s1 = write_addr_q;
  assign fbuf_ing_write_stall_s1 = stall_now;
  assign fbuf_free_count = free_q;

  always @(negedge clk) begin
    stall_now <= int'($urandom % 100) < stall_percent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      free_q <= count_t'(BUF_FLITS);
    end else begin
      if (ing_fbuf_write_valid_s1) begin
        write_addr_q <= write_addr_q + addr_t'(1);
      end
      free_q <= free_q - count_t'(ing_fbuf_write_valid_s1) + free_release;
    end
  end

  // monitor
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (ing_fbuf_write_valid_s1) begin
        write_total++;
        if (expected_writes.size() == 0) begin
          $error("unexpected write flow %0d head %0d tail %0d stomp %0d", ing_fbuf_write_s1.flow,
                 ing_fbuf_write_s1.head, ing_fbuf_write_s1.tail, ing_fbuf_write_s1.stomp);
          errors++;
        end else begin
          if (ing_fbuf_write_s1 !== expected_writes[0]) begin
            $error(
                "write %0d: flow %0d head %0d tail %0d poison %0d stomp %0d, expected flow %0d head %0d tail %0d poison %0d stomp %0d",
                write_total, ing_fbuf_write_s1.flow, ing_fbuf_write_s1.head,
                ing_fbuf_write_s1.tail, ing_fbuf_write_s1.poison, ing_fbuf_write_s1.stomp,
                expected_writes[0].flow, expected_writes[0].head, expected_writes[0].tail,
                expected_writes[0].poison, expected_writes[0].stomp);
            errors++;
          end
          void'(expected_writes.pop_front());
        end
        packet_flits = ing_fbuf_write_s1.head ? 1 : packet_flits + 1;
        if (ing_guard_pkt_in_valid_s1 !== (ing_fbuf_write_s1.tail || fbuf_ing_abort_valid)) begin
          $error("pkt_in %0d with tail %0d", ing_guard_pkt_in_valid_s1, ing_fbuf_write_s1.tail);
          errors++;
        end
        if (ing_fbuf_write_s1.tail || fbuf_ing_abort_valid) begin
          if (int'(ing_guard_pkt_in_s1.len) != packet_flits ||
              ing_guard_pkt_in_s1.flow != ing_fbuf_write_s1.flow) begin
            $error("pkt_in flow %0d len %0d, expected flow %0d len %0d", ing_guard_pkt_in_s1.flow,
                   ing_guard_pkt_in_s1.len, ing_fbuf_write_s1.flow, packet_flits);
            errors++;
          end
          stored_packets.push_back('{flow : ing_fbuf_write_s1.flow, len: ing_guard_pkt_in_s1.len});
        end
        if (ing_sched_lookup_valid_s1 !== ing_fbuf_write_s1.head ||
            ing_sched_lookup_flow_s1 !== ing_fbuf_write_s1.flow && ing_fbuf_write_s1.head) begin
          $error("lookup %0d flow %0d on a write with head %0d", ing_sched_lookup_valid_s1,
                 ing_sched_lookup_flow_s1, ing_fbuf_write_s1.head);
          errors++;
        end
      end else if (fbuf_ing_abort_valid) begin
        if (!ing_guard_pkt_in_valid_s1 || int'(ing_guard_pkt_in_s1.len) != packet_flits ||
            ing_guard_pkt_in_s1.flow != fbuf_ing_abort_flow) begin
          $error("abort reported as pkt_in %0d flow %0d len %0d, expected flow %0d len %0d",
                 ing_guard_pkt_in_valid_s1, ing_guard_pkt_in_s1.flow, ing_guard_pkt_in_s1.len,
                 fbuf_ing_abort_flow, packet_flits);
          errors++;
        end
        stored_packets.push_back('{flow : fbuf_ing_abort_flow, len: ing_guard_pkt_in_s1.len});
      end else if (ing_sched_lookup_valid_s1 || ing_guard_pkt_in_valid_s1) begin
        $error("lookup or pkt_in without a write");
        errors++;
      end
      if (ing_sched_arrival_valid_s2 !== head_written_q) begin
        $error("arrival %0d, head written %0d", ing_sched_arrival_valid_s2, head_written_q);
        errors++;
      end else if (head_written_q && (ing_sched_arrival_s2.flow !== head_flow_q ||
                                      ing_sched_arrival_s2.head_addr !== head_addr_q ||
                                      ing_sched_arrival_s2.single !== head_single_q)) begin
        $error("arrival flow %0d addr %0d single %0d", ing_sched_arrival_s2.flow,
               ing_sched_arrival_s2.head_addr, ing_sched_arrival_s2.single);
        errors++;
      end
      head_written_q <= ing_fbuf_write_valid_s1 && ing_fbuf_write_s1.head;
      head_addr_q <= fbuf_ing_write_addr_s1;
      head_flow_q <= ing_fbuf_write_s1.flow;
      head_single_q <= ing_fbuf_write_s1.tail;
      stall_cycles += int'(xbar_valid && !xbar_ready);
      if ((ing_events & ~INGRESS_EVENTS) != '0) begin
        $error("event outside the ingress fields");
        errors++;
      end
      collect_reports();
      count_flit_in += int'(ing_events.flit_in);
      count_pkt_in += int'(ing_events.pkt_in);
      count_parity += int'(ing_events.parity_error);
      count_headless += int'(ing_events.discard_headless);
      count_xoff += int'(ing_events.discard_xoff);
      count_nospace += int'(ing_events.discard_nospace);
      count_overlength += int'(ing_events.overlength);
      count_missing_tail += int'(ing_events.missing_tail);
    end
  end

  // a report must sit on the port of its type
  task automatic collect_reports();
    for (int port = 0; port < REPORT_PORTS; port++) begin
      if (ing_guard_err_valid[port]) begin
        if (ing_guard_err[port].err_type != PORT_TYPE[port]) begin
          $error("report %s on port %0d", ing_guard_err[port].err_type.name(), port);
          errors++;
        end
        reports.push_back(ing_guard_err[port]);
      end
    end
  endtask

  function automatic flow_t flow_of(input int number);
    return flow_t'(number % NUM_FLOWS);
  endfunction

  function automatic xbar_flit_t make_flit(input flow_t flow, input logic head, input logic tail);
    xbar_flit_t flit;
    for (int i = 0; i < DATA_W / 32; i++) flit.data[32*i+:32] = $urandom;
    for (int word = 0; word < NUM_WORDS; word++) begin
      flit.parity[word] = ^flit.data[word*WORD_W+:WORD_W];
    end
    flit.head = head;
    flit.tail = tail;
    flit.flow = flow;
    return flit;
  endfunction

  // the flow field of a body flit is not valid and is replaced by the packet's flow
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic buf_write_t stored(input xbar_flit_t flit, input flow_t flow,
                                        input logic cut = 1'b0);
    buf_write_t write;
    logic poison;
    poison = 1'b0;
    for (int word = 0; word < NUM_WORDS; word++) begin
      poison |= flit.parity[word] != ^flit.data[word*WORD_W+:WORD_W];
    end
    write.data   = flit.data;
    write.flow   = flow;
    write.head   = flit.head;
    write.tail   = flit.tail || cut;
    write.poison = poison;
    write.stomp  = cut;
    return write;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic buf_write_t stomp_flit(input flow_t flow);
    buf_write_t write;
    write = '0;
    write.flow = flow;
    write.tail = 1'b1;
    write.stomp = 1'b1;
    return write;
  endfunction

  // crossbar driver, inputs change at the falling edge
  task automatic send(input xbar_flit_t flit);
    @(negedge clk);
    xbar_valid = 1'b1;
    xbar_flit  = flit;
    while (!xbar_ready) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic idle(input int cycles);
    @(negedge clk);
    xbar_valid = 1'b0;
    xbar_flit  = '0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send_packet(input flow_t flow, input int len, input logic store = 1'b1);
    xbar_flit_t flit;
    for (int i = 0; i < len; i++) begin
      flit = make_flit(flow, i == 0, i == len - 1);
      if (i != 0) flit.flow = flow_t'($urandom);
      if (store) expected_writes.push_back(stored(flit, flow));
      send(flit);
    end
  endtask

  // read the oldest stored packet out of the stub buffer
  task automatic release_packet();
    stored_packet_t packet;
    packet = stored_packets.pop_front();
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : packet.flow, len: packet.len, default: 1'b0};
    free_release = count_t'(packet.len);
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
  endtask

  task automatic release_all();
    while (stored_packets.size() != 0) release_packet();
  endtask

  // fill the buffer with stored packets until exactly target entries are free
  task automatic fill_free(input int target, input flow_t flow);
    int len;
    while (int'(fbuf_free_count) > target) begin
      len = int'(fbuf_free_count) - target;
      if (len > MAX_PKT_LEN) len = MAX_PKT_LEN;
      send_packet(flow, len);
      idle(3);
    end
  endtask

  task automatic drain();
    idle(6);
    if (expected_writes.size() != 0) begin
      $error("%0d expected writes missing", expected_writes.size());
      errors++;
      expected_writes.delete();
    end
  endtask

  task automatic check_count(input string name, input int actual, input int expected);
    if (actual != expected) begin
      $error("%s: %0d, expected %0d", name, actual, expected);
      errors++;
    end
  endtask

  task automatic check_reports(input err_type_e err_type, input flow_t flow, input int info = 0);
    if (reports.size() != 1 || reports[0].err_type != err_type ||
        reports[0].flow != flow || int'(reports[0].info) != info) begin
      $error("expected one report %s flow %0d info %0d, got %0d", err_type.name(), flow, info,
             reports.size());
      foreach (reports[i]) begin
        $display("  report %s flow %0d info %0h", reports[i].err_type.name(), reports[i].flow,
                 reports[i].info);
      end
      errors++;
    end
    reports.delete();
  endtask

  task automatic check_no_reports();
    if (reports.size() != 0) begin
      $error("unexpected report %s", reports[0].err_type.name());
      errors++;
    end
    reports.delete();
  endtask

  // returns at the falling edge of the first cycle with xoff high
  task automatic wait_xoff(input flow_t flow);
    int cycles;
    cycles = 0;
    while (!xbar_xoff[flow]) begin
      @(negedge clk);
      cycles++;
      if (cycles > 20) begin
        $error("xoff of flow %0d never rose", flow);
        errors++;
        break;
      end
    end
  endtask

  // An end, an abort or a drain end changes the count within the window that the interface gives
  // an end (the tail leaves 3 cycles after its read), so these wait at most that long.
  task automatic check_xoff_within(input string name, input flow_t flow, input int expected);
    int cycles;
    cycles = 0;
    while (int'(xbar_xoff[flow]) != expected && cycles < END_WINDOW) begin
      @(negedge clk);
      cycles++;
    end
    check_count(name, int'(xbar_xoff[flow]), expected);
  endtask

  task automatic check_flow_count_within(input string name, input flow_t flow, input int expected);
    int cycles;
    cycles = 0;
    while (int'(u_dut.flow_hold[flow].count) != expected && cycles < END_WINDOW) begin
      @(negedge clk);
      cycles++;
    end
    check_count(name, int'(u_dut.flow_hold[flow].count), expected);
  endtask

  // one cap write as the registers give it, valid for one cycle from a falling edge
  task automatic write_cap(input flow_t flow, input int value);
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b1;
    csr_ing_cap_write_flow  = flow;
    csr_ing_cap_write_value = count_t'(value);
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b0;
  endtask

  // every flow, at the register pace of one write in three cycles
  task automatic set_caps(input int value);
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      write_cap(flow_t'(flow), value);
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic check_cap_read(input flow_t flow, input int expected);
    @(negedge clk);
    csr_ing_cap_read_flow = flow;
    #1;
    check_count($sformatf("cap read of flow %0d", flow), int'(ing_csr_cap_read_value), expected);
  endtask

  // normal traffic at one flit a cycle
  task automatic test_basic();
    int stalls;
    stalls = stall_cycles;
    send_packet(flow_of(1), 1);
    send_packet(flow_of(2), 3);
    send_packet(flow_of(3), 1);
    send_packet(flow_of(1), MAX_PKT_LEN > 8 ? 8 : MAX_PKT_LEN);
    send_packet(flow_of(2), 2);
    drain();
    check_count("stalls in back-to-back packets", stall_cycles - stalls, 0);
    check_count("ready after traffic", int'(xbar_ready), 1);
    check_count("open count", int'(ing_guard_open_count), 0);
    check_no_reports();
    release_all();
  endtask

  task automatic test_parity();
    xbar_flit_t flit;
    int baseline;
    baseline = count_parity;
    flit = make_flit(flow_of(5), 1'b1, 1'b0);
    expected_writes.push_back(stored(flit, flow_of(5)));
    send(flit);
    flit = make_flit(flow_of(5), 1'b0, 1'b1);
    flit.data[2*WORD_W+7] = ~flit.data[2*WORD_W+7];
    expected_writes.push_back(stored(flit, flow_of(5)));
    send(flit);
    drain();
    check_count("parity errors", count_parity - baseline, 1);
    check_reports(ERR_PARITY, flow_of(5), 4);
    release_all();
  endtask

  // one report for a run of head-less flits
  task automatic test_headless();
    int baseline;
    baseline = count_headless;
    send(make_flit(flow_of(6), 1'b0, 1'b0));
    send(make_flit(flow_of(6), 1'b0, 1'b1));
    idle(2);
    send(make_flit(flow_of(6), 1'b0, 1'b0));
    send_packet(flow_of(7), 2);
    drain();
    check_count("headless discards", count_headless - baseline, 3);
    check_reports(ERR_HEADLESS, flow_of(6));
    release_all();
  endtask

  // the open packet ends with a stomp flit, the new head waits one cycle
  task automatic test_missing_tail();
    xbar_flit_t flit;
    int baseline;
    int low_cycles;
    baseline = count_missing_tail;
    low_cycles = 0;
    flit = make_flit(flow_of(8), 1'b1, 1'b0);
    expected_writes.push_back(stored(flit, flow_of(8)));
    send(flit);
    flit = make_flit(flow_of(8), 1'b0, 1'b0);
    expected_writes.push_back(stored(flit, flow_of(8)));
    send(flit);
    expected_writes.push_back(stomp_flit(flow_of(8)));
    fork
      begin
        send_packet(flow_of(9), 3);
        idle(0);
      end
      begin
        repeat (5) begin
          @(negedge clk);
          low_cycles += int'(!xbar_ready);
        end
      end
    join
    drain();
    check_count("missing tails", count_missing_tail - baseline, 1);
    check_count("ready low cycles", low_cycles, 1);
    check_reports(ERR_MISSING_TAIL, flow_of(8));
    release_all();
  endtask

  task automatic test_overlength();
    xbar_flit_t flit;
    int baseline;
    baseline = count_overlength;
    cfg.max_pkt_len = len_t'(SHORT_LIMIT);
    for (int i = 0; i < SHORT_LIMIT + 3; i++) begin
      flit = make_flit(flow_of(10), i == 0, i == SHORT_LIMIT + 2);
      if (i < SHORT_LIMIT) begin
        expected_writes.push_back(stored(flit, flow_of(10), i == SHORT_LIMIT - 1));
      end
      send(flit);
    end
    send_packet(flow_of(11), SHORT_LIMIT);
    drain();
    check_count("over-length", count_overlength - baseline, 1);
    check_reports(ERR_OVERLENGTH, flow_of(10));

    // a limit of one cuts at the head
    cfg.max_pkt_len = len_t'(1);
    flit = make_flit(flow_of(12), 1'b1, 1'b0);
    expected_writes.push_back(stored(flit, flow_of(12), 1'b1));
    send(flit);
    send(make_flit(flow_of(12), 1'b0, 1'b1));
    send_packet(flow_of(13), 1);
    drain();
    check_count("over-length at the head", count_overlength - baseline, 2);
    check_reports(ERR_OVERLENGTH, flow_of(12));
    cfg.max_pkt_len = len_t'(MAX_PKT_LEN);
    release_all();
  endtask

  task automatic test_xoff();
    int baseline;
    flow_t flow;
    int writes;
    baseline = count_xoff;
    flow = flow_of(3);

    // first presented within the lag, transferred after it
    fill_free(MAX_PKT_LEN + CAP - 1, flow_of(int'(flow) + 1));
    set_caps(CAP);
    send_packet(flow, CAP);
    idle(0);
    wait_xoff(flow);
    writes = write_total;
    fork
      send_packet(flow, 1);
      begin
        repeat (XOFF_LAG + 3) @(negedge clk);
        check_count("writes while ready is low", write_total - writes, 0);
        release_packet();
      end
    join
    drain();
    check_count("xoff discards of a held head", count_xoff - baseline, 0);
    check_no_reports();
    release_all();

    // crossbar reacting exactly XOFF_LAG cycles late: its last head comes one cycle after xoff rose
    send_packet(flow, CAP);
    idle(0);
    wait_xoff(flow);
    repeat (XOFF_LAG - 2) @(negedge clk);
    send_packet(flow, 2);
    drain();
    check_count("xoff discards within the lag", count_xoff - baseline, 0);
    release_all();

    // first presented one cycle later
    send_packet(flow, CAP);
    idle(0);
    wait_xoff(flow);
    repeat (XOFF_LAG - 1) @(negedge clk);
    send_packet(flow, 3, 1'b0);
    drain();
    check_count("xoff discards after the lag", count_xoff - baseline, 1);
    check_reports(ERR_XOFF_DISCARD, flow);

    // crossbar ignoring xoff, head right behind another packet
    send_packet(flow_of(int'(flow) + 1), 1);
    send_packet(flow, 1, 1'b0);
    drain();
    check_count("xoff discards", count_xoff - baseline, 2);
    check_reports(ERR_XOFF_DISCARD, flow);

    // xoff falls the cycle after the packet end
    release_packet();
    check_xoff_within("xoff after the release", flow, 0);
    release_all();
    set_caps(BUF_FLITS);
  endtask

  // a tail written in the cycle another packet of its flow ends
  task automatic test_same_cycle();
    stored_packet_t packet;
    xbar_flit_t flit;
    flow_t flow;
    flow = flow_of(2);
    write_cap(flow, CAP);
    send_packet(flow, 3);
    drain();
    packet = stored_packets.pop_front();
    flit   = make_flit(flow, 1'b1, 1'b1);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    @(negedge clk);
    xbar_valid = 1'b0;
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : packet.flow, len: packet.len, default: 1'b0};
    free_release = count_t'(packet.len);
    check_count("tail write with the packet end", int'(ing_guard_pkt_in_valid_s1), 1);
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
    drain();
    check_count("count after same-cycle update", int'(u_dut.flow_hold[flow].count), 1);
    check_count("xoff after same-cycle update", int'(xbar_xoff[flow]), 0);
    release_all();
    write_cap(flow, BUF_FLITS);
  endtask

  // backpressure and the admission reserve
  task automatic test_backpressure();
    int baseline;
    int writes;
    baseline = count_nospace;

    // too few entries for a whole packet: the head waits
    fill_free(MAX_PKT_LEN - 1, flow_of(6));
    check_count("ready with too few entries", int'(xbar_ready), 0);
    writes = write_total;
    fork
      send_packet(flow_of(4), 2);
      begin
        repeat (5) @(negedge clk);
        check_count("writes under backpressure", write_total - writes, 0);
        release_packet();
      end
    join
    drain();
    release_all();

    // a missing tail leaves exactly one packet of room: the new head fits, the next one waits
    fill_free(MAX_PKT_LEN + 3, flow_of(6));
    open_and_stomp(flow_of(4));
    send_packet(flow_of(5), 1);
    idle(3);
    check_count("ready without room", int'(xbar_ready), 0);
    writes = write_total;
    fork
      begin
        send_packet(flow_of(7), 1);
        idle(0);
      end
      begin
        repeat (5) @(negedge clk);
        check_count("writes without room", write_total - writes, 0);
        release_packet();
      end
    join
    drain();
    check_count("nospace discards with exact room", count_nospace - baseline, 0);
    check_reports(ERR_MISSING_TAIL, flow_of(4));
    release_all();

    // one entry less: the head after the missing tail is discarded
    fill_free(MAX_PKT_LEN + 2, flow_of(6));
    open_and_stomp(flow_of(4));
    send_packet(flow_of(5), 3, 1'b0);
    drain();
    check_count("nospace discards", count_nospace - baseline, 1);
    check_reports(ERR_MISSING_TAIL, flow_of(4));
    release_all();
    send_packet(flow_of(5), 2);
    drain();
    release_all();
  endtask

  // two flits of an open packet, closed by a stomp flit when the next head comes
  task automatic open_and_stomp(input flow_t flow);
    xbar_flit_t flit;
    flit = make_flit(flow, 1'b1, 1'b0);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    flit = make_flit(flow, 1'b0, 1'b0);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    expected_writes.push_back(stomp_flit(flow));
  endtask

  // cap written in cycle w: xoff follows the old cap in w+1 and the new one from w+2
  task automatic check_cap_step(input flow_t flow, input int value, input int old_xoff,
                                input int new_xoff);
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b1;
    csr_ing_cap_write_flow  = flow;
    csr_ing_cap_write_value = count_t'(value);
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b0;
    check_count($sformatf("xoff of flow %0d in the cycle after the cap write", flow),
                int'(xbar_xoff[flow]), old_xoff);
    @(negedge clk);
    check_count($sformatf("xoff of flow %0d two cycles after the cap write", flow),
                int'(xbar_xoff[flow]), new_xoff);
  endtask

  // caps of one flow each: exact timing, lowered and raised around the count, zero, and reads
  task automatic test_cap_table();
    flow_t flow;
    flow_t other;
    int baseline;
    flow  = flow_t'(NUM_FLOWS - 1);
    other = flow_of(1);
    send_packet(flow, 2);
    send_packet(other, 3);
    drain();
    check_count("xoff before the cap change", int'(xbar_xoff[flow]), 0);

    // lowered to the count, then below it, then raised above it while high
    check_cap_step(flow, 2, 0, 1);
    check_count("flows off with one cap at the count", $countones(xbar_xoff), 1);
    check_cap_step(flow, 1, 1, 1);
    check_cap_step(flow, 3, 1, 0);
    check_cap_step(flow, 0, 0, 1);
    check_cap_read(flow, 0);
    check_cap_read(other, BUF_FLITS);

    // two flows with their own caps under one load
    check_cap_step(other, 4, 0, 0);
    baseline = count_xoff;
    send_packet(other, 1);
    send_packet(flow, 1, 1'b0);
    drain();
    check_count("xoff of the flow at its cap", int'(xbar_xoff[other]), 1);
    check_count("count of the flow with cap zero", int'(u_dut.flow_hold[flow].count), 2);
    check_count("discards at cap zero", count_xoff - baseline, 1);
    check_reports(ERR_XOFF_DISCARD, flow);
    check_cap_step(other, BUF_FLITS, 1, 0);
    check_cap_step(flow, BUF_FLITS, 1, 0);

    // every flow at cap zero and back
    set_caps(0);
    check_count("flows off with a cap of zero", $countones(xbar_xoff), NUM_FLOWS);
    set_caps(BUF_FLITS);
    check_count("flows off with the reset cap", $countones(xbar_xoff), 0);
    release_all();
    check_count("flows off at the end", $countones(xbar_xoff), 0);
  endtask

  // a cap write in the cycle of a count update of its flow, and in the cycle after
  task automatic test_cap_with_update();
    stored_packet_t packet;
    xbar_flit_t flit;
    flow_t flow;
    flow = flow_of(5);
    write_cap(flow, CAP);
    send_packet(flow, CAP - 1);
    drain();
    check_count("xoff below the cap", int'(xbar_xoff[flow]), 0);

    // tail stored in the cycle of a raise: old cap in w+1, new cap from w+2
    flit = make_flit(flow, 1'b1, 1'b1);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    @(negedge clk);
    xbar_valid = 1'b0;
    check_count("tail write in the cap write cycle", int'(ing_guard_pkt_in_valid_s1), 1);
    csr_ing_cap_write_valid = 1'b1;
    csr_ing_cap_write_flow  = flow;
    csr_ing_cap_write_value = count_t'(CAP + 1);
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b0;
    check_count("xoff on the old cap after a same-cycle tail", int'(xbar_xoff[flow]), 1);
    @(negedge clk);
    check_count("xoff on the new cap after a same-cycle tail", int'(xbar_xoff[flow]), 0);
    check_count("count after a same-cycle tail", int'(u_dut.flow_hold[flow].count), CAP);

    // packet end in the cycle after a lowering: the end already compares with the new cap
    write_cap(flow, 1);
    packet = stored_packets.pop_front();
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : packet.flow, len: packet.len, default: 1'b0};
    free_release = count_t'(packet.len);
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
    check_count("xoff after an end in the cycle after the write", int'(xbar_xoff[flow]), 1);
    check_flow_count_within("count after the end", flow, 1);

    // packet end in the cycle of a lowering to zero: the old cap of 1 in w+1, 0 >= 0 from w+2
    packet = stored_packets.pop_front();
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : packet.flow, len: packet.len, default: 1'b0};
    free_release = count_t'(packet.len);
    csr_ing_cap_write_valid = 1'b1;
    csr_ing_cap_write_flow = flow;
    csr_ing_cap_write_value = '0;
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
    csr_ing_cap_write_valid = 1'b0;
    check_count("xoff on the old cap after a same-cycle end", int'(xbar_xoff[flow]),
                int'(u_dut.flow_hold[flow].count >= 1));
    @(negedge clk);
    check_count("xoff on the new cap after a same-cycle end", int'(xbar_xoff[flow]), 1);
    check_count("count after the last end", int'(u_dut.flow_hold[flow].count), 0);
    release_all();
    write_cap(flow, BUF_FLITS);
    idle(2);
    check_count("xoff at the end of the update test", int'(xbar_xoff[flow]), 0);
  endtask

  // a cap written in the first cycle after reset, then heads of that flow are discarded
  task automatic test_cap_after_reset();
    flow_t flow;
    int baseline;
    flow = flow_of(3);
    release_all();
    idle(4);
    reports.delete();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    csr_ing_cap_write_valid = 1'b1;
    csr_ing_cap_write_flow = flow;
    csr_ing_cap_write_value = '0;
    @(negedge clk);
    csr_ing_cap_write_valid = 1'b0;
    check_count("xoff in the cycle after a write out of reset", int'(xbar_xoff[flow]), 0);
    @(negedge clk);
    check_count("xoff two cycles after a write out of reset", int'(xbar_xoff[flow]), 1);
    check_count("flows off out of reset", $countones(xbar_xoff), 1);
    check_cap_read(flow, 0);
    check_cap_read(flow_of(4), BUF_FLITS);
    baseline = count_xoff;
    repeat (XOFF_LAG) @(negedge clk);
    send_packet(flow, 2, 1'b0);
    drain();
    check_count("discards at cap zero", count_xoff - baseline, 1);
    check_reports(ERR_XOFF_DISCARD, flow);
    write_cap(flow, BUF_FLITS);
    idle(2);
  endtask

  // a read-out that leaves the count exactly at the cap keeps xoff high
  task automatic test_cap_exact();
    flow_t flow;
    flow = flow_of(1);
    write_cap(flow, CAP);
    send_packet(flow, 2);
    send_packet(flow, CAP);
    idle(0);
    drain();
    check_count("xoff above the cap", int'(xbar_xoff[flow]), 1);
    release_packet();
    repeat (3) begin
      check_count("xoff with the count at the cap", int'(xbar_xoff[flow]), 1);
      @(negedge clk);
    end
    release_all();
    write_cap(flow, BUF_FLITS);
    idle(2);
    check_count("flows off after the cap test", $countones(xbar_xoff), 0);
  endtask

  // writes held back by the buffer: flits keep their order, the stomp flit of a missing tail
  // stays ahead of its head, and ready drops only while two writes are owed
  // a tail counts from its transfer, however long the buffer holds back its write
  task automatic test_tail_count();
    xbar_flit_t flit;
    flow_t flow;
    flow_t other;
    int baseline;
    flow  = flow_of(16);
    other = flow_of(17);
    write_cap(flow, 2);
    write_cap(other, 1);

    // tail transferred in t with its write held, xbar_xoff seen in t+2
    send_open(flow, 1);
    drain();
    stall_percent = 100;
    repeat (2) @(negedge clk);
    flit = make_flit(flow, 1'b0, 1'b1);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    idle(0);
    check_count("xoff in t+1 of a held tail", int'(xbar_xoff[flow]), 0);
    @(negedge clk);
    check_count("xoff in t+2 of a held tail", int'(xbar_xoff[flow]), 1);
    check_count("held tail still unwritten", expected_writes.size(), 1);
    stall_percent = 0;
    drain();
    release_all();
    check_xoff_within("xoff after the held tail's release", flow, 0);

    // a 1-flit head that ends an open packet with a held stomp flit: the open packet is seen in
    // t+2 and the head in t+3
    baseline = count_missing_tail;
    send_open(flow, 1);
    drain();
    stall_percent = 100;
    repeat (2) @(negedge clk);
    flit = make_flit(other, 1'b1, 1'b1);
    expected_writes.push_back(stomp_flit(flow));
    expected_writes.push_back(stored(flit, other));
    send(flit);
    idle(0);
    check_count("xoff of the stomp's packet in t+1", int'(xbar_xoff[flow]), 0);
    @(negedge clk);
    check_count("xoff of the stomp's packet in t+2", int'(xbar_xoff[flow]), 1);
    check_count("xoff of the 1-flit head in t+2", int'(xbar_xoff[other]), 0);
    @(negedge clk);
    check_count("xoff of the 1-flit head in t+3", int'(xbar_xoff[other]), 1);
    check_count("stomp and head still unwritten", expected_writes.size(), 2);
    stall_percent = 0;
    drain();
    check_count("missing tails of the stomp test", count_missing_tail - baseline, 1);
    check_reports(ERR_MISSING_TAIL, flow);
    release_all();
    check_xoff_within("xoff after the stomp's release", flow, 0);
    check_xoff_within("xoff after the head's release", other, 0);
    write_cap(flow, BUF_FLITS);
    write_cap(other, BUF_FLITS);
  endtask

  task automatic test_write_stall();
    int baseline;
    int stalls;
    int missing;
    int guard;
    baseline = count_missing_tail;
    stalls = stall_cycles;
    missing = 0;
    stall_percent = 50;
    for (int round = 0; round < 300; round++) begin
      if ($urandom % 8 == 0) begin
        open_and_stomp(flow_of(round));
        missing++;
      end
      send_packet(flow_of(round + 1), 1 + int'($urandom % MAX_PKT_LEN));
      if ($urandom % 4 == 0) idle(int'($urandom % 3));
      if (int'(fbuf_free_count) < 3 * MAX_PKT_LEN) begin
        idle(0);
        guard = 0;
        while (expected_writes.size() != 0 && guard < 100) begin
          @(negedge clk);
          guard++;
        end
        release_all();
      end
    end
    stall_percent = 0;
    drain();
    check_count("missing tails under write stalls", count_missing_tail - baseline, missing);
    if (stall_cycles == stalls) begin
      $error("write stalls never held the crossbar");
      errors++;
    end
    reports.delete();
    release_all();
  endtask

  // the buffer ends the open packet: one pulse of the abort, given at a falling edge
  task automatic abort(input flow_t flow);
    @(negedge clk);
    fbuf_ing_abort_valid = 1'b1;
    fbuf_ing_abort_flow  = flow;
    @(negedge clk);
    fbuf_ing_abort_valid = 1'b0;
  endtask

  // release of an aborted packet: r flits read (the last one added if added is set), the rest
  // reported by the drain end a few cycles later
  task automatic release_aborted(input int read, input bit added, input int drained);
    stored_packet_t packet;
    packet = stored_packets.pop_front();
    if (int'(packet.len) != read - int'(added) + drained) begin
      $error("aborted packet of %0d flits released as %0d read and %0d drained", packet.len, read,
             drained);
      errors++;
    end
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{
        flow : packet.flow,
        len: len_t'(read),
        stomp: 1'b1,
        added: added,
        default: 1'b0
    };
    free_release = count_t'(read - int'(added));
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
    repeat (2) @(negedge clk);
    if (drained != 0) begin
      fbuf_drain_end_valid = 1'b1;
      fbuf_drain_end = '{flow : packet.flow, len: len_t'(drained)};
      free_release = count_t'(drained);
      @(negedge clk);
      fbuf_drain_end_valid = 1'b0;
      free_release = '0;
    end
  endtask

  // the first flits of a packet, stored, with its tail still to come
  task automatic send_open(input flow_t flow, input int count);
    xbar_flit_t flit;
    for (int i = 0; i < count; i++) begin
      flit = make_flit(flow, i == 0, 1'b0);
      expected_writes.push_back(stored(flit, flow));
      send(flit);
    end
  endtask

  // flits of the rest of a packet, sent by the crossbar and discarded
  task automatic send_rest(input flow_t flow, input int count, input bit with_tail);
    for (int i = 0; i < count; i++) begin
      send(make_flit(flow, 1'b0, with_tail && i == count - 1));
    end
  endtask

  task automatic test_abort();
    flow_t flow;
    flow_t other;
    xbar_flit_t flit;
    int writes;
    int missing;
    int events;
    flow  = flow_of(14);
    other = flow_of(15);

    // stored flits are counted at the abort, the rest of the packet changes nothing
    send_open(flow, 2);
    drain();
    check_count("count before the abort", int'(u_dut.flow_hold[flow].count), 0);
    abort(flow);
    check_flow_count_within("count after the abort", flow, 2);
    writes = write_total;
    events = count_flit_in + count_pkt_in + count_headless + count_missing_tail;
    send_rest(flow, 3, 1'b1);
    drain();
    check_count("writes of the discarded rest", write_total - writes, 0);
    check_count("events of the discarded rest",
                count_flit_in + count_pkt_in + count_headless + count_missing_tail - events, 0);
    check_count("count after the discarded rest", int'(u_dut.flow_hold[flow].count), 2);
    send_packet(other, 2);
    drain();
    release_aborted(2, 1'b1, 1);
    check_flow_count_within("count after the release", flow, 0);
    release_all();
    check_no_reports();

    // a flit held by a write stall is dropped, and a head behind it is kept
    send_open(flow, 1);
    drain();
    stall_percent = 100;
    repeat (2) @(negedge clk);
    send(make_flit(flow, 1'b0, 1'b1));
    fork
      begin
        send_packet(other, 2);
        idle(0);
      end
      begin
        repeat (2) @(negedge clk);
        abort(flow);
        stall_percent = 0;
      end
    join
    drain();
    check_count("count after the abort with a held flit", int'(u_dut.flow_hold[flow].count), 1);
    check_count("count of the packet behind it", int'(u_dut.flow_hold[other].count), 2);
    release_aborted(1, 1'b0, 0);
    release_all();
    check_no_reports();

    // the abort takes a body flit written in its cycle, and drops a stomp flit still owed
    missing = count_missing_tail;
    send_open(flow, 1);
    fork
      begin
        flit = make_flit(flow, 1'b0, 1'b0);
        expected_writes.push_back(stored(flit, flow));
        send(flit);
        idle(0);
      end
      begin
        @(negedge clk);
        while (!(ing_fbuf_write_valid_s1 && !ing_fbuf_write_s1.head)) @(negedge clk);
        fbuf_ing_abort_valid = 1'b1;
        fbuf_ing_abort_flow  = flow;
        @(negedge clk);
        fbuf_ing_abort_valid = 1'b0;
      end
    join
    send_rest(flow, 1, 1'b1);
    drain();
    check_count("count after an abort with a write", int'(u_dut.flow_hold[flow].count), 2);
    release_aborted(1, 1'b0, 1);

    send_open(flow, 1);
    drain();
    stall_percent = 100;
    repeat (2) @(negedge clk);
    fork
      begin
        send_packet(other, 1);
        idle(0);
      end
      begin
        repeat (2) @(negedge clk);
        abort(flow);
        stall_percent = 0;
      end
    join
    drain();
    check_count("missing tails of the stomp dropped by an abort", count_missing_tail - missing, 1);
    check_count("count after the dropped stomp flit", int'(u_dut.flow_hold[flow].count), 1);
    check_reports(ERR_MISSING_TAIL, flow);
    release_aborted(1, 1'b0, 0);
    release_all();

    // a head after an aborted packet whose tail never came counts as a missing tail
    send_open(flow, 1);
    drain();
    abort(flow);
    send_rest(flow, 2, 1'b0);
    send_packet(other, 1);
    drain();
    check_count("missing tails after an abort", count_missing_tail - missing, 2);
    check_reports(ERR_MISSING_TAIL, flow);
    release_aborted(1, 1'b0, 0);
    release_all();

    // a tail, then an end and a drain end of one flow in the next cycle
    send_packet(flow, 2);
    send_open(flow, 1);
    drain();
    abort(flow);
    flit = make_flit(flow, 1'b1, 1'b1);
    expected_writes.push_back(stored(flit, flow));
    send(flit);
    @(negedge clk);
    xbar_valid = 1'b0;
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : flow, len: len_t'(2), default: 1'b0};
    fbuf_drain_end_valid = 1'b1;
    fbuf_drain_end = '{flow : flow, len: len_t'(1)};
    free_release = count_t'(3);
    check_count("tail write with the packet and drain ends", int'(ing_guard_pkt_in_valid_s1), 1);
    @(negedge clk);
    fbuf_pkt_end_valid_s3 = 1'b0;
    fbuf_drain_end_valid = 1'b0;
    free_release = '0;
    drain();
    check_count("count after a tail, an end and a drain end", int'(u_dut.flow_hold[flow].count), 1);
    void'(stored_packets.pop_front());
    void'(stored_packets.pop_front());
    release_all();
    check_flow_count_within("count at the end of the abort test", flow, 0);
  endtask

  // an abort that meets a transfer: the abort closes the packet at intake before the transfer is
  // classified, so a head in that cycle is a missing tail without a stomp flit and the packet's
  // own tail is discarded
  task automatic test_abort_transfer();
    flow_t flow;
    flow_t other;
    flow_t third;
    xbar_flit_t head;
    xbar_flit_t second;
    int base[3];
    int missing;
    int writes;
    flow  = flow_of(21);
    other = flow_of(22);
    third = flow_of(23);
    base[0] = int'(u_dut.flow_hold[flow].count);
    base[1] = int'(u_dut.flow_hold[other].count);
    base[2] = int'(u_dut.flow_hold[third].count);
    write_cap(flow, base[0] + 4);
    write_cap(other, base[1] + 1);
    write_cap(third, base[2] + 1);

    // stall stomp end of an open packet with every stored flit read, a 1-flit head in the abort
    // cycle and another in the next
    reports.delete();
    missing = count_missing_tail;
    send_open(flow, 3);
    drain();
    head = make_flit(other, 1'b1, 1'b1);
    second = make_flit(third, 1'b1, 1'b1);
    expected_writes.push_back(stored(head, other));
    expected_writes.push_back(stored(second, third));
    @(negedge clk);
    check_count("ready in the abort cycle", int'(xbar_ready), 1);
    xbar_valid = 1'b1;
    xbar_flit = head;
    fbuf_ing_abort_valid = 1'b1;
    fbuf_ing_abort_flow = flow;
    fbuf_pkt_end_valid_s3 = 1'b1;
    fbuf_pkt_end_s3 = '{flow : flow, len: len_t'(4), stomp: 1'b1, added: 1'b1, default: 1'b0};
    free_release = count_t'(3);
    @(negedge clk);
    fbuf_ing_abort_valid = 1'b0;
    fbuf_pkt_end_valid_s3 = 1'b0;
    free_release = '0;
    check_count("ready in the cycle after the abort", int'(xbar_ready), 1);
    xbar_flit = second;
    while (!xbar_ready) @(negedge clk);
    for (int cycle = 2; cycle <= 8; cycle++) begin
      @(negedge clk);
      xbar_valid = 1'b0;
      xbar_flit  = '0;
      check_count($sformatf("xoff of the aborted packet in c+%0d", cycle), int'(xbar_xoff[flow]),
                  0);
      if (cycle >= 3) begin
        check_count($sformatf("xoff of the head of the abort cycle in c+%0d", cycle),
                    int'(xbar_xoff[other]), 1);
      end
      if (cycle >= 4) begin
        check_count($sformatf("xoff of the head of c+1 in c+%0d", cycle), int'(xbar_xoff[third]),
                    1);
      end
    end
    drain();
    check_count("missing tails in the abort cycle", count_missing_tail - missing, 1);
    check_reports(ERR_MISSING_TAIL, flow);
    check_count("count of the aborted packet", int'(u_dut.flow_hold[flow].count), base[0]);
    check_count("count of the head of the abort cycle", int'(u_dut.flow_hold[other].count),
                base[1] + 1);
    check_count("count of the head of c+1", int'(u_dut.flow_hold[third].count), base[2] + 1);
    void'(stored_packets.pop_front());
    release_all();
    check_flow_count_within("count of the first head after its release", other, base[1]);
    check_flow_count_within("count of the second head after its release", third, base[2]);
    check_xoff_within("xoff of the first head after its release", other, 0);
    check_xoff_within("xoff of the second head after its release", third, 0);

    // the packet's own tail in the abort cycle, with a double-bit end (added 0) and with a stall
    // stomp end (added 1), two flits read and one drained
    for (int added = 0; added < 2; added++) begin
      missing = count_missing_tail;
      send_open(flow, 3);
      drain();
      writes = write_total;
      head = make_flit(other, 1'b1, 1'b1);
      expected_writes.push_back(stored(head, other));
      @(negedge clk);
      check_count("ready for the tail in the abort cycle", int'(xbar_ready), 1);
      xbar_valid = 1'b1;
      xbar_flit = make_flit(flow, 1'b0, 1'b1);
      fbuf_ing_abort_valid = 1'b1;
      fbuf_ing_abort_flow = flow;
      fbuf_pkt_end_valid_s3 = 1'b1;
      fbuf_pkt_end_s3 = '{
          flow : flow,
          len: len_t'(2 + added),
          stomp: 1'b1,
          added: added[0],
          default: 1'b0
      };
      free_release = count_t'(2);
      @(negedge clk);
      fbuf_ing_abort_valid = 1'b0;
      fbuf_pkt_end_valid_s3 = 1'b0;
      free_release = '0;
      xbar_flit = head;
      while (!xbar_ready) @(negedge clk);
      for (int cycle = 2; cycle <= 8; cycle++) begin
        @(negedge clk);
        xbar_valid = 1'b0;
        xbar_flit  = '0;
        check_count($sformatf("xoff of the packet whose tail met the abort, c+%0d", cycle),
                    int'(xbar_xoff[flow]), 0);
        if (cycle >= 4) begin
          check_count($sformatf("xoff of the head after the tail, c+%0d", cycle),
                      int'(xbar_xoff[other]), 1);
        end
      end
      drain();
      check_count("writes after the abort", write_total - writes, 1);
      check_count("missing tails with the tail in the abort cycle", count_missing_tail - missing,
                  0);
      check_no_reports();
      check_count("count before the drain end", int'(u_dut.flow_hold[flow].count), base[0] + 1);
      fbuf_drain_end_valid = 1'b1;
      fbuf_drain_end = '{flow : flow, len: len_t'(1)};
      free_release = count_t'(1);
      @(negedge clk);
      fbuf_drain_end_valid = 1'b0;
      free_release = '0;
      void'(stored_packets.pop_front());
      release_all();
      check_flow_count_within("count of the packet whose tail met the abort", flow, base[0]);
      check_flow_count_within("count of the head after the tail", other, base[1]);
      check_xoff_within("xoff of the head after its release", other, 0);
    end

    write_cap(flow, BUF_FLITS);
    write_cap(other, BUF_FLITS);
    write_cap(third, BUF_FLITS);
  endtask

  // a stored 2-flit packet and an aborted 1-flit rest of one flow, for the end and drain ports
  task automatic store_for_end(input flow_t flow);
    send_packet(flow, 2);
    send_open(flow, 1);
    drain();
    abort(flow);
    send_rest(flow, 1, 1'b1);
    drain();
  endtask

  function automatic void forget_packet(input flow_t flow, input int len);
    foreach (stored_packets[i]) begin
      if (stored_packets[i].flow == flow && int'(stored_packets[i].len) == len) begin
        stored_packets.delete(i);
        return;
      end
    end
    $error("no stored packet of flow %0d with %0d flits", flow, len);
    errors++;
  endfunction

  // the in, end and drain ports updating one flow in one cycle: the tail is transferred in the
  // cycle of the end and the drain end, so all three are applied in the next one
  task automatic test_count_ports();
    flow_t flow;
    flow_t other;
    flow_t in_flow;
    flow_t end_flow;
    flow_t drain_flow;
    xbar_flit_t flit;
    int base[2];
    int expected[2];
    string name;
    flow  = flow_of(25);
    other = flow_of(26);
    base[0] = int'(u_dut.flow_hold[flow].count);
    base[1] = int'(u_dut.flow_hold[other].count);
    write_cap(flow, base[0] + 4);
    write_cap(other, base[1] + 4);

    for (int variant = 0; variant < 4; variant++) begin
      in_flow = variant == 3 ? other : flow;
      end_flow = variant == 2 ? other : flow;
      drain_flow = variant == 1 ? other : flow;
      name = $sformatf("in %0d, end %0d, drain %0d", in_flow, end_flow, drain_flow);
      store_for_end(flow);
      store_for_end(other);
      reports.delete();
      check_count({"count of the first flow before ", name}, int'(u_dut.flow_hold[flow].count),
                  base[0] + 3);
      check_count({"count of the second flow before ", name},
                  int'(u_dut.flow_hold[other].count), base[1] + 3);

      flit = make_flit(in_flow, 1'b1, 1'b1);
      expected_writes.push_back(stored(flit, in_flow));
      @(negedge clk);
      check_count({"ready for the tail of ", name}, int'(xbar_ready), 1);
      xbar_valid = 1'b1;
      xbar_flit = flit;
      fbuf_pkt_end_valid_s3 = 1'b1;
      fbuf_pkt_end_s3 = '{flow : end_flow, len: len_t'(2), default: 1'b0};
      fbuf_drain_end_valid = 1'b1;
      fbuf_drain_end = '{flow : drain_flow, len: len_t'(1)};
      free_release = count_t'(3);
      @(negedge clk);
      xbar_valid = 1'b0;
      xbar_flit = '0;
      fbuf_pkt_end_valid_s3 = 1'b0;
      fbuf_drain_end_valid = 1'b0;
      free_release = '0;
      forget_packet(end_flow, 2);
      forget_packet(drain_flow, 1);

      expected[0] = base[0] + 3 + int'(in_flow == flow) - 2 * int'(end_flow == flow) -
          int'(drain_flow == flow);
      expected[1] = base[1] + 3 + int'(in_flow == other) - 2 * int'(end_flow == other) -
          int'(drain_flow == other);
      check_flow_count_within({"count of the first flow after ", name}, flow, expected[0]);
      check_flow_count_within({"count of the second flow after ", name}, other, expected[1]);
      check_xoff_within({"xoff of the first flow after ", name}, flow,
                        int'(expected[0] >= base[0] + 4));
      check_xoff_within({"xoff of the second flow after ", name}, other,
                        int'(expected[1] >= base[1] + 4));
      drain();

      // the other flow's rest and end
      @(negedge clk);
      fbuf_drain_end_valid = 1'b1;
      fbuf_drain_end = '{flow : drain_flow == flow ? other : flow, len: len_t'(1)};
      free_release = count_t'(1);
      @(negedge clk);
      fbuf_drain_end_valid = 1'b0;
      free_release = '0;
      forget_packet(fbuf_drain_end.flow, 1);
      release_all();
      check_flow_count_within({"count of the first flow at the end of ", name}, flow, base[0]);
      check_flow_count_within({"count of the second flow at the end of ", name}, other, base[1]);
      check_xoff_within({"xoff of the first flow at the end of ", name}, flow, 0);
      check_xoff_within({"xoff of the second flow at the end of ", name}, other, 0);
    end
    check_no_reports();
    write_cap(flow, BUF_FLITS);
    write_cap(other, BUF_FLITS);
  endtask


  // a flit whose parity check fails in one word
  function automatic xbar_flit_t spoil(input xbar_flit_t flit, input int word);
    flit.data[word*WORD_W+5] = ~flit.data[word*WORD_W+5];
    return flit;
  endfunction

  function automatic err_report_t report_of(input err_type_e err_type, input flow_t flow,
                                            input int info = 0);
    return '{err_type: err_type, flow : flow, info: 16'(info)};
  endfunction

  function automatic string report_text(input err_report_t report);
    return $sformatf("%s flow %0d info %0h", report.err_type.name(), report.flow, report.info);
  endfunction

  // every expected report once, in any order
  task automatic check_report_set(input string name, input err_report_t expected[$]);
    err_report_t unmatched[$];
    err_report_t missing[$];
    bit found;
    unmatched = reports;
    foreach (expected[i]) begin
      found = 1'b0;
      foreach (unmatched[j]) begin
        if (!found && unmatched[j] == expected[i]) begin
          unmatched.delete(j);
          found = 1'b1;
        end
      end
      if (!found) missing.push_back(expected[i]);
    end
    if (missing.size() != 0 || unmatched.size() != 0) begin
      $error("%s: %0d reports, expected %0d", name, reports.size(), expected.size());
      foreach (missing[i]) $display("  missing %s", report_text(missing[i]));
      foreach (unmatched[i]) $display("  unexpected %s", report_text(unmatched[i]));
      errors++;
    end
    reports.delete();
  endtask

  task automatic check_events(input string name, input int parity, input int overlength,
                              input int missing, input int xoff, input int headless);
    check_count({name, ": parity errors"}, count_parity, parity);
    check_count({name, ": over-length"}, count_overlength, overlength);
    check_count({name, ": missing tails"}, count_missing_tail, missing);
    check_count({name, ": xoff discards"}, count_xoff, xoff);
    check_count({name, ": headless discards"}, count_headless, headless);
  endtask

  function automatic void clear_event_counts();
    count_parity = 0;
    count_overlength = 0;
    count_missing_tail = 0;
    count_xoff = 0;
    count_headless = 0;
  endfunction

  // flits sent back to back, the expected writes queued by the caller
  task automatic send_run(input xbar_flit_t flits[$]);
    int stalls;
    stalls = stall_cycles;
    foreach (flits[i]) send(flits[i]);
    idle(0);
    check_count("stalls in a back-to-back run", stall_cycles - stalls, 0);
  endtask

  // xoff of a flow held by a cap of zero, past the lag
  task automatic hold_flow(input flow_t flow);
    write_cap(flow, 0);
    wait_xoff(flow);
    repeat (XOFF_LAG + 1) @(negedge clk);
  endtask

  // a flit that the intake stores, queued with its expected write
  function automatic void queue_stored(ref xbar_flit_t flits[$], input xbar_flit_t flit,
                                       input flow_t flow, input logic cut = 1'b0);
    expected_writes.push_back(stored(flit, flow, cut));
    flits.push_back(flit);
  endfunction

  // An open packet of a flow whose second flit fails parity in word 1, closed by the head of a
  // held flow: a missing tail with its stomp flit and an xoff discard.
  function automatic void queue_closed_by_held(ref xbar_flit_t flits[$], input flow_t flow,
                                               input flow_t held);
    queue_stored(flits, make_flit(flow, 1'b1, 1'b0), flow);
    queue_stored(flits, spoil(make_flit(flow, 1'b0, 1'b0), 1), flow);
    expected_writes.push_back(stomp_flit(flow));
    flits.push_back(make_flit(held, 1'b1, 1'b1));
  endfunction

  // The last two stored flits of an over-length packet fail parity at the reset limit, the
  // second being the cut flit: one over-length and two parity reports.
  task automatic test_report_cut();
    xbar_flit_t flits[$];
    xbar_flit_t flit;
    err_report_t expected[$];
    flow_t flow;
    flow = flow_of(0);
    clear_event_counts();
    cfg.max_pkt_len = len_t'(MAX_PKT_LEN);
    for (int i = 0; i < MAX_PKT_LEN + 3; i++) begin
      flit = make_flit(flow, i == 0, i == MAX_PKT_LEN + 2);
      if (i != 0) flit.flow = flow_t'($urandom);
      if (i == MAX_PKT_LEN - 2) flit = spoil(flit, 1);
      if (i == MAX_PKT_LEN - 1) flit = spoil(flit, 3);
      if (i < MAX_PKT_LEN) expected_writes.push_back(stored(flit, flow, i == MAX_PKT_LEN - 1));
      flits.push_back(flit);
    end
    send_run(flits);
    drain();
    check_events("parity at the cut", 2, 1, 0, 0, 0);
    expected = '{
        report_of(ERR_OVERLENGTH, flow),
        report_of(ERR_PARITY, flow, 4'b0010),
        report_of(ERR_PARITY, flow, 4'b1000)
    };
    check_report_set("parity at the cut", expected);
    release_all();
  endtask

  // A head right behind the cut flit is a missing tail without a stomp flit, and its own parity
  // report follows that of the cut flit.
  task automatic test_report_cut_head();
    xbar_flit_t flits[$];
    xbar_flit_t flit;
    err_report_t expected[$];
    flow_t flow;
    flow_t next;
    flow = flow_of(1);
    next = flow_of(2);
    clear_event_counts();
    for (int i = 0; i < MAX_PKT_LEN; i++) begin
      flit = make_flit(flow, i == 0, 1'b0);
      if (i == MAX_PKT_LEN - 1) flit = spoil(flit, 0);
      queue_stored(flits, flit, flow, i == MAX_PKT_LEN - 1);
    end
    queue_stored(flits, spoil(make_flit(next, 1'b1, 1'b1), 2), next);
    send_run(flits);
    drain();
    check_events("head behind the cut", 2, 1, 1, 0, 0);
    expected = '{
        report_of(ERR_OVERLENGTH, flow),
        report_of(ERR_PARITY, flow, 4'b0001),
        report_of(ERR_MISSING_TAIL, flow),
        report_of(ERR_PARITY, next, 4'b0100)
    };
    check_report_set("head behind the cut", expected);
    release_all();
  endtask

  // A head of a held flow closes an open packet whose last flit failed parity: a missing tail
  // and an xoff discard beside that parity report, then a stored head that fails parity too.
  task automatic test_report_xoff();
    xbar_flit_t flits[$];
    err_report_t expected[$];
    flow_t flow;
    flow_t held;
    flow_t next;
    flow = flow_of(1);
    held = flow_of(2);
    next = flow_of(3);
    hold_flow(held);
    clear_event_counts();
    queue_closed_by_held(flits, flow, held);
    queue_stored(flits, spoil(make_flit(next, 1'b1, 1'b1), 3), next);
    send_run(flits);
    drain();
    check_events("parity behind an xoff discard", 2, 0, 1, 1, 0);
    expected = '{
        report_of(ERR_PARITY, flow, 4'b0010),
        report_of(ERR_MISSING_TAIL, flow),
        report_of(ERR_XOFF_DISCARD, held),
        report_of(ERR_PARITY, next, 4'b1000)
    };
    check_report_set("parity behind an xoff discard", expected);
    write_cap(held, BUF_FLITS);
    release_all();
  endtask

  // A head-less run starting in the cycle of a parity report, once alone and once behind a
  // missing tail and an xoff discard, with a stored head that fails parity right after it.
  task automatic test_report_headless();
    xbar_flit_t flits[$];
    err_report_t expected[$];
    flow_t flow;
    flow_t held;
    flow_t stray;
    flow_t next;
    flow = flow_of(1);
    held = flow_of(2);
    stray = flow_of(3);
    next = flow_of(0);

    clear_event_counts();
    queue_stored(flits, make_flit(flow, 1'b1, 1'b0), flow);
    queue_stored(flits, spoil(make_flit(flow, 1'b0, 1'b1), 2), flow);
    flits.push_back(make_flit(stray, 1'b0, 1'b0));
    flits.push_back(make_flit(stray, 1'b0, 1'b1));
    queue_stored(flits, spoil(make_flit(next, 1'b1, 1'b1), 0), next);
    send_run(flits);
    drain();
    check_events("head-less run beside parity", 2, 0, 0, 0, 2);
    expected = '{
        report_of(ERR_PARITY, flow, 4'b0100),
        report_of(ERR_HEADLESS, stray),
        report_of(ERR_PARITY, next, 4'b0001)
    };
    check_report_set("head-less run beside parity", expected);
    release_all();

    hold_flow(held);
    clear_event_counts();
    flits.delete();
    queue_closed_by_held(flits, flow, held);
    flits.push_back(make_flit(stray, 1'b0, 1'b1));
    queue_stored(flits, spoil(make_flit(next, 1'b1, 1'b1), 3), next);
    send_run(flits);
    drain();
    check_events("head-less run behind an xoff discard", 2, 0, 1, 1, 1);
    expected = '{
        report_of(ERR_PARITY, flow, 4'b0010),
        report_of(ERR_MISSING_TAIL, flow),
        report_of(ERR_XOFF_DISCARD, held),
        report_of(ERR_HEADLESS, stray),
        report_of(ERR_PARITY, next, 4'b1000)
    };
    check_report_set("head-less run behind an xoff discard", expected);
    write_cap(held, BUF_FLITS);
    release_all();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "ingress";
    end
    clk = 1'b0;
    errors = 0;
    stall_percent = 0;
    stall_now = 1'b0;
    write_total = 0;
    packet_flits = 0;
    head_written_q = 1'b0;
    count_flit_in = 0;
    count_pkt_in = 0;
    count_parity = 0;
    count_headless = 0;
    count_xoff = 0;
    count_nospace = 0;
    count_overlength = 0;
    count_missing_tail = 0;
    stall_cycles = 0;
    cfg = '0;
    csr_ing_cap_write_valid = 1'b0;
    csr_ing_cap_write_flow = '0;
    csr_ing_cap_write_value = '0;
    csr_ing_cap_read_flow = '0;
    cfg.max_pkt_len = len_t'(MAX_PKT_LEN);
    xbar_valid = 1'b0;
    xbar_flit = '0;
    fbuf_pkt_end_valid_s3 = 1'b0;
    fbuf_pkt_end_s3 = '0;
    fbuf_ing_abort_valid = 1'b0;
    fbuf_ing_abort_flow = '0;
    fbuf_drain_end_valid = 1'b0;
    fbuf_drain_end = '0;
    free_release = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (test == "ingress_reports") begin
      $display("%0t: report_cut", $time);
      test_report_cut();
      $display("%0t: report_cut_head", $time);
      test_report_cut_head();
      $display("%0t: report_xoff", $time);
      test_report_xoff();
      $display("%0t: report_headless", $time);
      test_report_headless();
    end else begin
      $display("%0t: basic", $time);
      test_basic();
      $display("%0t: parity", $time);
      test_parity();
      $display("%0t: headless", $time);
      test_headless();
      $display("%0t: missing_tail", $time);
      test_missing_tail();
      $display("%0t: overlength", $time);
      test_overlength();
      $display("%0t: xoff", $time);
      test_xoff();
      $display("%0t: same_cycle", $time);
      test_same_cycle();
      $display("%0t: backpressure", $time);
      test_backpressure();
      $display("%0t: cap_table", $time);
      test_cap_table();
      $display("%0t: cap_with_update", $time);
      test_cap_with_update();
      $display("%0t: tail_count", $time);
      test_tail_count();
      $display("%0t: write_stall", $time);
      test_write_stall();
      $display("%0t: cap_exact", $time);
      test_cap_exact();
      $display("%0t: abort", $time);
      test_abort();
      $display("%0t: abort_transfer", $time);
      test_abort_transfer();
      $display("%0t: count_ports", $time);
      test_count_ports();
      $display("%0t: cap_after_reset", $time);
      test_cap_after_reset();
    end

    check_count("flit_in events", count_flit_in, write_total);
    check_count("free entries at the end", int'(fbuf_free_count), BUF_FLITS);
    $display("flits stored %0d, packets %0d", count_flit_in, count_pkt_in);
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $error("TEST %s FAILED with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
