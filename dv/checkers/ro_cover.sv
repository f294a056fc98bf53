module ro_cover
  import ro_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       rst_sync_n,
    input csr_cfg_t   cfg,
    input tm_events_t events,
    input tm_events_t egr_events,

    // ports of the block
    input logic                             xbar_valid,
    input logic                             xbar_ready,
    input logic                             link_valid,
    input link_flit_t                       link_flit,
    input logic       [CREDIT_RETURN_W-1:0] link_credit_return,
    input logic                             ack_valid,
    input link_ack_t                        ack,
    input logic       [               15:0] paddr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic       [               31:0] pwdata,
    input logic                             pready,

    // scheduler ports
    input logic                       ing_sched_arrival_valid_s2,
    input arrival_t                   ing_sched_arrival_s2,
    input logic                       flowtab_ebrr_arrival_fresh_s2,
    input round_t                     flowtab_ebrr_arrival_ec_s2,
    input logic                       ebrr_flowtab_activate_valid_s2,
    input flow_t                      ebrr_flowtab_activate_flow_s2,
    input logic                       ebrr_flowtab_charge_valid_s2,
    input flow_t                      ebrr_flowtab_charge_flow_s2,
    input round_t                     ebrr_flowtab_charge_ec_s2,
    input logic                       ebrr_flowtab_select_valid_s2,
    input flow_t                      ebrr_flowtab_select_flow_s2,
    input round_t                     ebrr_flowtab_round,
    input logic       [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle,
    input logic                       ebrr_alist_activate_valid_s2,
    input flow_t                      ebrr_alist_activate_flow_s2,
    input list_t                      ebrr_alist_activate_list_s2,
    input logic                       ebrr_alist_requeue_valid_s2,
    input flow_t                      ebrr_alist_requeue_flow_s2,
    input list_t                      ebrr_alist_requeue_list_s2,
    input logic                       ebrr_alist_dequeue_valid_s2,
    input list_t                      ebrr_alist_dequeue_list_s2,
    input logic       [NUM_LISTS-1:0] alist_ebrr_occupied,
    input logic                       sched_fbuf_append_valid_s2,
    input pq_append_t                 sched_fbuf_append_s2,
    input logic                       sched_fbuf_pop_valid_s2,
    input flow_t                      sched_fbuf_pop_flow_s2,
    input logic                       fbuf_pkt_end_valid_s3,
    input pkt_end_t                   fbuf_pkt_end_s3,
    input credit_t                    charge_credit_before_s2,
    input logic                       csr_sched_quantum_write_valid,
    input flow_t                      csr_sched_quantum_write_flow,
    input logic                       csr_sched_release_valid,
    input flow_t                      csr_sched_release_flow,
    input logic                       ebrr_flowtab_release_valid_s2,
    input flow_t                      ebrr_flowtab_release_flow_s2,

    // error log inputs
    input logic        [ NUM_ING_REPORTS-1:0] ing_guard_err_valid,
    input err_report_t [ NUM_ING_REPORTS-1:0] ing_guard_err,
    input logic        [NUM_FBUF_REPORTS-1:0] fbuf_guard_err_valid,
    input err_report_t [NUM_FBUF_REPORTS-1:0] fbuf_guard_err,
    input logic                               sched_guard_err_valid,
    input err_report_t                        sched_guard_err,
    input logic                               egr_guard_err_valid,
    input err_report_t                        egr_guard_err,
    input logic                               guard_csr_fatal_accounting,
    input logic                               csr_guard_log_pop,

    // link state
    input logic                     fbuf_egr_read_issue_s3,
    input logic [LINK_CREDIT_W-1:0] egress_credit_q,
    input logic [     WINDOW_W-1:0] egress_window_q,
    input seq_t                     egress_next_seq_q,
    input seq_t                     egress_oldest_seq_q,
    input logic                     egress_replay_active_q,
    input seq_t                     egress_replay_seq_q,
    input logic [      LIMIT_W-1:0] egress_timer_q
);

  localparam int TotalW = 32;
  localparam int ReadPipe = 2;
  localparam int NumTypes = 16;
  localparam int NumSources = NUM_ING_REPORTS + NUM_FBUF_REPORTS + 4;
  localparam logic [7:0] CounterPage = 8'h01;
  localparam logic [15:0] IrqStatusAddr = 16'h0010;
  // past half the range of RC the serial order of RC and EC turns, so only the sweep can tell
  localparam logic [TotalW-1:0] RoundSpan = TotalW'(1) << (RC_W - 1);

  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [TotalW-1:0] total_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_sync_n);

  // charge
  list_t charge_k_s2;
  logic  charge_counted_s2;

  assign charge_k_s2 = list_t'(ebrr_flowtab_charge_ec_s2 - ebrr_flowtab_round);
  assign charge_counted_s2 = ebrr_flowtab_charge_valid_s2 && !fbuf_pkt_end_s3.ecc_error;

  // rounds passed since reset and since each flow went idle
  round_t round_prev_q;
  total_t rounds_total_q;
  total_t idle_rounds_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] charged_q;
  total_t idle_span_s2;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      round_prev_q <= '0;
      rounds_total_q <= '0;
      charged_q <= '0;
    end else begin
      round_prev_q   <= ebrr_flowtab_round;
      rounds_total_q <= rounds_total_q + total_t'(round_t'(ebrr_flowtab_round - round_prev_q));
      if (ebrr_flowtab_charge_valid_s2) begin
        charged_q[ebrr_flowtab_charge_flow_s2] <= 1'b1;
      end
    end
  end

  // a flow goes idle only at a charge, so its last charge starts the idle span
  always_ff @(posedge clk) begin
    if (ebrr_flowtab_charge_valid_s2) begin
      idle_rounds_q[ebrr_flowtab_charge_flow_s2] <= rounds_total_q;
    end
  end

  assign idle_span_s2 = rounds_total_q - idle_rounds_q[ebrr_flowtab_activate_flow_s2];

  // quantum writes one cycle back
  logic  quantum_write_prev_q;
  flow_t quantum_flow_prev_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      quantum_write_prev_q <= 1'b0;
      quantum_flow_prev_q  <= '0;
    end else begin
      quantum_write_prev_q <= csr_sched_quantum_write_valid;
      quantum_flow_prev_q  <= csr_sched_quantum_write_flow;
    end
  end

  // reports to the error log, by type
  logic stall_report;
  logic accounting_prev_q;
  logic accounting_report;
  logic [NumTypes-1:0] reported;
  logic [NumSources-1:0] source_reports;

  assign stall_report = fbuf_pkt_end_valid_s3 && fbuf_pkt_end_s3.added;
  assign accounting_report = guard_csr_fatal_accounting && !accounting_prev_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      accounting_prev_q <= 1'b0;
    end else begin
      accounting_prev_q <= guard_csr_fatal_accounting;
    end
  end

  always_comb begin
    reported = '0;
    for (int report = 0; report < NUM_ING_REPORTS; report++) begin
      if (ing_guard_err_valid[report]) reported[ing_guard_err[report].err_type] = 1'b1;
    end
    for (int report = 0; report < NUM_FBUF_REPORTS; report++) begin
      if (fbuf_guard_err_valid[report]) reported[fbuf_guard_err[report].err_type] = 1'b1;
    end
    if (sched_guard_err_valid) reported[sched_guard_err.err_type] = 1'b1;
    if (egr_guard_err_valid) reported[egr_guard_err.err_type] = 1'b1;
    if (stall_report) reported[ERR_STALL] = 1'b1;
    if (accounting_report) reported[ERR_ACCOUNTING] = 1'b1;
  end

  assign source_reports = {
    ing_guard_err_valid,
    fbuf_guard_err_valid,
    sched_guard_err_valid,
    egr_guard_err_valid,
    stall_report,
    accounting_report
  };

  // APB writes as they complete
  logic apb_write_done;
  logic counter_write;
  logic [NUM_COUNTERS-1:0] counter_events;
  logic [NUM_IRQ-1:0] irq_events;

  assign apb_write_done = psel && penable && pready && pwrite;
  assign counter_write = apb_write_done && paddr[15:8] == CounterPage && paddr[1:0] == 2'b00 &&
                         int'(paddr[7:2]) < NUM_COUNTERS;
  assign counter_events = events;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_ECC_CORRECTED] = events.ecc_corrected;
    irq_events[IRQ_ECC_UNCORRECTABLE] = events.ecc_uncorrectable;
    irq_events[IRQ_INGRESS] = events.parity_error || events.overlength || events.missing_tail ||
        events.discard_headless || events.discard_xoff || events.discard_nospace;
    irq_events[IRQ_STALL] = events.stall_timeout;
    irq_events[IRQ_LINK] = events.nak || events.ack_damaged || events.replay_timeout;
    irq_events[IRQ_FLOWTAB] = events.flowtab_parity;
  end

  // acknowledges as the port takes them
  logic [ACK_CHECK_W-1:0] ack_expected_check;
  logic ack_good;
  seq_t ack_distance;
  seq_t sent_count;
  logic ack_advance;
  logic nak_accept;
  logic ack_taken;
  window_t acked_count;
  logic nak_start;
  logic timer_due;
  logic replay_starting;

  ro_crc8 #(
      .MESSAGE_W($bits(link_ack_t) - ACK_CHECK_W)
  ) u_ack_crc (
      .message({ack.nak, ack.seq}),
      .crc    (ack_expected_check)
  );

  assign ack_good = ack_valid && ack.check == ack_expected_check;
  assign ack_distance = ack.seq - egress_oldest_seq_q;
  assign sent_count = egress_next_seq_q - egress_oldest_seq_q;
  assign ack_advance = ack_good && !ack.nak && ack_distance < sent_count;
  assign nak_accept = ack_good && ack.nak && ack_distance <= sent_count;
  assign ack_taken = ack_advance || nak_accept;
  assign acked_count = window_t'(ack_distance) + window_t'(ack_advance);
  assign nak_start = nak_accept && ack.seq != egress_next_seq_q;
  assign timer_due = sent_count != '0 && !egress_replay_active_q && cfg.replay_timeout != '0 &&
                     egress_timer_q >= cfg.replay_timeout;
  assign replay_starting = nak_start || (timer_due && !ack_taken);

  // new flits read and not yet on the link
  logic [ReadPipe-1:0] read_pipe_q;
  logic new_in_flight;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[ReadPipe-2:0], fbuf_egr_read_issue_s3};
    end
  end

  assign new_in_flight = fbuf_egr_read_issue_s3 || (|read_pipe_q);

  // a packet open on the link
  logic link_open_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      link_open_q <= 1'b0;
    end else if (link_valid) begin
      link_open_q <= !link_flit.tail;
    end
  end

  // the first cycle with xbar_ready high after a reset, and traffic when the reset came
  logic ready_seen_q;
  logic busy_q;
  logic reset_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
    end else if (xbar_ready) begin
      ready_seen_q <= 1'b1;
    end
  end

  // sampled without reset so that it still holds the traffic of the cycle before
  always_ff @(posedge clk) begin
    if (rst_n) begin
      busy_q <= link_open_q || link_valid || xbar_valid;
    end
  end

  assign reset_open = rst_n && xbar_ready && !ready_seen_q;

  // held flows and the releases written for them, due two cycles after the write
  logic [NUM_FLOWS-1:0] held_q;
  logic [NUM_FLOWS-1:0] release_asked_q;
  logic [NUM_FLOWS-1:0] release_due_q;
  logic release_done_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      held_q <= '0;
      release_asked_q <= '0;
      release_due_q <= '0;
      release_done_q <= 1'b0;
    end else begin
      release_done_q <= ebrr_flowtab_release_valid_s2;
      release_due_q  <= release_due_q | release_asked_q;
      if (csr_sched_release_valid && held_q[csr_sched_release_flow]) begin
        release_asked_q[csr_sched_release_flow] <= 1'b1;
      end
      if (ebrr_flowtab_charge_valid_s2 && fbuf_pkt_end_s3.ecc_error && cfg.quarantine_hold) begin
        held_q[ebrr_flowtab_charge_flow_s2] <= 1'b1;
      end
      if (ebrr_flowtab_release_valid_s2) begin
        held_q[ebrr_flowtab_release_flow_s2] <= 1'b0;
        release_asked_q[ebrr_flowtab_release_flow_s2] <= 1'b0;
        release_due_q[ebrr_flowtab_release_flow_s2] <= 1'b0;
      end
    end
  end

  // lists by their distance from RC
  logic [NUM_LISTS-1:0] occupied_from_rc;

  assign occupied_from_rc = NUM_LISTS'({alist_ebrr_occupied, alist_ebrr_occupied} >>
                                       ebrr_flowtab_round[LIST_W-1:0]);

  // hits of the quarantine meetings, read by the tests that aim at them
  int release_postponed_hits;
  int ecc_end_far_hits;

  initial begin
    release_postponed_hits = 0;
    ecc_end_far_hits = 0;
  end

  // requirements' corner cases
  c_credit_zero :
  cover property (charge_counted_s2 && charge_credit_before_s2 == credit_t'(fbuf_pkt_end_s3.len));
  c_credit_long :
  cover property (charge_counted_s2 && charge_credit_before_s2 == credit_t'(1) &&
                  fbuf_pkt_end_s3.len == len_t'(MAX_PKT_LEN));
  c_wrap_fresh :
  cover property (ebrr_flowtab_activate_valid_s2 && flowtab_ebrr_arrival_fresh_s2 &&
                  charged_q[ebrr_flowtab_activate_flow_s2] && idle_span_s2 >= RoundSpan);
  c_round_debt_kept :
  cover property (ebrr_flowtab_activate_valid_s2 && !flowtab_ebrr_arrival_fresh_s2 &&
                  flowtab_ebrr_arrival_ec_s2 != ebrr_flowtab_round);
  c_quantum_backlog :
  cover property (csr_sched_quantum_write_valid &&
                  !ebrr_flowtab_flow_idle[csr_sched_quantum_write_flow]);
  c_stall_waiting :
  cover property (link_open_q && !link_valid && egress_credit_q == '0 &&
                  ebrr_flowtab_flow_idle == '0);

  // scheduler requests that meet
  c_meet_arrival_charge_list :
  cover property (ebrr_alist_activate_valid_s2 && ebrr_alist_requeue_valid_s2 &&
                  ebrr_alist_activate_list_s2 == ebrr_alist_requeue_list_s2 &&
                  ebrr_alist_activate_flow_s2 != ebrr_alist_requeue_flow_s2);
  c_meet_arrival_charged_flow :
  cover property (ing_sched_arrival_valid_s2 && ebrr_flowtab_charge_valid_s2 &&
                  ing_sched_arrival_s2.flow == ebrr_flowtab_charge_flow_s2);
  c_meet_arrival_select :
  cover property (ebrr_flowtab_activate_valid_s2 && ebrr_flowtab_select_valid_s2 &&
                  ebrr_flowtab_select_flow_s2 == ebrr_flowtab_activate_flow_s2);
  c_meet_charge_select :
  cover property (ebrr_flowtab_charge_valid_s2 && ebrr_alist_requeue_valid_s2 &&
                  ebrr_flowtab_select_valid_s2 &&
                  ebrr_flowtab_select_flow_s2 == ebrr_flowtab_charge_flow_s2 &&
                  !alist_ebrr_occupied[ebrr_flowtab_round[LIST_W-1:0]]);
  c_meet_append_pop :
  cover property (sched_fbuf_append_valid_s2 && sched_fbuf_pop_valid_s2 &&
                  sched_fbuf_append_s2.flow == sched_fbuf_pop_flow_s2);
  c_meet_quantum_activate :
  cover property (ebrr_flowtab_activate_valid_s2 &&
                  ((csr_sched_quantum_write_valid &&
                    csr_sched_quantum_write_flow == ebrr_flowtab_activate_flow_s2) ||
                   (quantum_write_prev_q && quantum_flow_prev_q == ebrr_flowtab_activate_flow_s2)));
  c_meet_counter_clear :
  cover property (counter_write && counter_events[NUM_COUNTERS-1-int'(paddr[7:2])]);
  c_meet_irq_clear :
  cover property (apb_write_done && paddr == IrqStatusAddr &&
                  (pwdata[NUM_IRQ-1:0] & irq_events) != '0);
  c_meet_log_pop :
  cover property (csr_guard_log_pop && source_reports != '0);
  c_meet_log_two :
  cover property ($countones(source_reports) >= 2);

  // quarantine meetings
  c_release_postponed :
  cover property (|release_due_q && !release_done_q && !ebrr_flowtab_release_valid_s2 &&
                  ebrr_alist_activate_valid_s2 && ebrr_alist_requeue_valid_s2)
    release_postponed_hits++;
  c_ecc_end_far_list :
  cover property (fbuf_pkt_end_valid_s3 && fbuf_pkt_end_s3.ecc_error && !read_pipe_q[0] &&
                  !ebrr_alist_activate_valid_s2 && ebrr_alist_requeue_valid_s2 &&
                  ebrr_alist_requeue_flow_s2 == ebrr_flowtab_charge_flow_s2 &&
                  ebrr_alist_requeue_list_s2 == ebrr_flowtab_round[LIST_W-1:0] &&
                  ebrr_flowtab_select_valid_s2 &&
                  ebrr_flowtab_select_flow_s2 == ebrr_flowtab_charge_flow_s2 &&
                  occupied_from_rc[1:0] == '0 && occupied_from_rc != '0)
    ecc_end_far_hits++;

  // link requests that meet
  c_link_ack_timer :
  cover property (ack_taken && timer_due);
  c_link_nak_reading :
  cover property (nak_start && !egress_replay_active_q && new_in_flight);
  c_link_nak_replay :
  cover property (nak_start && egress_replay_active_q);
  c_link_ack_past_replay :
  cover property (egress_replay_active_q && ack_taken &&
                  acked_count > window_t'(egress_replay_seq_q - egress_oldest_seq_q));
  c_link_nak_next_replay :
  cover property (nak_accept && ack.seq == egress_next_seq_q && egress_replay_active_q);
  c_link_window_full :
  cover property (replay_starting && egress_window_q == window_t'(REPLAY_DEPTH));
  c_link_credits_replay :
  cover property (egress_replay_active_q && egress_credit_q == '0);
  c_link_ack_credit_read :
  cover property (ack_taken && link_credit_return != '0 && fbuf_egr_read_issue_s3);

  // replay causes
  c_replay_nak :
  cover property (egr_events.replay && !egr_events.replay_timeout);
  c_replay_timer :
  cover property (egr_events.replay && egr_events.replay_timeout);

  // error log types
  c_error_parity :
  cover property (reported[ERR_PARITY]);
  c_error_overlength :
  cover property (reported[ERR_OVERLENGTH]);
  c_error_missing_tail :
  cover property (reported[ERR_MISSING_TAIL]);
  c_error_headless :
  cover property (reported[ERR_HEADLESS]);
  c_error_ecc_corrected :
  cover property (reported[ERR_ECC_CORRECTED]);
  c_error_ecc_uncorrectable :
  cover property (reported[ERR_ECC_UNCORRECTABLE]);
  c_error_flowtab_parity :
  cover property (reported[ERR_FLOWTAB_PARITY]);
  c_error_stall :
  cover property (reported[ERR_STALL]);
  c_error_ack_damaged :
  cover property (reported[ERR_ACK_DAMAGED]);
  c_error_nak :
  cover property (reported[ERR_NAK]);
  c_error_replay_timeout :
  cover property (reported[ERR_REPLAY_TIMEOUT]);
  c_error_nak_limit :
  cover property (reported[ERR_NAK_LIMIT]);
  c_error_accounting :
  cover property (reported[ERR_ACCOUNTING]);
  c_error_xoff_discard :
  cover property (reported[ERR_XOFF_DISCARD]);

  // first cycle after a reset, and a reset in mid-traffic
  c_reset_first_xbar :
  cover property (@(posedge clk) reset_open && xbar_valid && xbar_ready);
  c_reset_first_apb :
  cover property (@(posedge clk) reset_open && psel && !penable);
  c_reset_traffic :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && busy_q);

  // k of every charge, and each list served with and without an arrival into it
  logic served_arrival_s2;

  assign served_arrival_s2 = ebrr_alist_activate_valid_s2 &&
      ebrr_alist_activate_list_s2 == ebrr_alist_dequeue_list_s2;

  covergroup cg_charge_k @(posedge clk);
    cp_k: coverpoint charge_k_s2 iff (rst_sync_n && charge_counted_s2) {
      bins k[] = {[0 : NUM_LISTS - 1]};
    }
  endgroup

  covergroup cg_current_list @(posedge clk);
    cp_list: coverpoint ebrr_alist_dequeue_list_s2 iff (rst_sync_n && ebrr_alist_dequeue_valid_s2) {
      bins list[] = {[0 : NUM_LISTS - 1]};
    }
    cp_arrival: coverpoint served_arrival_s2 iff (rst_sync_n && ebrr_alist_dequeue_valid_s2) {
      bins arrival[] = {[0 : 1]};
    }
    x_list_arrival : cross cp_list, cp_arrival;
  endgroup

  cg_charge_k u_charge_k = new();
  cg_current_list u_current_list = new();

endmodule

bind ro_tm ro_cover u_cover (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .rst_sync_n                    (rst_sync_n),
    .cfg                           (csr_cfg),
    .events                        (all_events),
    .egr_events                    (egr_events),
    .xbar_valid                    (xbar_valid),
    .xbar_ready                    (xbar_ready),
    .link_valid                    (link_valid),
    .link_flit                     (link_flit),
    .link_credit_return            (link_credit_return),
    .ack_valid                     (ack_valid),
    .ack                           (ack),
    .paddr                         (paddr),
    .psel                          (psel),
    .penable                       (penable),
    .pwrite                        (pwrite),
    .pwdata                        (pwdata),
    .pready                        (pready),
    .ing_sched_arrival_valid_s2    (ing_sched_arrival_valid_s2),
    .ing_sched_arrival_s2          (ing_sched_arrival_s2),
    .flowtab_ebrr_arrival_fresh_s2 (flowtab_ebrr_arrival_fresh_s2),
    .flowtab_ebrr_arrival_ec_s2    (flowtab_ebrr_arrival_ec_s2),
    .ebrr_flowtab_activate_valid_s2(ebrr_flowtab_activate_valid_s2),
    .ebrr_flowtab_activate_flow_s2 (ebrr_flowtab_activate_flow_s2),
    .ebrr_flowtab_charge_valid_s2  (ebrr_flowtab_charge_valid_s2),
    .ebrr_flowtab_charge_flow_s2   (ebrr_flowtab_charge_flow_s2),
    .ebrr_flowtab_charge_ec_s2     (ebrr_flowtab_charge_ec_s2),
    .ebrr_flowtab_select_valid_s2  (ebrr_flowtab_select_valid_s2),
    .ebrr_flowtab_select_flow_s2   (ebrr_flowtab_select_flow_s2),
    .ebrr_flowtab_round            (ebrr_flowtab_round),
    .ebrr_flowtab_flow_idle        (ebrr_flowtab_flow_idle),
    .ebrr_alist_activate_valid_s2  (ebrr_alist_activate_valid_s2),
    .ebrr_alist_activate_flow_s2   (ebrr_alist_activate_flow_s2),
    .ebrr_alist_activate_list_s2   (ebrr_alist_activate_list_s2),
    .ebrr_alist_requeue_valid_s2   (ebrr_alist_requeue_valid_s2),
    .ebrr_alist_requeue_flow_s2    (ebrr_alist_requeue_flow_s2),
    .ebrr_alist_requeue_list_s2    (ebrr_alist_requeue_list_s2),
    .ebrr_alist_dequeue_valid_s2   (ebrr_alist_dequeue_valid_s2),
    .ebrr_alist_dequeue_list_s2    (ebrr_alist_dequeue_list_s2),
    .alist_ebrr_occupied           (alist_ebrr_occupied),
    .sched_fbuf_append_valid_s2    (sched_fbuf_append_valid_s2),
    .sched_fbuf_append_s2          (sched_fbuf_append_s2),
    .sched_fbuf_pop_valid_s2       (sched_fbuf_pop_valid_s2),
    .sched_fbuf_pop_flow_s2        (sched_fbuf_pop_flow_s2),
    .fbuf_pkt_end_valid_s3         (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3               (fbuf_pkt_end_s3),
    .charge_credit_before_s2       (u_ebrr.credit_s2),
    .csr_sched_quantum_write_valid (csr_sched_quantum_write_valid),
    .csr_sched_quantum_write_flow  (csr_sched_quantum_write_flow),
    .csr_sched_release_valid       (csr_sched_release_valid),
    .csr_sched_release_flow        (csr_sched_release_flow),
    .ebrr_flowtab_release_valid_s2 (ebrr_flowtab_release_valid_s2),
    .ebrr_flowtab_release_flow_s2  (ebrr_flowtab_release_flow_s2),
    .ing_guard_err_valid           (ing_guard_err_valid),
    .ing_guard_err                 (ing_guard_err),
    .fbuf_guard_err_valid          (fbuf_guard_err_valid),
    .fbuf_guard_err                (fbuf_guard_err),
    .sched_guard_err_valid         (sched_guard_err_valid),
    .sched_guard_err               (sched_guard_err),
    .egr_guard_err_valid           (egr_guard_err_valid),
    .egr_guard_err                 (egr_guard_err),
    .guard_csr_fatal_accounting    (guard_csr_fatal_accounting),
    .csr_guard_log_pop             (csr_guard_log_pop),
    .fbuf_egr_read_issue_s3        (fbuf_egr_read_issue_s3),
    .egress_credit_q               (u_egress.credit_q),
    .egress_window_q               (u_egress.window_q),
    .egress_next_seq_q             (u_egress.next_seq_q),
    .egress_oldest_seq_q           (u_egress.oldest_seq_q),
    .egress_replay_active_q        (u_egress.replay_active_q),
    .egress_replay_seq_q           (u_egress.replay_seq_q),
    .egress_timer_q                (u_egress.timer_q)
);
