module ro_fbuf
  import ro_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // the scrub interval is the only buffer setting
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_cfg_t                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               ing_fbuf_write_valid_s1,
    // the flow of a written flit is not stored, the read engine takes it from the grant
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_write_t                         ing_fbuf_write_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    output addr_t                              fbuf_ing_write_addr_s1,
    output logic                               fbuf_ing_write_stall_s1,
    output count_t                             fbuf_free_count,
    input  logic                               sched_fbuf_append_valid_s2,
    input  pq_append_t                         sched_fbuf_append_s2,
    input  logic                               sched_fbuf_pop_valid_s2,
    input  flow_t                              sched_fbuf_pop_flow_s2,
    output logic                               fbuf_sched_pop_last_s2,
    input  flow_t                              alist_fbuf_ahead_flow_s2,
    input  flow_t                              ebrr_fbuf_activate_flow_s2,
    input  flow_t                              ebrr_fbuf_requeue_flow_s2,
    input  flow_t                              ebrr_fbuf_release_flow_s2,
    output queue_head_t                        fbuf_alist_ahead_head_s2,
    output queue_head_t                        fbuf_alist_activate_head_s2,
    output queue_head_t                        fbuf_alist_requeue_head_s2,
    input  queue_head_t                        alist_fbuf_dequeue_head_s2,
    input  logic                               alist_fbuf_dequeue_appended_s2,
    output logic                               fbuf_sched_need_s2,
    input  logic                               egr_fbuf_read_ok,
    output logic                               fbuf_egr_read_issue_s3,
    output logic                               fbuf_pkt_end_valid_s3,
    output pkt_end_t                           fbuf_pkt_end_s3,
    output count_t                             fbuf_guard_read_count,
    output logic                               fbuf_ing_abort_valid,
    output flow_t                              fbuf_ing_abort_flow,
    output logic                               fbuf_drain_end_valid,
    output pkt_in_t                            fbuf_drain_end,
    output logic                               fbuf_guard_starved,
    input  logic                               guard_fbuf_stall_stomp,
    output logic                               fbuf_egr_flit_valid_s5,
    output buf_flit_t                          fbuf_egr_flit_s5,
    output logic        [NUM_FBUF_REPORTS-1:0] fbuf_guard_err_valid,
    output err_report_t [NUM_FBUF_REPORTS-1:0] fbuf_guard_err,
    output tm_events_t                         fbuf_events
);

  localparam int RAM_W = DATA_W + NUM_WORDS * ECC_W;

  typedef logic [BANK_ADDR_W-1:0] index_t;

  // read issue information carried to the RAM output stage
  typedef struct packed {
    addr_t addr;
    flow_t flow;
    logic head;
    logic last;
    logic stomp;
    logic added;
  } read_info_t;

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_CHECK = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_state_e;

  // write side
  addr_t write_addr_s1;
  logic [BANK_W-1:0] write_bank_s1;
  logic [RAM_W-1:0] write_word_s1;

  // packet-queue lookups for the list heads
  flow_t [PQ_LOOKUPS-1:0] lookup_flow_s2;
  queue_head_t [PQ_LOOKUPS-1:0] lookup_queue_s2;

  // read side
  logic grant_valid_s2;
  grant_t grant_s2;
  logic read_issue_s3;
  logic ram_read_s3;
  addr_t read_addr_s3;
  flow_t read_flow_s3;
  logic read_head_s3;
  logic read_last_s3;
  logic read_added_s3;
  logic mark_poison_s3;
  logic mark_stomp_s3;
  addr_t follow_addr;
  logic follow_valid;
  addr_t follow_next;
  logic follow_is_last;
  logic read_pkt_end_valid_s3;
  pkt_end_t read_pkt_end_s3;
  count_t read_count;
  logic stomp_next_s4;
  logic ecc_error_s4;
  logic last_s4;

  // drain of the rest of an ended packet
  logic rest_valid;
  addr_t rest_addr;
  flow_t rest_flow;
  logic drain_full;
  addr_t drain_addr;
  logic drain_link_valid;
  addr_t drain_link_next;
  logic drain_free_valid;
  addr_t drain_free_addr;
  count_t drain_unreported;

  // RAM banks
  logic [NUM_BANKS-1:0] bank_read_s3;
  logic [NUM_BANKS-1:0] bank_write_s1;
  logic [NUM_BANKS-1:0][RAM_W-1:0] bank_rdata_s4;

  // output stage
  logic read_valid_s4;
  read_info_t read_info_s3;
  read_info_t read_info_s4;
  logic [BANK_W-1:0] read_bank_s4;
  logic [RAM_W-1:0] read_word_s4;
  logic [DATA_W-1:0] corrected_data_s4;
  logic [NUM_WORDS-1:0] word_corrected_s4;
  logic [NUM_WORDS-1:0] word_uncorrectable_s4;
  logic ecc_corrected_s4;
  logic ecc_uncorrectable_s4;
  buf_flit_t flit_s4;
  logic [NUM_FBUF_REPORTS-1:0] err_valid_s4;
  err_report_t [NUM_FBUF_REPORTS-1:0] err_s4;
  logic [NUM_FBUF_REPORTS-1:0] report_valid_s4;
  err_report_t [NUM_FBUF_REPORTS-1:0] report_s4;
  tm_events_t events_s4;

  // scrub walk and its one word in flight
  logic scrub_enable;
  logic [LIMIT_W-1:0] scrub_timer_q;
  logic [LIMIT_W-1:0] scrub_timer_d;
  logic scrub_timer_en;
  logic scrub_due_q;
  logic scrub_due_d;
  addr_t scrub_addr_q;
  scrub_state_e scrub_state_q;
  scrub_state_e scrub_state_d;
  logic scrub_stale_q;
  logic scrub_stale_d;
  logic [DATA_W-1:0] scrub_data_q;
  logic [BANK_W-1:0] scrub_bank;
  logic scrub_free;
  logic scrub_bank_idle;
  logic scrub_hit;
  logic scrub_start;
  logic scrub_skip;
  logic scrub_read;
  logic scrub_write;
  logic scrub_done;
  logic scrub_stale_now;
  logic [RAM_W-1:0] scrub_read_word;
  logic [RAM_W-1:0] scrub_write_word;
  logic [DATA_W-1:0] scrub_corrected_data;
  logic [NUM_WORDS-1:0] scrub_word_corrected;
  logic [NUM_WORDS-1:0] scrub_word_uncorrectable;
  logic scrub_corrected;
  logic scrub_uncorrectable;
  logic scrub_report_load;
  logic scrub_report_send;
  logic scrub_report_valid_q;
  logic scrub_report_valid_d;
  logic scrub_report_corrected_q;
  addr_t scrub_report_addr_q;
  logic [NUM_BANKS-1:0] bank_scrub_read;
  logic [NUM_BANKS-1:0] bank_scrub_write;
  logic [BUF_FLITS-1:0] scrub_marked_q;
  logic scrub_marked;
  logic scrub_mark_set;
  logic scrub_clear_valid_q;
  addr_t scrub_clear_addr_q;

  // allocation and free
  ro_fbuf_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_valid     (ing_fbuf_write_valid_s1),
      .free_valid      (ram_read_s3),
      .free_addr       (read_addr_s3),
      .drain_free_valid(drain_free_valid),
      .drain_free_addr (drain_free_addr),
      .probe_addr      (scrub_addr_q),
      .probe_free      (scrub_free),
      .write_addr      (write_addr_s1),
      .write_bank      (write_bank_s1),
      .write_stall     (fbuf_ing_write_stall_s1),
      .free_count      (fbuf_free_count)
  );

  assign fbuf_ing_write_addr_s1 = write_addr_s1;

  // flit link and marks
  ro_fbuf_link u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_valid   (ing_fbuf_write_valid_s1),
      .write_addr    (write_addr_s1),
      .write_head    (ing_fbuf_write_s1.head),
      .write_tail    (ing_fbuf_write_s1.tail),
      .write_poison  (ing_fbuf_write_s1.poison),
      .write_stomp   (ing_fbuf_write_s1.stomp),
      .follow_addr   (follow_addr),
      .follow_valid  (follow_valid),
      .follow_next   (follow_next),
      .follow_is_last(follow_is_last),
      .drain_addr    (drain_addr),
      .drain_valid   (drain_link_valid),
      .drain_next    (drain_link_next),
      .mark_addr     (read_addr_s3),
      .mark_poison   (mark_poison_s3),
      .mark_stomp    (mark_stomp_s3)
  );

  // packet queues
  // Lookups are keyed by registered flows. An activated flow other than the released one is an
  // idle flow activated by its arrival, so its queue holds just the appended packet.
  assign lookup_flow_s2[LOOKUP_AHEAD]   = alist_fbuf_ahead_flow_s2;
  assign lookup_flow_s2[LOOKUP_RELEASE] = ebrr_fbuf_release_flow_s2;
  assign lookup_flow_s2[LOOKUP_SERVICE] = read_flow_s3;

  ro_fbuf_pq u_pq (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(sched_fbuf_append_valid_s2),
      .append      (sched_fbuf_append_s2),
      .pop_valid   (sched_fbuf_pop_valid_s2),
      .pop_flow    (sched_fbuf_pop_flow_s2),
      .pop_queue   (alist_fbuf_dequeue_head_s2),
      .pop_appended(alist_fbuf_dequeue_appended_s2),
      .pop_head    (grant_s2),
      .pop_last    (fbuf_sched_pop_last_s2),
      .lookup_flow (lookup_flow_s2),
      .lookup_queue(lookup_queue_s2)
  );

  assign fbuf_alist_ahead_head_s2 = lookup_queue_s2[LOOKUP_AHEAD];

  always_comb begin
    fbuf_alist_activate_head_s2 = '{
        head_addr: sched_fbuf_append_s2.head_addr,
        single: sched_fbuf_append_s2.single,
        empty: 1'b1,
        one: 1'b0
    };
    if (ebrr_fbuf_activate_flow_s2 == ebrr_fbuf_release_flow_s2) begin
      fbuf_alist_activate_head_s2 = lookup_queue_s2[LOOKUP_RELEASE];
    end
  end

  assign fbuf_alist_requeue_head_s2 = ebrr_fbuf_requeue_flow_s2 == ebrr_fbuf_release_flow_s2 ?
                                      lookup_queue_s2[LOOKUP_RELEASE] :
                                      lookup_queue_s2[LOOKUP_SERVICE];

  assign grant_valid_s2 = sched_fbuf_pop_valid_s2;

  // read engine
  ro_fbuf_read u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_ok       (egr_fbuf_read_ok),
      .hold          (drain_full),
      .stall_stomp   (guard_fbuf_stall_stomp),
      .ecc_error_s4  (ecc_error_s4),
      .write_valid   (ing_fbuf_write_valid_s1),
      .write_addr    (write_addr_s1),
      .write_head    (ing_fbuf_write_s1.head),
      .write_tail    (ing_fbuf_write_s1.tail),
      .grant_valid   (grant_valid_s2),
      .grant         (grant_s2),
      .need          (fbuf_sched_need_s2),
      .issue         (read_issue_s3),
      .read          (ram_read_s3),
      .issue_addr    (read_addr_s3),
      .issue_flow    (read_flow_s3),
      .issue_head    (read_head_s3),
      .issue_last    (read_last_s3),
      .issue_added   (read_added_s3),
      .follow_addr   (follow_addr),
      .follow_valid  (follow_valid),
      .follow_next   (follow_next),
      .follow_is_last(follow_is_last),
      .stomp_next    (stomp_next_s4),
      .pkt_end_valid (read_pkt_end_valid_s3),
      .pkt_end       (read_pkt_end_s3),
      .read_count    (read_count),
      .rest_valid    (rest_valid),
      .rest_addr     (rest_addr),
      .rest_flow     (rest_flow),
      .abort_valid   (fbuf_ing_abort_valid),
      .abort_flow    (fbuf_ing_abort_flow),
      .starved       (fbuf_guard_starved)
  );

  assign fbuf_egr_read_issue_s3 = read_issue_s3;

  // the last flit read carries its marks into the packet end
  always_comb begin
    fbuf_pkt_end_valid_s3 = read_pkt_end_valid_s3;
    fbuf_pkt_end_s3 = read_pkt_end_s3;
    fbuf_pkt_end_s3.stomp = read_pkt_end_s3.stomp ||
        (ram_read_s3 && (mark_poison_s3 || mark_stomp_s3));
  end

  // drain engine
  ro_fbuf_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(rest_valid),
      .request_addr (rest_addr),
      .request_flow (rest_flow),
      .full         (drain_full),
      .link_addr    (drain_addr),
      .link_valid   (drain_link_valid),
      .link_next    (drain_link_next),
      .free_valid   (drain_free_valid),
      .free_addr    (drain_free_addr),
      .end_valid    (fbuf_drain_end_valid),
      .end_event    (fbuf_drain_end),
      .unreported   (drain_unreported)
  );

  assign fbuf_guard_read_count = read_count + drain_unreported;

  // check bytes sit above the data, byte k covers word k
  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_encode
    ro_secded_enc u_enc (
        .data (ing_fbuf_write_s1.data[word*WORD_W+:WORD_W]),
        .check(write_word_s1[DATA_W+word*ECC_W+:ECC_W])
    );
  end

  assign write_word_s1[DATA_W-1:0] = ing_fbuf_write_s1.data;

  // read pipeline
  assign read_info_s3 = '{
          addr: read_addr_s3,
          flow : read_flow_s3,
          head: read_head_s3,
          last: read_last_s3,
          stomp: mark_poison_s3 || mark_stomp_s3 || read_added_s3,
          added: read_added_s3
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s4 <= 1'b0;
    end else begin
      read_valid_s4 <= read_issue_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue_s3) begin
      read_info_s4 <= read_info_s3;
    end
  end

  assign read_bank_s4 = read_info_s4.addr[ADDR_W-1-:BANK_W];
  assign read_word_s4 = bank_rdata_s4[read_bank_s4];

  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_decode
    ro_secded_dec u_dec (
        .data          (read_word_s4[word*WORD_W+:WORD_W]),
        .check         (read_word_s4[DATA_W+word*ECC_W+:ECC_W]),
        .corrected_data(corrected_data_s4[word*WORD_W+:WORD_W]),
        .corrected     (word_corrected_s4[word]),
        .uncorrectable (word_uncorrectable_s4[word])
    );
  end

  assign ecc_corrected_s4 = read_valid_s4 && !read_info_s4.added && (|word_corrected_s4);
  assign ecc_uncorrectable_s4 = read_valid_s4 && !read_info_s4.added && (|word_uncorrectable_s4);

  // A double-bit error makes its flit the last unless the next flit was read right behind it,
  // which then takes the tail and stomp instead and the bad flit leaves as it is.
  assign last_s4 = read_info_s4.last || stomp_next_s4;
  assign ecc_error_s4 = ecc_uncorrectable_s4 && !last_s4;

  assign flit_s4 = '{
          data: read_info_s4.added ? '0 : corrected_data_s4,
          flow : read_info_s4.flow,
          head: read_info_s4.head,
          tail: last_s4 || (ecc_uncorrectable_s4 && !read_issue_s3),
          stomp: read_info_s4.stomp || stomp_next_s4 ||
                 (ecc_uncorrectable_s4 && (last_s4 || !read_issue_s3))
      };

  // a report for each kind of error found in the flit
  always_comb begin
    err_valid_s4[FBUF_REPORT_UNCORRECTABLE] = ecc_uncorrectable_s4;
    err_valid_s4[FBUF_REPORT_CORRECTED] = ecc_corrected_s4;
    err_s4[FBUF_REPORT_UNCORRECTABLE] = '{
        err_type: ERR_ECC_UNCORRECTABLE,
        flow : read_info_s4.flow,
        info: 16'(read_info_s4.addr)
    };
    err_s4[FBUF_REPORT_CORRECTED] = '{
        err_type: ERR_ECC_CORRECTED,
        flow : read_info_s4.flow,
        info: 16'(read_info_s4.addr)
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fbuf_egr_flit_valid_s5 <= 1'b0;
      fbuf_guard_err_valid <= '0;
      fbuf_events <= '0;
    end else begin
      fbuf_egr_flit_valid_s5 <= read_valid_s4;
      fbuf_guard_err_valid <= report_valid_s4;
      fbuf_events <= events_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s4) begin
      fbuf_egr_flit_s5 <= flit_s4;
    end
    for (int report = 0; report < NUM_FBUF_REPORTS; report++) begin
      if (report_valid_s4[report]) begin
        fbuf_guard_err[report] <= report_s4[report];
      end
    end
  end

  // data banks, the scrub takes a bank that neither the read nor the write uses
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    index_t bank_index;
    logic [RAM_W-1:0] bank_wdata;

    assign bank_write_s1[bank] = ing_fbuf_write_valid_s1 && (int'(write_bank_s1) == bank);
    assign bank_read_s3[bank] = ram_read_s3 && (int'(read_addr_s3[ADDR_W-1-:BANK_W]) == bank);
    assign bank_scrub_read[bank] = scrub_read && (int'(scrub_bank) == bank);
    assign bank_scrub_write[bank] = scrub_write && (int'(scrub_bank) == bank);

    always_comb begin
      bank_index = index_t'(scrub_addr_q);
      if (bank_write_s1[bank]) begin
        bank_index = index_t'(write_addr_s1);
      end else if (bank_read_s3[bank]) begin
        bank_index = index_t'(read_addr_s3);
      end
    end

    assign bank_wdata = bank_scrub_write[bank] ? scrub_write_word : write_word_s1;

    ro_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk(clk),
        .ce   (bank_write_s1[bank] || bank_read_s3[bank] || bank_scrub_read[bank] ||
               bank_scrub_write[bank]),
        .we(bank_write_s1[bank] || bank_scrub_write[bank]),
        .addr(bank_index),
        .wdata(bank_wdata),
        .rdata(bank_rdata_s4[bank])
    );
  end

  // scrub timer
  assign scrub_enable = cfg.scrub_interval != '0;

  always_comb begin
    scrub_timer_d = scrub_timer_q + 1'b1;
    scrub_due_d   = scrub_due_q && !(scrub_read || scrub_skip);
    if (scrub_timer_d >= cfg.scrub_interval) begin
      scrub_timer_d = '0;
      scrub_due_d   = 1'b1;
    end
    if (!scrub_enable) begin
      scrub_timer_d = '0;
      scrub_due_d   = 1'b0;
    end
  end

  assign scrub_timer_en = scrub_enable || scrub_timer_q != '0 || scrub_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer_q <= '0;
      scrub_due_q   <= 1'b0;
    end else if (scrub_timer_en) begin
      scrub_timer_q <= scrub_timer_d;
      scrub_due_q   <= scrub_due_d;
    end
  end

  // scrub walk
  // Free entries are passed over without a read, because their words may never have been written
  // and would raise false errors.
  assign scrub_bank = scrub_addr_q[ADDR_W-1-:BANK_W];
  assign scrub_bank_idle = !bank_read_s3[scrub_bank] && !bank_write_s1[scrub_bank];
  assign scrub_hit = (ram_read_s3 && read_addr_s3 == scrub_addr_q) ||
      (drain_free_valid && drain_free_addr == scrub_addr_q) ||
      (ing_fbuf_write_valid_s1 && write_addr_s1 == scrub_addr_q);
  assign scrub_stale_now = scrub_stale_q || scrub_hit;

  assign scrub_start = scrub_enable && scrub_due_q && scrub_state_q == SCRUB_IDLE &&
      !scrub_report_valid_q;
  assign scrub_skip = scrub_start && scrub_free;
  assign scrub_read = scrub_start && !scrub_free && scrub_bank_idle;

  assign scrub_read_word = bank_rdata_s4[scrub_bank];

  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_scrub_decode
    ro_secded_dec u_dec (
        .data          (scrub_read_word[word*WORD_W+:WORD_W]),
        .check         (scrub_read_word[DATA_W+word*ECC_W+:ECC_W]),
        .corrected_data(scrub_corrected_data[word*WORD_W+:WORD_W]),
        .corrected     (scrub_word_corrected[word]),
        .uncorrectable (scrub_word_uncorrectable[word])
    );
  end

  // a word with any uncorrectable part is left as it is
  assign scrub_uncorrectable = scrub_state_q == SCRUB_CHECK && (|scrub_word_uncorrectable);
  assign scrub_marked = scrub_marked_q[scrub_addr_q];
  assign scrub_corrected = scrub_state_q == SCRUB_CHECK && (|scrub_word_corrected) &&
      !scrub_uncorrectable;

  // write-back of the corrected word
  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_scrub_encode
    ro_secded_enc u_enc (
        .data (scrub_data_q[word*WORD_W+:WORD_W]),
        .check(scrub_write_word[DATA_W+word*ECC_W+:ECC_W])
    );
  end

  assign scrub_write_word[DATA_W-1:0] = scrub_data_q;
  assign scrub_write = scrub_state_q == SCRUB_WRITE && !scrub_stale_now && scrub_bank_idle;

  always_comb begin
    scrub_state_d = scrub_state_q;
    scrub_stale_d = scrub_stale_now;
    scrub_done = 1'b0;
    scrub_report_load = 1'b0;
    unique case (scrub_state_q)
      SCRUB_IDLE: begin
        scrub_done = scrub_skip;
        if (scrub_read) begin
          scrub_state_d = SCRUB_CHECK;
          scrub_stale_d = scrub_hit;
        end
      end
      SCRUB_CHECK: begin
        scrub_report_load = scrub_uncorrectable && !scrub_stale_now && !scrub_marked;
        if (scrub_corrected && !scrub_stale_now) begin
          scrub_state_d = SCRUB_WRITE;
        end else begin
          scrub_state_d = SCRUB_IDLE;
          scrub_done = 1'b1;
        end
      end
      SCRUB_WRITE: begin
        scrub_report_load = scrub_write;
        if (scrub_write || scrub_stale_now) begin
          scrub_state_d = SCRUB_IDLE;
          scrub_done = 1'b1;
        end
      end
      default: begin
        scrub_state_d = SCRUB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_stale_q <= 1'b0;
      scrub_addr_q  <= '0;
    end else begin
      scrub_state_q <= scrub_state_d;
      scrub_stale_q <= scrub_stale_d;
      if (scrub_done) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_state_q == SCRUB_CHECK) begin
      scrub_data_q <= scrub_corrected_data;
    end
  end

  // double-bit words already reported, until the intake writes the address again
  // The clear is taken a cycle late from registers, off the allocator's path. No check of that
  // address can fall in between, because the scrub never reads a bank in the cycle it is written.
  assign scrub_mark_set = scrub_report_load && scrub_state_q == SCRUB_CHECK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_clear_valid_q <= 1'b0;
      scrub_clear_addr_q  <= '0;
    end else begin
      scrub_clear_valid_q <= ing_fbuf_write_valid_s1;
      if (ing_fbuf_write_valid_s1) begin
        scrub_clear_addr_q <= write_addr_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_marked_q <= '0;
    end else begin
      if (scrub_mark_set) begin
        scrub_marked_q[scrub_addr_q] <= 1'b1;
      end
      if (scrub_clear_valid_q) begin
        scrub_marked_q[scrub_clear_addr_q] <= 1'b0;
      end
    end
  end

  // The scrub report waits for a cycle without a report of the read path, because the event
  // vector counts one correction per cycle. No scrub word is read while a report waits.
  assign scrub_report_send = scrub_report_valid_q && err_valid_s4 == '0;

  always_comb begin
    scrub_report_valid_d = scrub_report_valid_q;
    if (scrub_report_send) begin
      scrub_report_valid_d = 1'b0;
    end
    if (scrub_report_load) begin
      scrub_report_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_report_valid_q <= 1'b0;
    end else begin
      scrub_report_valid_q <= scrub_report_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_report_load) begin
      scrub_report_corrected_q <= scrub_state_q == SCRUB_WRITE;
      scrub_report_addr_q <= scrub_addr_q;
    end
  end

  // the scrub does not know the flow of a word, so its reports carry flow 0
  always_comb begin
    events_s4 = '0;
    events_s4.ecc_corrected = ecc_corrected_s4 || (scrub_report_send && scrub_report_corrected_q);
    events_s4.ecc_uncorrectable = ecc_uncorrectable_s4 ||
        (scrub_report_send && !scrub_report_corrected_q);
    report_valid_s4 = err_valid_s4;
    report_s4 = err_s4;
    if (scrub_report_send) begin
      report_valid_s4[FBUF_REPORT_UNCORRECTABLE] = 1'b1;
      report_s4[FBUF_REPORT_UNCORRECTABLE] = '{
          err_type: scrub_report_corrected_q ? ERR_ECC_CORRECTED : ERR_ECC_UNCORRECTABLE,
          flow : '0,
          info: 16'(scrub_report_addr_q)
      };
    end
  end

endmodule
