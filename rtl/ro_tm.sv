module ro_tm
  import ro_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  // crossbar
  input  logic                       xbar_valid,
  input  xbar_flit_t                 xbar_flit,
  output logic                       xbar_ready,
  output logic [NUM_FLOWS-1:0]       xbar_xoff,

  // link
  output logic                       link_valid,
  output link_flit_t                 link_flit,
  input  logic [CREDIT_RETURN_W-1:0] link_credit_return,
  input  logic                       ack_valid,
  input  link_ack_t                  ack,

  // registers
  input  logic [15:0]                paddr,
  input  logic                       psel,
  input  logic                       penable,
  input  logic                       pwrite,
  input  logic [31:0]                pwdata,
  input  logic [3:0]                 pstrb,
  input  logic [2:0]                 pprot,
  output logic [31:0]                prdata,
  output logic                       pready,
  output logic                       pslverr,

  output logic                       irq
);

  logic rst_sync_n;

  csr_cfg_t csr_cfg;

  tm_events_t ing_events;
  tm_events_t fbuf_events;
  tm_events_t sched_events;
  tm_events_t egr_events;
  tm_events_t guard_events;
  tm_events_t all_events;

  // ingress and buffer
  logic ing_fbuf_write_valid_s1;
  buf_write_t ing_fbuf_write_s1;
  addr_t fbuf_ing_write_addr_s1;
  logic fbuf_ing_write_stall_s1;
  count_t fbuf_free_count;
  logic ing_sched_lookup_valid_s1;
  flow_t ing_sched_lookup_flow_s1;
  logic ing_sched_arrival_valid_s2;
  arrival_t ing_sched_arrival_s2;
  logic ing_guard_pkt_in_valid_s1;
  pkt_in_t ing_guard_pkt_in_s1;
  count_t ing_guard_open_count;
  logic fbuf_ing_abort_valid;
  flow_t fbuf_ing_abort_flow;
  logic fbuf_drain_end_valid;
  pkt_in_t fbuf_drain_end;

  // scheduler and buffer
  logic sched_fbuf_append_valid_s2;
  pq_append_t sched_fbuf_append_s2;
  logic sched_fbuf_pop_valid_s2;
  flow_t sched_fbuf_pop_flow_s2;
  logic fbuf_sched_pop_last_s2;
  flow_t ebrr_alist_activate_flow_s2;
  flow_t ebrr_alist_requeue_flow_s2;
  flow_t ebrr_flowtab_release_flow_s2;
  flow_t alist_fbuf_ahead_flow_s2;
  queue_head_t fbuf_alist_ahead_head_s2;
  queue_head_t fbuf_alist_activate_head_s2;
  queue_head_t fbuf_alist_requeue_head_s2;
  queue_head_t alist_fbuf_dequeue_head_s2;
  logic alist_fbuf_dequeue_appended_s2;
  logic fbuf_sched_need_s2;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  count_t fbuf_guard_read_count;
  logic fbuf_guard_starved;
  logic guard_fbuf_stall_stomp;

  // buffer and egress
  logic egr_fbuf_read_ok;
  logic fbuf_egr_read_issue_s3;
  logic fbuf_egr_flit_valid_s5;
  buf_flit_t fbuf_egr_flit_s5;

  // registers and scheduler tables
  logic csr_sched_quantum_write_valid;
  flow_t csr_sched_quantum_write_flow;
  quantum_t csr_sched_quantum_write_value;
  flow_t csr_sched_quantum_read_flow;
  quantum_t sched_csr_quantum_read_value;
  logic csr_sched_release_valid;
  flow_t csr_sched_release_flow;
  logic sched_csr_held_valid;
  flow_t sched_csr_held_flow;
  logic csr_ing_cap_write_valid;
  flow_t csr_ing_cap_write_flow;
  count_t csr_ing_cap_write_value;
  flow_t csr_ing_cap_read_flow;
  count_t ing_csr_cap_read_value;

  // error reports
  logic [NUM_ING_REPORTS-1:0] ing_guard_err_valid;
  err_report_t [NUM_ING_REPORTS-1:0] ing_guard_err;
  logic [NUM_FBUF_REPORTS-1:0] fbuf_guard_err_valid;
  err_report_t [NUM_FBUF_REPORTS-1:0] fbuf_guard_err;
  logic sched_guard_err_valid;
  err_report_t sched_guard_err;
  logic egr_guard_err_valid;
  err_report_t egr_guard_err;

  // error log
  logic guard_csr_log_valid;
  err_report_t guard_csr_log_entry;
  logic [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count;
  logic guard_csr_log_overflow;
  logic csr_guard_log_pop;
  logic csr_guard_log_clear_overflow;
  logic guard_csr_fatal_accounting;
  logic egr_csr_fatal_link;

  ro_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n)
  );

  ro_ingress u_ingress (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .cfg                       (csr_cfg),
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

  ro_fbuf u_fbuf (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .cfg                        (csr_cfg),
    .ing_fbuf_write_valid_s1    (ing_fbuf_write_valid_s1),
    .ing_fbuf_write_s1          (ing_fbuf_write_s1),
    .fbuf_ing_write_addr_s1     (fbuf_ing_write_addr_s1),
    .fbuf_ing_write_stall_s1    (fbuf_ing_write_stall_s1),
    .fbuf_free_count            (fbuf_free_count),
    .sched_fbuf_append_valid_s2 (sched_fbuf_append_valid_s2),
    .sched_fbuf_append_s2       (sched_fbuf_append_s2),
    .sched_fbuf_pop_valid_s2    (sched_fbuf_pop_valid_s2),
    .sched_fbuf_pop_flow_s2     (sched_fbuf_pop_flow_s2),
    .fbuf_sched_pop_last_s2     (fbuf_sched_pop_last_s2),
    .alist_fbuf_ahead_flow_s2   (alist_fbuf_ahead_flow_s2),
    .ebrr_fbuf_activate_flow_s2 (ebrr_alist_activate_flow_s2),
    .ebrr_fbuf_requeue_flow_s2  (ebrr_alist_requeue_flow_s2),
    .ebrr_fbuf_release_flow_s2  (ebrr_flowtab_release_flow_s2),
    .fbuf_alist_ahead_head_s2   (fbuf_alist_ahead_head_s2),
    .fbuf_alist_activate_head_s2(fbuf_alist_activate_head_s2),
    .fbuf_alist_requeue_head_s2 (fbuf_alist_requeue_head_s2),
    .alist_fbuf_dequeue_head_s2 (alist_fbuf_dequeue_head_s2),
    .alist_fbuf_dequeue_appended_s2(alist_fbuf_dequeue_appended_s2),
    .fbuf_sched_need_s2         (fbuf_sched_need_s2),
    .egr_fbuf_read_ok           (egr_fbuf_read_ok),
    .fbuf_egr_read_issue_s3     (fbuf_egr_read_issue_s3),
    .fbuf_pkt_end_valid_s3      (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3            (fbuf_pkt_end_s3),
    .fbuf_guard_read_count      (fbuf_guard_read_count),
    .fbuf_ing_abort_valid       (fbuf_ing_abort_valid),
    .fbuf_ing_abort_flow        (fbuf_ing_abort_flow),
    .fbuf_drain_end_valid       (fbuf_drain_end_valid),
    .fbuf_drain_end             (fbuf_drain_end),
    .fbuf_guard_starved         (fbuf_guard_starved),
    .guard_fbuf_stall_stomp     (guard_fbuf_stall_stomp),
    .fbuf_egr_flit_valid_s5     (fbuf_egr_flit_valid_s5),
    .fbuf_egr_flit_s5           (fbuf_egr_flit_s5),
    .fbuf_guard_err_valid       (fbuf_guard_err_valid),
    .fbuf_guard_err             (fbuf_guard_err),
    .fbuf_events                (fbuf_events)
  );

  // scheduler: ro_ebrr with its tables ro_flowtab and ro_alist
  logic                 flowtab_ebrr_arrival_fresh_s2;
  round_t               flowtab_ebrr_arrival_ec_s2;
  logic                 flowtab_ebrr_arrival_parity_error_s2;
  logic                 ebrr_flowtab_activate_valid_s2;
  flow_t                ebrr_flowtab_activate_flow_s2;
  logic                 ebrr_flowtab_charge_valid_s2;
  flow_t                ebrr_flowtab_charge_flow_s2;
  credit_t              ebrr_flowtab_charge_credit_s2;
  round_t               ebrr_flowtab_charge_ec_s2;
  logic                 ebrr_flowtab_release_valid_s2;
  logic                 ebrr_flowtab_release_queued_s2;
  logic                 ebrr_flowtab_select_valid_s2;
  flow_t                ebrr_flowtab_select_flow_s2;
  credit_t              flowtab_ebrr_select_credit_s3;
  quantum_t             flowtab_ebrr_select_phi_s3;
  logic                 flowtab_ebrr_select_fresh_s3;
  logic                 flowtab_ebrr_select_parity_error_s3;
  logic                 flowtab_ebrr_select_phi_bad_s3;
  quantum_t             flowtab_ebrr_select_quantum_s3;
  round_t               ebrr_flowtab_round;
  logic [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle;
  logic                 flowtab_ebrr_sweep_parity_error;
  flow_t                flowtab_ebrr_sweep_flow;
  logic                 ebrr_alist_activate_valid_s2;
  list_t                ebrr_alist_activate_list_s2;
  logic                 ebrr_alist_requeue_valid_s2;
  list_t                ebrr_alist_requeue_list_s2;
  logic                 ebrr_alist_dequeue_valid_s2;
  list_t                ebrr_alist_dequeue_list_s2;
  logic                 ebrr_alist_requeue_first_s2;
  flow_t                alist_flowtab_head_flow_s2;
  logic                 alist_flowtab_head_selected_s2;
  flow_t                alist_ebrr_dequeue_flow_s2;
  logic [NUM_LISTS-1:0] alist_ebrr_occupied;
  logic                 flowtab_ebrr_repair_busy;
  flow_words_t          flowtab_ebrr_arrival_words_s2;
  flow_words_t          flowtab_ebrr_release_words_s2;
  logic                 ebrr_flowtab_release_pick_valid;
  flow_t                ebrr_flowtab_release_pick_flow;
  flow_words_t          ebrr_alist_activate_words_s2;
  flow_words_t          ebrr_alist_requeue_words_s2;
  logic [NUM_LISTS-1:0] ebrr_alist_requeue_ahead_s2;
  flow_t                alist_flowtab_ahead_flow_s2;
  flow_words_t          flowtab_alist_ahead_words_s2;
  credit_t              flowtab_alist_held_credit;
  flow_words_t          alist_flowtab_select_words_s2;

  ro_ebrr u_ebrr (
    .clk                                 (clk),
    .rst_n                               (rst_sync_n),
    .cfg                                 (csr_cfg),
    .ing_sched_lookup_valid_s1           (ing_sched_lookup_valid_s1),
    .ing_sched_lookup_flow_s1            (ing_sched_lookup_flow_s1),
    .ing_sched_arrival_valid_s2          (ing_sched_arrival_valid_s2),
    .ing_sched_arrival_s2                (ing_sched_arrival_s2),
    .sched_fbuf_append_valid_s2          (sched_fbuf_append_valid_s2),
    .sched_fbuf_append_s2                (sched_fbuf_append_s2),
    .sched_fbuf_pop_valid_s2             (sched_fbuf_pop_valid_s2),
    .sched_fbuf_pop_flow_s2              (sched_fbuf_pop_flow_s2),
    .fbuf_sched_pop_last_s2              (fbuf_sched_pop_last_s2),
    .fbuf_sched_need_s2                  (fbuf_sched_need_s2),
    .fbuf_pkt_end_valid_s3               (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3                     (fbuf_pkt_end_s3),
    .flowtab_ebrr_arrival_fresh_s2       (flowtab_ebrr_arrival_fresh_s2),
    .flowtab_ebrr_arrival_ec_s2          (flowtab_ebrr_arrival_ec_s2),
    .flowtab_ebrr_arrival_parity_error_s2(flowtab_ebrr_arrival_parity_error_s2),
    .ebrr_flowtab_activate_valid_s2      (ebrr_flowtab_activate_valid_s2),
    .ebrr_flowtab_activate_flow_s2       (ebrr_flowtab_activate_flow_s2),
    .ebrr_flowtab_charge_valid_s2        (ebrr_flowtab_charge_valid_s2),
    .ebrr_flowtab_charge_flow_s2         (ebrr_flowtab_charge_flow_s2),
    .ebrr_flowtab_charge_credit_s2       (ebrr_flowtab_charge_credit_s2),
    .ebrr_flowtab_charge_ec_s2           (ebrr_flowtab_charge_ec_s2),
    .ebrr_flowtab_release_valid_s2       (ebrr_flowtab_release_valid_s2),
    .ebrr_flowtab_release_flow_s2        (ebrr_flowtab_release_flow_s2),
    .ebrr_flowtab_release_queued_s2      (ebrr_flowtab_release_queued_s2),
    .ebrr_flowtab_select_valid_s2        (ebrr_flowtab_select_valid_s2),
    .ebrr_flowtab_select_flow_s2         (ebrr_flowtab_select_flow_s2),
    .flowtab_ebrr_select_credit_s3       (flowtab_ebrr_select_credit_s3),
    .flowtab_ebrr_select_phi_s3          (flowtab_ebrr_select_phi_s3),
    .flowtab_ebrr_select_fresh_s3        (flowtab_ebrr_select_fresh_s3),
    .flowtab_ebrr_select_parity_error_s3 (flowtab_ebrr_select_parity_error_s3),
    .flowtab_ebrr_select_phi_bad_s3      (flowtab_ebrr_select_phi_bad_s3),
    .flowtab_ebrr_select_quantum_s3      (flowtab_ebrr_select_quantum_s3),
    .flowtab_ebrr_repair_busy            (flowtab_ebrr_repair_busy),
    .flowtab_ebrr_arrival_words_s2       (flowtab_ebrr_arrival_words_s2),
    .flowtab_ebrr_release_words_s2       (flowtab_ebrr_release_words_s2),
    .ebrr_flowtab_release_pick_valid     (ebrr_flowtab_release_pick_valid),
    .ebrr_flowtab_release_pick_flow      (ebrr_flowtab_release_pick_flow),
    .ebrr_flowtab_round                  (ebrr_flowtab_round),
    .ebrr_flowtab_flow_idle              (ebrr_flowtab_flow_idle),
    .flowtab_ebrr_sweep_parity_error     (flowtab_ebrr_sweep_parity_error),
    .flowtab_ebrr_sweep_flow             (flowtab_ebrr_sweep_flow),
    .ebrr_alist_activate_valid_s2        (ebrr_alist_activate_valid_s2),
    .ebrr_alist_activate_flow_s2         (ebrr_alist_activate_flow_s2),
    .ebrr_alist_activate_list_s2         (ebrr_alist_activate_list_s2),
    .ebrr_alist_activate_words_s2        (ebrr_alist_activate_words_s2),
    .ebrr_alist_requeue_valid_s2         (ebrr_alist_requeue_valid_s2),
    .ebrr_alist_requeue_flow_s2          (ebrr_alist_requeue_flow_s2),
    .ebrr_alist_requeue_list_s2          (ebrr_alist_requeue_list_s2),
    .ebrr_alist_requeue_words_s2         (ebrr_alist_requeue_words_s2),
    .ebrr_alist_requeue_ahead_s2         (ebrr_alist_requeue_ahead_s2),
    .ebrr_alist_dequeue_valid_s2         (ebrr_alist_dequeue_valid_s2),
    .ebrr_alist_dequeue_list_s2          (ebrr_alist_dequeue_list_s2),
    .ebrr_alist_requeue_first_s2         (ebrr_alist_requeue_first_s2),
    .alist_ebrr_dequeue_flow_s2          (alist_ebrr_dequeue_flow_s2),
    .alist_ebrr_occupied                 (alist_ebrr_occupied),
    .csr_sched_release_valid             (csr_sched_release_valid),
    .csr_sched_release_flow              (csr_sched_release_flow),
    .sched_csr_held_valid                (sched_csr_held_valid),
    .sched_csr_held_flow                 (sched_csr_held_flow),
    .sched_guard_err_valid               (sched_guard_err_valid),
    .sched_guard_err                     (sched_guard_err),
    .sched_events                        (sched_events)
  );

  ro_flowtab u_flowtab (
    .clk                                 (clk),
    .rst_n                               (rst_sync_n),
    .ing_sched_lookup_valid_s1           (ing_sched_lookup_valid_s1),
    .ing_sched_lookup_flow_s1            (ing_sched_lookup_flow_s1),
    .flowtab_ebrr_arrival_fresh_s2       (flowtab_ebrr_arrival_fresh_s2),
    .flowtab_ebrr_arrival_ec_s2          (flowtab_ebrr_arrival_ec_s2),
    .flowtab_ebrr_arrival_parity_error_s2(flowtab_ebrr_arrival_parity_error_s2),
    .ebrr_flowtab_activate_valid_s2      (ebrr_flowtab_activate_valid_s2),
    .ebrr_flowtab_activate_flow_s2       (ebrr_flowtab_activate_flow_s2),
    .ebrr_flowtab_charge_valid_s2        (ebrr_flowtab_charge_valid_s2),
    .ebrr_flowtab_charge_flow_s2         (ebrr_flowtab_charge_flow_s2),
    .ebrr_flowtab_charge_credit_s2       (ebrr_flowtab_charge_credit_s2),
    .ebrr_flowtab_charge_ec_s2           (ebrr_flowtab_charge_ec_s2),
    .ebrr_flowtab_release_valid_s2       (ebrr_flowtab_release_valid_s2),
    .ebrr_flowtab_release_flow_s2        (ebrr_flowtab_release_flow_s2),
    .ebrr_flowtab_release_queued_s2      (ebrr_flowtab_release_queued_s2),
    .ebrr_flowtab_select_valid_s2        (ebrr_flowtab_select_valid_s2),
    .ebrr_flowtab_select_flow_s2         (ebrr_flowtab_select_flow_s2),
    .alist_flowtab_head_flow_s2          (alist_flowtab_head_flow_s2),
    .alist_flowtab_head_selected_s2      (alist_flowtab_head_selected_s2),
    .alist_flowtab_select_words_s2       (alist_flowtab_select_words_s2),
    .alist_flowtab_ahead_flow_s2         (alist_flowtab_ahead_flow_s2),
    .flowtab_alist_ahead_words_s2        (flowtab_alist_ahead_words_s2),
    .flowtab_alist_held_credit           (flowtab_alist_held_credit),
    .flowtab_ebrr_arrival_words_s2       (flowtab_ebrr_arrival_words_s2),
    .ebrr_flowtab_release_pick_valid     (ebrr_flowtab_release_pick_valid),
    .ebrr_flowtab_release_pick_flow      (ebrr_flowtab_release_pick_flow),
    .flowtab_ebrr_release_words_s2       (flowtab_ebrr_release_words_s2),
    .flowtab_ebrr_repair_busy            (flowtab_ebrr_repair_busy),
    .flowtab_ebrr_select_credit_s3       (flowtab_ebrr_select_credit_s3),
    .flowtab_ebrr_select_phi_s3          (flowtab_ebrr_select_phi_s3),
    .flowtab_ebrr_select_fresh_s3        (flowtab_ebrr_select_fresh_s3),
    .flowtab_ebrr_select_parity_error_s3 (flowtab_ebrr_select_parity_error_s3),
    .flowtab_ebrr_select_phi_bad_s3      (flowtab_ebrr_select_phi_bad_s3),
    .flowtab_ebrr_select_quantum_s3      (flowtab_ebrr_select_quantum_s3),
    .ebrr_flowtab_round                  (ebrr_flowtab_round),
    .ebrr_flowtab_flow_idle              (ebrr_flowtab_flow_idle),
    .flowtab_ebrr_sweep_parity_error     (flowtab_ebrr_sweep_parity_error),
    .flowtab_ebrr_sweep_flow             (flowtab_ebrr_sweep_flow),
    .csr_sched_quantum_write_valid       (csr_sched_quantum_write_valid),
    .csr_sched_quantum_write_flow        (csr_sched_quantum_write_flow),
    .csr_sched_quantum_write_value       (csr_sched_quantum_write_value),
    .csr_sched_quantum_read_flow         (csr_sched_quantum_read_flow),
    .sched_csr_quantum_read_value        (sched_csr_quantum_read_value)
  );

  ro_alist u_alist (
    .clk                         (clk),
    .rst_n                       (rst_sync_n),
    .ebrr_alist_activate_valid_s2(ebrr_alist_activate_valid_s2),
    .ebrr_alist_activate_flow_s2 (ebrr_alist_activate_flow_s2),
    .ebrr_alist_activate_list_s2 (ebrr_alist_activate_list_s2),
    .ebrr_alist_requeue_valid_s2 (ebrr_alist_requeue_valid_s2),
    .ebrr_alist_requeue_flow_s2  (ebrr_alist_requeue_flow_s2),
    .ebrr_alist_requeue_list_s2  (ebrr_alist_requeue_list_s2),
    .ebrr_alist_requeue_ahead_s2 (ebrr_alist_requeue_ahead_s2),
    .ebrr_alist_dequeue_valid_s2 (ebrr_alist_dequeue_valid_s2),
    .ebrr_alist_dequeue_list_s2  (ebrr_alist_dequeue_list_s2),
    .ebrr_alist_round_list       (ebrr_flowtab_round[LIST_W-1:0]),
    .ebrr_alist_requeue_first_s2(ebrr_alist_requeue_first_s2),
    .alist_ebrr_dequeue_flow_s2  (alist_ebrr_dequeue_flow_s2),
    .alist_flowtab_head_flow_s2  (alist_flowtab_head_flow_s2),
    .alist_flowtab_head_selected_s2(alist_flowtab_head_selected_s2),
    .alist_ebrr_occupied         (alist_ebrr_occupied),
    .ebrr_alist_append_valid_s2  (sched_fbuf_append_valid_s2),
    .ebrr_alist_append_flow_s2   (sched_fbuf_append_s2.flow),
    .alist_fbuf_ahead_flow_s2    (alist_fbuf_ahead_flow_s2),
    .fbuf_alist_ahead_head_s2    (fbuf_alist_ahead_head_s2),
    .fbuf_alist_activate_head_s2 (fbuf_alist_activate_head_s2),
    .fbuf_alist_requeue_head_s2  (fbuf_alist_requeue_head_s2),
    .alist_fbuf_dequeue_head_s2  (alist_fbuf_dequeue_head_s2),
    .alist_fbuf_dequeue_appended_s2(alist_fbuf_dequeue_appended_s2),
    .ebrr_alist_activate_words_s2(ebrr_alist_activate_words_s2),
    .ebrr_alist_requeue_words_s2 (ebrr_alist_requeue_words_s2),
    .alist_flowtab_ahead_flow_s2 (alist_flowtab_ahead_flow_s2),
    .flowtab_alist_ahead_words_s2(flowtab_alist_ahead_words_s2),
    .flowtab_alist_held_credit   (flowtab_alist_held_credit),
    .alist_flowtab_select_words_s2(alist_flowtab_select_words_s2)
  );

  ro_egress u_egress (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .cfg                    (csr_cfg),
    .egr_fbuf_read_ok       (egr_fbuf_read_ok),
    .fbuf_egr_read_issue_s3 (fbuf_egr_read_issue_s3),
    .fbuf_egr_flit_valid_s5 (fbuf_egr_flit_valid_s5),
    .fbuf_egr_flit_s5       (fbuf_egr_flit_s5),
    .link_valid             (link_valid),
    .link_flit              (link_flit),
    .link_credit_return     (link_credit_return),
    .ack_valid              (ack_valid),
    .ack                    (ack),
    .egr_guard_err_valid    (egr_guard_err_valid),
    .egr_guard_err          (egr_guard_err),
    .egr_csr_fatal_link     (egr_csr_fatal_link),
    .egr_events             (egr_events)
  );

  ro_guard u_guard (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .cfg                          (csr_cfg),
    .fbuf_free_count              (fbuf_free_count),
    .fbuf_guard_read_count        (fbuf_guard_read_count),
    .ing_guard_open_count         (ing_guard_open_count),
    .ing_guard_pkt_in_valid_s1    (ing_guard_pkt_in_valid_s1),
    .ing_guard_pkt_in_s1          (ing_guard_pkt_in_s1),
    .fbuf_pkt_end_valid_s3        (fbuf_pkt_end_valid_s3),
    .fbuf_pkt_end_s3              (fbuf_pkt_end_s3),
    .fbuf_drain_end_valid         (fbuf_drain_end_valid),
    .fbuf_drain_end               (fbuf_drain_end),
    .fbuf_guard_starved           (fbuf_guard_starved),
    .guard_fbuf_stall_stomp       (guard_fbuf_stall_stomp),
    .ing_guard_err_valid          (ing_guard_err_valid),
    .ing_guard_err                (ing_guard_err),
    .fbuf_guard_err_valid         (fbuf_guard_err_valid),
    .fbuf_guard_err               (fbuf_guard_err),
    .sched_guard_err_valid        (sched_guard_err_valid),
    .sched_guard_err              (sched_guard_err),
    .egr_guard_err_valid          (egr_guard_err_valid),
    .egr_guard_err                (egr_guard_err),
    .guard_csr_log_valid          (guard_csr_log_valid),
    .guard_csr_log_entry          (guard_csr_log_entry),
    .guard_csr_log_count          (guard_csr_log_count),
    .guard_csr_log_overflow       (guard_csr_log_overflow),
    .csr_guard_log_pop            (csr_guard_log_pop),
    .csr_guard_log_clear_overflow (csr_guard_log_clear_overflow),
    .guard_csr_fatal_accounting   (guard_csr_fatal_accounting),
    .guard_events                 (guard_events)
  );

  assign all_events = ing_events | fbuf_events | sched_events | egr_events | guard_events;

  ro_csr u_csr (
    .clk                           (clk),
    .rst_n                         (rst_sync_n),
    .paddr                         (paddr),
    .psel                          (psel),
    .penable                       (penable),
    .pwrite                        (pwrite),
    .pwdata                        (pwdata),
    .pstrb                         (pstrb),
    .pprot                         (pprot),
    .prdata                        (prdata),
    .pready                        (pready),
    .pslverr                       (pslverr),
    .irq                           (irq),
    .cfg                           (csr_cfg),
    .events                        (all_events),
    .csr_sched_quantum_write_valid (csr_sched_quantum_write_valid),
    .csr_sched_quantum_write_flow  (csr_sched_quantum_write_flow),
    .csr_sched_quantum_write_value (csr_sched_quantum_write_value),
    .csr_sched_quantum_read_flow   (csr_sched_quantum_read_flow),
    .sched_csr_quantum_read_value  (sched_csr_quantum_read_value),
    .csr_ing_cap_write_valid       (csr_ing_cap_write_valid),
    .csr_ing_cap_write_flow        (csr_ing_cap_write_flow),
    .csr_ing_cap_write_value       (csr_ing_cap_write_value),
    .csr_ing_cap_read_flow         (csr_ing_cap_read_flow),
    .ing_csr_cap_read_value        (ing_csr_cap_read_value),
    .csr_sched_release_valid       (csr_sched_release_valid),
    .csr_sched_release_flow        (csr_sched_release_flow),
    .sched_csr_held_valid          (sched_csr_held_valid),
    .sched_csr_held_flow           (sched_csr_held_flow),
    .guard_csr_log_valid           (guard_csr_log_valid),
    .guard_csr_log_entry           (guard_csr_log_entry),
    .guard_csr_log_count           (guard_csr_log_count),
    .guard_csr_log_overflow        (guard_csr_log_overflow),
    .csr_guard_log_pop             (csr_guard_log_pop),
    .csr_guard_log_clear_overflow  (csr_guard_log_clear_overflow),
    .guard_csr_fatal_accounting    (guard_csr_fatal_accounting),
    .egr_csr_fatal_link            (egr_csr_fatal_link)
  );

endmodule
