module tb_sched;
  import ro_pkg::*;

  localparam int HalfPeriod = 5;
  localparam longint RoundSpan = longint'(1) << RC_W;
  localparam int MaxErrorsShown = 20;

  typedef struct {
    int flow;
    int len;
    int gap;
  } head_t;

  typedef struct {
    int flow;
    int credit;
    longint ec;
    longint rc;
  } charge_log_t;

  logic                        clk;
  logic                        rst_n;
  csr_cfg_t                    cfg;

  logic                        ing_sched_lookup_valid_s1;
  flow_t                       ing_sched_lookup_flow_s1;
  logic                        ing_sched_arrival_valid_s2;
  arrival_t                    ing_sched_arrival_s2;
  logic                        sched_fbuf_append_valid_s2;
  pq_append_t                  sched_fbuf_append_s2;
  logic                        sched_fbuf_pop_valid_s2;
  flow_t                       sched_fbuf_pop_flow_s2;
  logic                        fbuf_sched_pop_last_s2;
  logic                        fbuf_sched_need_s2;
  logic                        fbuf_pkt_end_valid_s3;
  pkt_end_t                    fbuf_pkt_end_s3;
  logic                        csr_sched_quantum_write_valid;
  flow_t                       csr_sched_quantum_write_flow;
  quantum_t                    csr_sched_quantum_write_value;
  flow_t                       csr_sched_quantum_read_flow;
  quantum_t                    sched_csr_quantum_read_value;
  logic                        sched_guard_err_valid;
  err_report_t                 sched_guard_err;
  tm_events_t                  sched_events;
  logic                        csr_sched_release_valid;
  flow_t                       csr_sched_release_flow;
  logic                        sched_csr_held_valid;
  flow_t                       sched_csr_held_flow;

  logic                        flowtab_ebrr_arrival_fresh_s2;
  round_t                      flowtab_ebrr_arrival_ec_s2;
  logic                        flowtab_ebrr_arrival_parity_error_s2;
  logic                        ebrr_flowtab_activate_valid_s2;
  flow_t                       ebrr_flowtab_activate_flow_s2;
  logic                        ebrr_flowtab_charge_valid_s2;
  flow_t                       ebrr_flowtab_charge_flow_s2;
  credit_t                     ebrr_flowtab_charge_credit_s2;
  round_t                      ebrr_flowtab_charge_ec_s2;
  logic                        ebrr_flowtab_release_valid_s2;
  flow_t                       ebrr_flowtab_release_flow_s2;
  logic                        ebrr_flowtab_release_queued_s2;
  logic                        ebrr_flowtab_select_valid_s2;
  flow_t                       ebrr_flowtab_select_flow_s2;
  credit_t                     flowtab_ebrr_select_credit_s3;
  quantum_t                    flowtab_ebrr_select_phi_s3;
  logic                        flowtab_ebrr_select_fresh_s3;
  logic                        flowtab_ebrr_select_parity_error_s3;
  logic                        flowtab_ebrr_select_phi_bad_s3;
  quantum_t                    flowtab_ebrr_select_quantum_s3;
  round_t                      ebrr_flowtab_round;
  logic        [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle;
  logic                        flowtab_ebrr_sweep_parity_error;
  flow_t                       flowtab_ebrr_sweep_flow;
  logic                        ebrr_alist_activate_valid_s2;
  flow_t                       ebrr_alist_activate_flow_s2;
  list_t                       ebrr_alist_activate_list_s2;
  logic                        ebrr_alist_requeue_valid_s2;
  flow_t                       ebrr_alist_requeue_flow_s2;
  list_t                       ebrr_alist_requeue_list_s2;
  logic                        ebrr_alist_dequeue_valid_s2;
  list_t                       ebrr_alist_dequeue_list_s2;
  logic                        ebrr_alist_requeue_first_s2;
  flow_t                       alist_flowtab_head_flow_s2;
  logic                        alist_flowtab_head_selected_s2;
  flow_t                       alist_ebrr_dequeue_flow_s2;
  logic        [NUM_LISTS-1:0] alist_ebrr_occupied;
  logic                        flowtab_ebrr_repair_busy;
  flow_words_t                 flowtab_ebrr_arrival_words_s2;
  flow_words_t                 flowtab_ebrr_release_words_s2;
  logic                        ebrr_flowtab_release_pick_valid;
  flow_t                       ebrr_flowtab_release_pick_flow;
  flow_words_t                 ebrr_alist_activate_words_s2;
  flow_words_t                 ebrr_alist_requeue_words_s2;
  logic        [NUM_LISTS-1:0] ebrr_alist_requeue_ahead_s2;
  flow_t                       alist_flowtab_ahead_flow_s2;
  flow_words_t                 flowtab_alist_ahead_words_s2;
  credit_t                     flowtab_alist_held_credit;
  flow_words_t                 alist_flowtab_select_words_s2;
  flow_t                       alist_fbuf_ahead_flow_s2;
  queue_head_t                 fbuf_alist_ahead_head_s2;
  queue_head_t                 fbuf_alist_activate_head_s2;
  queue_head_t                 fbuf_alist_requeue_head_s2;
  queue_head_t                 alist_fbuf_dequeue_head_s2;
  logic                        alist_fbuf_dequeue_appended_s2;

  ro_ebrr u_ebrr (
      .clk                                 (clk),
      .rst_n                               (rst_n),
      .cfg                                 (cfg),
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
      .rst_n                               (rst_n),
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
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ebrr_alist_activate_valid_s2  (ebrr_alist_activate_valid_s2),
      .ebrr_alist_activate_flow_s2   (ebrr_alist_activate_flow_s2),
      .ebrr_alist_activate_list_s2   (ebrr_alist_activate_list_s2),
      .ebrr_alist_requeue_valid_s2   (ebrr_alist_requeue_valid_s2),
      .ebrr_alist_requeue_flow_s2    (ebrr_alist_requeue_flow_s2),
      .ebrr_alist_requeue_list_s2    (ebrr_alist_requeue_list_s2),
      .ebrr_alist_requeue_ahead_s2   (ebrr_alist_requeue_ahead_s2),
      .ebrr_alist_dequeue_valid_s2   (ebrr_alist_dequeue_valid_s2),
      .ebrr_alist_dequeue_list_s2    (ebrr_alist_dequeue_list_s2),
      .ebrr_alist_round_list         (ebrr_flowtab_round[LIST_W-1:0]),
      .ebrr_alist_requeue_first_s2   (ebrr_alist_requeue_first_s2),
      .alist_ebrr_dequeue_flow_s2    (alist_ebrr_dequeue_flow_s2),
      .alist_flowtab_head_flow_s2    (alist_flowtab_head_flow_s2),
      .alist_flowtab_head_selected_s2(alist_flowtab_head_selected_s2),
      .alist_ebrr_occupied           (alist_ebrr_occupied),
      .ebrr_alist_append_valid_s2    (sched_fbuf_append_valid_s2),
      .ebrr_alist_append_flow_s2     (sched_fbuf_append_s2.flow),
      .alist_fbuf_ahead_flow_s2      (alist_fbuf_ahead_flow_s2),
      .fbuf_alist_ahead_head_s2      (fbuf_alist_ahead_head_s2),
      .fbuf_alist_activate_head_s2   (fbuf_alist_activate_head_s2),
      .fbuf_alist_requeue_head_s2    (fbuf_alist_requeue_head_s2),
      .alist_fbuf_dequeue_head_s2    (alist_fbuf_dequeue_head_s2),
      .alist_fbuf_dequeue_appended_s2(alist_fbuf_dequeue_appended_s2),
      .ebrr_alist_activate_words_s2  (ebrr_alist_activate_words_s2),
      .ebrr_alist_requeue_words_s2   (ebrr_alist_requeue_words_s2),
      .alist_flowtab_ahead_flow_s2   (alist_flowtab_ahead_flow_s2),
      .flowtab_alist_ahead_words_s2  (flowtab_alist_ahead_words_s2),
      .flowtab_alist_held_credit     (flowtab_alist_held_credit),
      .alist_flowtab_select_words_s2 (alist_flowtab_select_words_s2)
  );

  // stimulus and buffer model state
  head_t head_queue[$];
  int head_wait;
  logic s1_valid;
  head_t s1_head;
  logic s2_valid;
  head_t s2_head;
  int head_addr;
  int packet_queue[NUM_FLOWS][$];
  int packet_addr[NUM_FLOWS][$];
  logic engine_busy;
  int engine_flow;
  int engine_left;
  int engine_len;
  logic read_issue;
  logic read_tail;
  int read_ok_percent;
  int csr_pending_flow[$];
  int csr_pending_value[$];
  int release_queue[$];
  // flow whose next packet ends with a double-bit error, NUM_FLOWS for the next packet of any flow
  int ecc_flow;
  int ecc_len;
  logic engine_ecc;
  logic end_ecc;
  logic engine_phi_bad;
  logic end_phi_bad;
  // packet-end fields driven while the packet is still being read
  logic end_len_early;

  // timing marks of the directed cases, counted from the design's internals
  int flagged_select_hits;
  int ahead_activate_hits;
  int rewrite_select_hits;
  int release_requeue_hits;
  int release_tail_hits;
  logic activate_prev_valid;
  flow_t activate_prev_flow;
  logic rewrite_prev_valid;
  flow_t rewrite_prev_flow;

  // model of Figure 3 with the per-cycle step order
  int model_state[NUM_FLOWS];
  int model_credit[NUM_FLOWS];
  int model_phi[NUM_FLOWS];
  longint model_ec[NUM_FLOWS];
  logic model_seen[NUM_FLOWS];
  int model_backlog[NUM_FLOWS];
  int model_list[NUM_LISTS][$];
  longint model_rc;
  int model_service;
  logic model_request[NUM_FLOWS];
  logic model_phi_bad[NUM_FLOWS];
  longint model_request_cycle[NUM_FLOWS];
  int release_slack;
  int releases_applied;
  int release_arrival_meets;
  int ecc_ends;
  int config_now[NUM_FLOWS];
  int config_old[NUM_FLOWS];
  longint config_cycle[NUM_FLOWS];

  // results
  longint cycle;
  int errors;
  int pops;
  longint first_pop_cycle;
  longint last_pop_cycle;
  longint idle_need_cycles;
  int pop_order[$];
  charge_log_t charge_log[$];
  int fresh_log_flow[$];
  logic fresh_log_value[$];

  localparam int StateIdle = 0;
  localparam int StateQueued = 1;
  localparam int StateService = 2;
  localparam int StateHeld = 3;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // a full-size run takes about 480,000 cycles, so this only ends a hung or flooded run
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog: no end of test after 2000000 cycles");
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrorsShown) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int quantum_seen(int flow);
    return config_cycle[flow] <= cycle - 2 ? config_now[flow] : config_old[flow];
  endfunction

  function automatic void model_reset();
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      model_state[flow] = StateIdle;
      model_credit[flow] = 0;
      model_phi[flow] = 0;
      model_ec[flow] = 0;
      model_seen[flow] = 1'b0;
      model_backlog[flow] = 0;
      model_request[flow] = 1'b0;
      model_request_cycle[flow] = 0;
      model_phi_bad[flow] = 1'b0;
      config_now[flow] = QUANTUM_RESET;
      config_old[flow] = QUANTUM_RESET;
      config_cycle[flow] = -10;
    end
    for (int list = 0; list < NUM_LISTS; list++) begin
      model_list[list].delete();
    end
    model_rc = 0;
    model_service = -1;
  endfunction

  function automatic int list_of(longint round);
    return int'(round % NUM_LISTS);
  endfunction

  // one cycle of the model, returns the selected flow or -1
  function automatic int model_step(logic arrival, int arrival_flow, logic release_valid,
                                    int release_flow, logic charge, int charge_flow, int charge_len,
                                    logic charge_ecc, logic charge_phi_bad, logic need);
    int selected;
    selected = -1;

    // arrival
    if (arrival) begin
      model_backlog[arrival_flow]++;
      if (model_state[arrival_flow] == StateIdle) begin
        logic fresh;
        fresh = !model_seen[arrival_flow] || model_rc > model_ec[arrival_flow];
        model_phi[arrival_flow] = quantum_seen(arrival_flow);
        if (fresh) begin
          model_credit[arrival_flow] = model_phi[arrival_flow];
          model_ec[arrival_flow] = model_rc;
        end else if (model_credit[arrival_flow] > model_phi[arrival_flow]) begin
          model_credit[arrival_flow] = model_phi[arrival_flow];
        end
        model_seen[arrival_flow] = 1'b1;
        model_list[list_of(model_ec[arrival_flow])].push_back(arrival_flow);
        model_state[arrival_flow] = StateQueued;
        fresh_log_flow.push_back(arrival_flow);
        fresh_log_value.push_back(fresh);
      end
    end

    // release of a held flow
    if (release_valid) begin
      if (model_state[release_flow] != StateHeld || !model_request[release_flow]) begin
        fail($sformatf("release of flow %0d, which is not held with a release written", release_flow
             ));
      end else begin
        model_request[release_flow] = 1'b0;
        if (model_backlog[release_flow] > 0) begin
          model_credit[release_flow] = model_phi[release_flow];
          model_ec[release_flow] = model_rc;
          model_list[list_of(model_rc)].push_back(release_flow);
          model_state[release_flow] = StateQueued;
        end else begin
          model_seen[release_flow]  = 1'b0;
          model_state[release_flow] = StateIdle;
        end
      end
    end

    // charge
    if (charge) begin
      if (charge_flow != model_service) begin
        fail($sformatf("packet end of flow %0d, model serves %0d", charge_flow, model_service));
      end else if (charge_ecc || charge_phi_bad) begin
        if (charge_phi_bad) begin
          model_phi[charge_flow] = quantum_seen(charge_flow);
        end
        model_credit[charge_flow] = model_phi[charge_flow];
        model_ec[charge_flow] = model_rc;
        charge_log.push_back('{charge_flow, model_credit[charge_flow], model_ec[charge_flow],
                             model_rc});
        if (charge_ecc && cfg.quarantine_hold) begin
          model_state[charge_flow] = StateHeld;
        end else if (model_backlog[charge_flow] > 0) begin
          model_list[list_of(model_ec[charge_flow])].push_back(charge_flow);
          model_state[charge_flow] = StateQueued;
        end else begin
          model_state[charge_flow] = StateIdle;
        end
        model_service = -1;
      end else begin
        model_credit[charge_flow] -= charge_len;
        if (model_credit[charge_flow] < -(MAX_PKT_LEN - 1)) begin
          fail($sformatf("model credit %0d below the bound", model_credit[charge_flow]));
        end
        if (model_credit[charge_flow] <= 0) begin
          int rounds;
          rounds = 1 + (-model_credit[charge_flow]) / model_phi[charge_flow];
          if (rounds >= NUM_LISTS) begin
            fail($sformatf("model needs %0d rounds", rounds));
          end
          model_ec[charge_flow] = model_rc + rounds;
          model_credit[charge_flow] += rounds * model_phi[charge_flow];
        end
        charge_log.push_back('{charge_flow, model_credit[charge_flow], model_ec[charge_flow],
                             model_rc});
        if (model_backlog[charge_flow] > 0) begin
          model_list[list_of(model_ec[charge_flow])].push_back(charge_flow);
          model_state[charge_flow] = StateQueued;
        end else begin
          model_state[charge_flow] = StateIdle;
        end
        model_service = -1;
      end
    end

    // new round, only between packets
    if (model_service < 0 && model_list[list_of(model_rc)].size() == 0) begin
      for (int step = 1; step < NUM_LISTS; step++) begin
        if (model_list[list_of(model_rc+step)].size() != 0) begin
          model_rc += step;
          break;
        end
      end
    end

    // selection
    if (need && model_list[list_of(model_rc)].size() != 0) begin
      selected = model_list[list_of(model_rc)].pop_front();
      if (model_ec[selected] != model_rc) begin
        fail($sformatf(
             "model selects flow %0d with EC %0d in round %0d",
             selected,
             model_ec[selected],
             model_rc
             ));
      end
      model_backlog[selected]--;
      model_state[selected] = StateService;
      model_service = selected;
    end
    return selected;
  endfunction

  function automatic logic model_busy();
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (model_state[flow] != StateIdle || model_backlog[flow] != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic buffer_busy();
    if (engine_busy || s1_valid || s2_valid || head_queue.size() != 0) begin
      return 1'b1;
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (packet_queue[flow].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // packet queue of a flow as the buffer's lookup shows it, before this cycle's append and pop
  function automatic queue_head_t model_queue_head(flow_t flow);
    queue_head_t head;
    head = '0;
    head.empty = packet_queue[flow].size() == 0;
    head.one = packet_queue[flow].size() == 1;
    if (!head.empty) begin
      head.head_addr = addr_t'(packet_addr[flow][0]);
      head.single = packet_queue[flow][0] == 1;
    end else if (s2_valid) begin
      head.head_addr = ing_sched_arrival_s2.head_addr;
      head.single = ing_sched_arrival_s2.single;
    end
    return head;
  endfunction

  task automatic drive_lookups();
    fbuf_alist_ahead_head_s2 = model_queue_head(alist_fbuf_ahead_flow_s2);
    fbuf_alist_activate_head_s2 = model_queue_head(ebrr_alist_activate_flow_s2);
    fbuf_alist_requeue_head_s2 = model_queue_head(ebrr_alist_requeue_flow_s2);
  endtask

  // the list hands out the popped flow's queue state, which the buffer no longer looks up
  function automatic void check_dequeue_head(int flow);
    queue_head_t expected;
    logic appended;
    expected = model_queue_head(flow_t'(flow));
    appended = s2_valid && s2_head.flow == flow;
    if (alist_fbuf_dequeue_head_s2 !== expected || alist_fbuf_dequeue_appended_s2 !== appended) begin
      fail($sformatf(
           "pop of flow %0d with queue head %p appended %b, model %p appended %b",
           flow,
           alist_fbuf_dequeue_head_s2,
           alist_fbuf_dequeue_appended_s2,
           expected,
           appended
           ));
    end
  endfunction

  // inputs of one cycle, applied after the falling edge
  task automatic drive_cycle();
    s2_valid = s1_valid;
    s2_head  = s1_head;
    s1_valid = 1'b0;
    if (head_queue.size() != 0) begin
      if (head_wait < head_queue[0].gap) begin
        head_wait++;
      end else begin
        s1_head   = head_queue.pop_front();
        s1_valid  = 1'b1;
        head_wait = 0;
      end
    end

    ing_sched_lookup_valid_s1 = s1_valid;
    ing_sched_lookup_flow_s1 = s1_valid ? flow_t'(s1_head.flow) : '0;
    ing_sched_arrival_valid_s2 = s2_valid;
    ing_sched_arrival_s2 = '0;
    if (s2_valid) begin
      ing_sched_arrival_s2.flow = flow_t'(s2_head.flow);
      ing_sched_arrival_s2.head_addr = addr_t'(head_addr);
      ing_sched_arrival_s2.single = s2_head.len == 1;
      head_addr++;
    end

    read_issue = engine_busy && $urandom_range(99) < read_ok_percent;
    read_tail = read_issue && engine_left == 1;
    fbuf_sched_need_s2 = !engine_busy || read_tail;
    end_ecc = read_tail && engine_ecc;
    end_phi_bad = read_tail && engine_phi_bad;
    ecc_ends += int'(end_ecc);
    fbuf_pkt_end_valid_s3 = read_tail;
    fbuf_pkt_end_s3 = '0;
    if (read_tail) begin
      fbuf_pkt_end_s3.flow = flow_t'(engine_flow);
      fbuf_pkt_end_s3.len = len_t'(engine_len);
      fbuf_pkt_end_s3.stomp = end_ecc;
      fbuf_pkt_end_s3.ecc_error = end_ecc;
    end else if (end_len_early && engine_busy) begin
      fbuf_pkt_end_s3.flow = flow_t'(engine_flow);
      fbuf_pkt_end_s3.len = len_t'(engine_len);
    end

    csr_sched_release_valid = 1'b0;
    csr_sched_release_flow  = '0;
    if (release_queue.size() != 0) begin
      int flow;
      flow = release_queue.pop_front();
      csr_sched_release_valid = 1'b1;
      csr_sched_release_flow = flow_t'(flow);
      if (model_state[flow] == StateHeld && !model_request[flow]) begin
        model_request[flow] = 1'b1;
        model_request_cycle[flow] = cycle;
      end
    end
    fbuf_sched_pop_last_s2 = 1'b0;

    csr_sched_quantum_write_valid = 1'b0;
    csr_sched_quantum_write_flow = '0;
    csr_sched_quantum_write_value = '0;
    if (csr_pending_flow.size() != 0) begin
      int flow;
      flow = csr_pending_flow.pop_front();
      csr_sched_quantum_write_valid = 1'b1;
      csr_sched_quantum_write_flow = flow_t'(flow);
      csr_sched_quantum_write_value = quantum_t'(csr_pending_value[0]);
      config_old[flow] = config_now[flow];
      config_now[flow] = csr_pending_value.pop_front();
      config_cycle[flow] = cycle;
    end
  endtask

  // outputs of one cycle, taken just before the rising edge
  task automatic sample_cycle();
    int   expected;
    int   popped_len;
    int   activations;
    logic backlogged;

    if (sched_fbuf_append_valid_s2 !== s2_valid ||
        (s2_valid && sched_fbuf_append_s2.flow !== flow_t'(s2_head.flow))) begin
      fail("append does not follow the arrival");
    end
    if (sched_fbuf_pop_valid_s2 === 1'b1) begin
      check_dequeue_head(int'(sched_fbuf_pop_flow_s2));
    end
    if (s2_valid) begin
      packet_queue[s2_head.flow].push_back(s2_head.len);
      packet_addr[s2_head.flow].push_back(int'(ing_sched_arrival_s2.head_addr));
    end

    backlogged = 1'b0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      backlogged |= packet_queue[flow].size() != 0;
    end

    popped_len = 0;
    if (sched_fbuf_pop_valid_s2 === 1'b1) begin
      if (!fbuf_sched_need_s2) begin
        fail("pop without need");
      end
      if (packet_queue[sched_fbuf_pop_flow_s2].size() == 0) begin
        fail($sformatf("pop of the empty queue of flow %0d", sched_fbuf_pop_flow_s2));
      end else begin
        popped_len = packet_queue[sched_fbuf_pop_flow_s2].pop_front();
        void'(packet_addr[sched_fbuf_pop_flow_s2].pop_front());
        fbuf_sched_pop_last_s2 = packet_queue[sched_fbuf_pop_flow_s2].size() == 0;
      end
    end else if (sched_fbuf_pop_valid_s2 !== 1'b0) begin
      fail("pop valid unknown");
    end else if (fbuf_sched_need_s2 && backlogged && !engine_busy) begin
      idle_need_cycles++;
    end

    if (ebrr_flowtab_release_valid_s2 === 1'b1) begin
      int flow;
      int backlog;
      flow = int'(ebrr_flowtab_release_flow_s2);
      backlog = model_backlog[flow] + int'(s2_valid && s2_head.flow == flow);
      if (!model_request[flow]) begin
        fail($sformatf("flow %0d released without a release written", flow));
      end else if (cycle - model_request_cycle[flow] < 2 ||
                   cycle - model_request_cycle[flow] > 2 + release_slack) begin
        fail($sformatf(
             "flow %0d released %0d cycles after the write", flow, cycle - model_request_cycle[flow]
             ));
      end
      if (ebrr_flowtab_release_queued_s2 !== (backlog > 0)) begin
        fail($sformatf(
             "flow %0d released with queued %b, backlog %0d",
             flow,
             ebrr_flowtab_release_queued_s2,
             backlog
             ));
      end
      releases_applied++;
      release_arrival_meets += int'(s2_valid && s2_head.flow == flow);
    end else if (ebrr_flowtab_release_valid_s2 !== 1'b0) begin
      fail("release valid unknown");
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (model_request[flow] && cycle - model_request_cycle[flow] > 2 + release_slack) begin
        fail($sformatf("release of flow %0d not applied", flow));
        model_request_cycle[flow] = cycle;
      end
    end

    activations = fresh_log_flow.size();
    expected = model_step(
        s2_valid,
        s2_head.flow,
        ebrr_flowtab_release_valid_s2 === 1'b1,
        int'(ebrr_flowtab_release_flow_s2),
        read_tail,
        engine_flow,
        engine_len,
        end_ecc,
        end_phi_bad,
        fbuf_sched_need_s2
    );
    if (fresh_log_flow.size() != activations) begin
      if (ebrr_flowtab_activate_valid_s2 !== 1'b1) begin
        fail($sformatf("flow %0d not activated", s2_head.flow));
      end else if (flowtab_ebrr_arrival_fresh_s2 !== fresh_log_value[$]) begin
        fail($sformatf(
             "flow %0d activated with fresh %b, model %b",
             s2_head.flow,
             flowtab_ebrr_arrival_fresh_s2,
             fresh_log_value[$]
             ));
      end
    end else if (ebrr_flowtab_activate_valid_s2 !== 1'b0) begin
      fail("activation the model does not make");
    end

    if (expected >= 0 && (sched_fbuf_pop_valid_s2 !== 1'b1 ||
                          sched_fbuf_pop_flow_s2 !== flow_t'(expected))) begin
      fail($sformatf(
           "model selects flow %0d, design pop %b flow %0d",
           expected,
           sched_fbuf_pop_valid_s2,
           sched_fbuf_pop_flow_s2
           ));
    end else if (expected < 0 && sched_fbuf_pop_valid_s2 === 1'b1) begin
      fail($sformatf("design pops flow %0d, model selects none", sched_fbuf_pop_flow_s2));
    end

    if (read_tail) begin
      charge_log_t last;
      last = charge_log[$];
      if (int'(ebrr_flowtab_charge_credit_s2) != last.credit ||
          ebrr_flowtab_charge_ec_s2 != round_t'(last.ec)) begin
        fail($sformatf(
             "flow %0d charged to C %0d EC %0d, model C %0d EC %0d",
             engine_flow,
             ebrr_flowtab_charge_credit_s2,
             ebrr_flowtab_charge_ec_s2,
             last.credit,
             last.ec % RoundSpan
             ));
      end
    end

    if (sched_fbuf_pop_valid_s2 === 1'b1) begin
      pops++;
      if (first_pop_cycle < 0) begin
        first_pop_cycle = cycle;
      end
      last_pop_cycle = cycle;
      pop_order.push_back(int'(sched_fbuf_pop_flow_s2));
    end

    // read engine of the buffer model
    if (read_tail) begin
      engine_busy = 1'b0;
    end else if (read_issue) begin
      engine_left--;
    end
    if (sched_fbuf_pop_valid_s2 === 1'b1) begin
      engine_busy = 1'b1;
      engine_flow = int'(sched_fbuf_pop_flow_s2);
      engine_left = popped_len;
      engine_len = popped_len;
      engine_ecc = 1'b0;
      engine_phi_bad = model_phi_bad[engine_flow];
      model_phi_bad[engine_flow] = 1'b0;
      if (engine_flow == ecc_flow || ecc_flow == NUM_FLOWS) begin
        engine_ecc = 1'b1;
        engine_len = ecc_len < popped_len ? ecc_len : popped_len;
        engine_left = engine_len;
        ecc_flow = -1;
      end
    end
  endtask

  // Marks that a directed case reached the cycle it aims at. The release check holds in every
  // test, because a released flow always joins the list of RC.
  always @(posedge clk) begin
    if (rst_n) begin
      if (ebrr_flowtab_select_valid_s2 && ebrr_flowtab_charge_valid_s2 &&
          ebrr_flowtab_charge_flow_s2 != ebrr_flowtab_select_flow_s2 &&
          alist_flowtab_head_selected_s2 &&
          u_alist.head_words_q[u_alist.occupied_list].credit_held) begin
        flagged_select_hits++;
      end
      if (activate_prev_valid && alist_flowtab_ahead_flow_s2 == activate_prev_flow &&
          u_alist.ahead_pending_d) begin
        ahead_activate_hits++;
      end
      if (rewrite_prev_valid && ebrr_flowtab_select_valid_s2 &&
          ebrr_flowtab_select_flow_s2 == rewrite_prev_flow) begin
        rewrite_select_hits++;
      end
      if (ebrr_alist_requeue_valid_s2 && u_ebrr.release_by_requeue_s2) begin
        if (ebrr_alist_requeue_flow_s2 != ebrr_flowtab_release_flow_s2 ||
            ebrr_alist_requeue_list_s2 != ebrr_flowtab_round[LIST_W-1:0] ||
            ebrr_alist_requeue_ahead_s2 != NUM_LISTS'(1)) begin
          fail($sformatf("flow %0d released into list %0d one-hot %b, RC list %0d",
                         ebrr_flowtab_release_flow_s2, ebrr_alist_requeue_list_s2,
                         ebrr_alist_requeue_ahead_s2, ebrr_flowtab_round[LIST_W-1:0]));
        end
        if (fbuf_pkt_end_valid_s3) begin
          release_tail_hits++;
        end else if (u_ebrr.service_valid_q) begin
          release_requeue_hits++;
        end
      end
    end
    activate_prev_valid <= rst_n && ebrr_alist_activate_valid_s2;
    activate_prev_flow <= ebrr_alist_activate_flow_s2;
    rewrite_prev_valid <= rst_n && u_flowtab.repair_write;
    rewrite_prev_flow <= u_flowtab.repair_flow_q;
  end

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      drive_cycle();
      #1;
      drive_lookups();
      #(HalfPeriod - 2);
      sample_cycle();
      @(posedge clk);
      cycle++;
    end
  endtask

  // held flows are released so that their packets drain as well
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((buffer_busy() || model_busy()) && waited < limit) begin
      if (release_queue.size() == 0) begin
        for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (model_state[flow] == StateHeld && !model_request[flow]) begin
            release_queue.push_back(flow);
            release_slack = 4 * NUM_FLOWS;
            break;
          end
        end
      end
      run_cycles(1);
      waited++;
    end
    if (buffer_busy() || model_busy()) begin
      fail("traffic did not drain");
    end
    run_cycles(2);
    if (alist_ebrr_occupied !== '0) begin
      fail("active lists not empty after drain");
    end
  endtask

  task automatic start_test();
    rst_n = 1'b0;
    head_queue.delete();
    head_wait = 0;
    s1_valid = 1'b0;
    s2_valid = 1'b0;
    head_addr = 0;
    engine_busy = 1'b0;
    engine_flow = 0;
    engine_left = 0;
    engine_len = 0;
    read_ok_percent = 100;
    csr_pending_flow.delete();
    csr_pending_value.delete();
    release_queue.delete();
    ecc_flow = -1;
    ecc_len = 0;
    engine_ecc = 1'b0;
    end_ecc = 1'b0;
    engine_phi_bad = 1'b0;
    end_phi_bad = 1'b0;
    end_len_early = 1'b0;
    flagged_select_hits = 0;
    ahead_activate_hits = 0;
    rewrite_select_hits = 0;
    release_requeue_hits = 0;
    release_tail_hits = 0;
    release_slack = 0;
    releases_applied = 0;
    release_arrival_meets = 0;
    ecc_ends = 0;
    cfg = '0;
    csr_sched_release_valid = 1'b0;
    csr_sched_release_flow = '0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      packet_queue[flow].delete();
      packet_addr[flow].delete();
    end
    ing_sched_lookup_valid_s1 = 1'b0;
    ing_sched_lookup_flow_s1 = '0;
    ing_sched_arrival_valid_s2 = 1'b0;
    ing_sched_arrival_s2 = '0;
    fbuf_sched_need_s2 = 1'b0;
    fbuf_sched_pop_last_s2 = 1'b0;
    fbuf_alist_ahead_head_s2 = '0;
    fbuf_alist_activate_head_s2 = '0;
    fbuf_alist_requeue_head_s2 = '0;
    fbuf_pkt_end_valid_s3 = 1'b0;
    fbuf_pkt_end_s3 = '0;
    csr_sched_quantum_write_valid = 1'b0;
    csr_sched_quantum_write_flow = '0;
    csr_sched_quantum_write_value = '0;
    csr_sched_quantum_read_flow = '0;
    model_reset();
    pops = 0;
    first_pop_cycle = -1;
    last_pop_cycle = -1;
    idle_need_cycles = 0;
    pop_order.delete();
    charge_log.delete();
    fresh_log_flow.delete();
    fresh_log_value.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  function automatic void add_heads(int flow, int len, int count, int gap);
    for (int index = 0; index < count; index++) begin
      head_queue.push_back('{flow, len, index == 0 ? gap : 0});
    end
  endfunction

  function automatic void write_quantum(int flow, int value);
    csr_pending_flow.push_back(flow);
    csr_pending_value.push_back(value);
  endfunction

  function automatic int count_pops(int flow);
    int total;
    total = 0;
    foreach (pop_order[index]) begin
      total += int'(pop_order[index] == flow);
    end
    return total;
  endfunction

  function automatic int find_charge(int flow, int occurrence);
    int seen;
    seen = 0;
    foreach (charge_log[index]) begin
      if (charge_log[index].flow == flow) begin
        if (seen == occurrence) begin
          return index;
        end
        seen++;
      end
    end
    return -1;
  endfunction

  // directed tests

  task automatic test_lone_flow();
    int flow;
    flow = NUM_FLOWS - 3;
    add_heads(flow, 1, 300, 0);
    drain(2000);
    if (pops != 300) begin
      fail($sformatf("%0d of 300 packets selected", pops));
    end
    if (last_pop_cycle - first_pop_cycle != longint'(pops - 1)) begin
      fail($sformatf(
           "lone flow took %0d cycles for %0d packets", last_pop_cycle - first_pop_cycle + 1, pops
           ));
    end
    $display("MEASURE lone_flow packets %0d cycles %0d", pops,
             last_pop_cycle - first_pop_cycle + 1);
  endtask

  task automatic test_same_cycle();
    int first;
    int second;
    first  = 2 % NUM_FLOWS;
    second = (NUM_FLOWS - 1) % NUM_FLOWS;
    add_heads(first, 3, 1, 0);
    add_heads(first, 1, 1, 0);
    add_heads(second, 1, 1, 1);
    drain(200);
    if (pop_order.size() != 3 || pop_order[1] != second || pop_order[2] != first) begin
      fail($sformatf("order %p, arrival expected ahead of the re-enqueue", pop_order));
    end
  endtask

  // a flow arrives around the cycle in which the only flow of its list is selected
  task automatic test_empty_arrival();
    int busy;
    int waiting;
    int arriving;
    busy = 1 % NUM_FLOWS;
    waiting = 2 % NUM_FLOWS;
    arriving = 3 % NUM_FLOWS;
    for (int gap = 0; gap < 10; gap++) begin
      add_heads(busy, MAX_PKT_LEN, 1, 0);
      add_heads(waiting, 2, 2, 0);
      add_heads(arriving, 1, 2, gap);
      drain(400);
    end
  endtask

  // a flow charged back into the current round while another flow heads that list
  task automatic test_charge_current();
    int first;
    int second;
    first  = 4 % NUM_FLOWS;
    second = 5 % NUM_FLOWS;
    for (int gap = 0; gap < 8; gap++) begin
      add_heads(first, 2, 3, 0);
      add_heads(second, 1, 3, gap);
      add_heads(first, 1, 2, gap);
      drain(400);
    end
  endtask

  // a fresh flow's credit is taken in the cycle after its selection and held to the tail
  task automatic test_fresh_long();
    int flow;
    int index;
    flow = 6 % NUM_FLOWS;
    add_heads(flow, MAX_PKT_LEN, 1, 0);
    add_heads(flow, 2, 1, 3);
    drain(1000);
    index = find_charge(flow, 0);
    if (index < 0 || charge_log[index].credit > QUANTUM_RESET) begin
      fail("first charge of a fresh flow missing or above phi");
    end
  endtask

  task automatic test_credit_zero();
    int flow;
    int quantum;
    int index;
    flow = 3 % NUM_FLOWS;
    quantum = QUANTUM_MIN + 1;
    write_quantum(flow, quantum);
    run_cycles(4);
    add_heads(flow, quantum, 2, 0);
    add_heads(flow, 1, 1, 0);
    drain(2000);
    index = find_charge(flow, 0);
    if (index < 0 || charge_log[index].credit != quantum ||
        charge_log[index].ec != charge_log[index].rc + 1) begin
      fail("a packet of exactly phi flits must give C = phi in the next round");
    end
  endtask

  task automatic test_long_packet();
    int flow;
    int rounds;
    int index;
    flow = 4 % NUM_FLOWS;
    write_quantum(flow, QUANTUM_MIN);
    run_cycles(4);
    add_heads(flow, QUANTUM_MIN - 1, 1, 0);
    add_heads(flow, MAX_PKT_LEN, 1, 0);
    add_heads(flow, 1, 2, 0);
    drain(4000);
    rounds = 1 + (MAX_PKT_LEN - 1) / QUANTUM_MIN;
    index  = find_charge(flow, 0);
    if (index < 0 || charge_log[index].credit != 1) begin
      fail("first packet must leave C = 1");
    end
    index = find_charge(flow, 1);
    if (index < 0 || charge_log[index].ec != charge_log[index].rc + rounds ||
        charge_log[index].credit != 1 - MAX_PKT_LEN + rounds * QUANTUM_MIN) begin
      fail("long packet from C = 1 charged wrongly");
    end
  endtask

  // flows idle for a few rounds keep their debt, flows idle across a wrap start afresh
  task automatic test_wrap();
    int background;
    int debtor[3];
    int idle_cycles[3];
    logic fresh[3];
    background = 0;
    debtor = '{1, 2, 3};
    idle_cycles = '{
        2,
        20 * QUANTUM_MIN,
        RoundSpan < 4096 ? 3 * int'(RoundSpan) * QUANTUM_MIN : 60 * QUANTUM_MIN
    };
    if (NUM_FLOWS < 4) begin
      fail("wrap test needs four flows");
    end
    write_quantum(background, QUANTUM_MIN);
    for (int index = 0; index < 3; index++) begin
      write_quantum(debtor[index], QUANTUM_MIN + 1);
    end
    run_cycles(8);
    for (int index = 0; index < 3; index++) begin
      add_heads(debtor[index], QUANTUM_MIN + 2, 1, 0);
    end
    drain(1000);
    for (int index = 0; index < 3; index++) begin
      add_heads(background, 1, idle_cycles[index], 0);
      add_heads(debtor[index], 1, 1, 0);
      drain(int'(RoundSpan) * 64 + 4000);
      fresh[index] = 1'b0;
      foreach (fresh_log_flow[entry]) begin
        if (fresh_log_flow[entry] == debtor[index]) begin
          fresh[index] = fresh_log_value[entry];
        end
      end
      $display("MEASURE wrap idle %0d cycles fresh %0b round %0d", idle_cycles[index],
               fresh[index], model_rc);
    end
    if (fresh[0] != 1'b0) begin
      fail("flow reactivated within its round must keep its debt");
    end
    if (fresh[1] != 1'b1 || fresh[2] != 1'b1) begin
      fail("flow idle for many rounds must start afresh");
    end
  endtask

  task automatic test_quantum_rewrite();
    int flow;
    int other;
    int new_quantum;
    flow = 5 % NUM_FLOWS;
    other = 6 % NUM_FLOWS;
    new_quantum = QUANTUM_MIN + 1;
    for (int index = 0; index < 30; index++) begin
      add_heads(flow, 1 + index % MAX_PKT_LEN, 1, 0);
      add_heads(other, 1 + (index * 7) % MAX_PKT_LEN, 1, 0);
    end
    run_cycles(20);
    write_quantum(flow, new_quantum);
    run_cycles(3);
    csr_sched_quantum_read_flow = flow_t'(flow);
    #1;
    if (sched_csr_quantum_read_value !== quantum_t'(new_quantum)) begin
      fail("quantum read back");
    end
    drain(20000);
    if (model_phi[flow] != QUANTUM_RESET) begin
      fail("quantum changed while backlogged");
    end
    add_heads(flow, 1, 4, 0);
    drain(2000);
    if (model_phi[flow] != new_quantum) begin
      fail("new quantum not applied at reactivation");
    end
  endtask

  // small quanta make the long charges that skip several rounds
  function automatic int random_quantum();
    return $urandom_range(1) ? $urandom_range(3 * QUANTUM_MIN, QUANTUM_MIN) :
        $urandom_range(QUANTUM_MAX, QUANTUM_MIN);
  endfunction

  task automatic test_random(int cycles, int single_percent, int arrival_percent, int ok_percent,
                             int ecc_permille = 0, logic hold = 1'b0);
    read_ok_percent = ok_percent;
    cfg.quarantine_hold = hold;
    release_slack = 4 * NUM_FLOWS;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      write_quantum(flow, random_quantum());
    end
    run_cycles(NUM_FLOWS + 2);
    for (int index = 0; index < cycles; index++) begin
      if (head_queue.size() < 4 && $urandom_range(99) < arrival_percent) begin
        int len;
        int pick;
        pick = $urandom_range(99);
        len = pick < single_percent ? 1 : pick < single_percent + 20 ?
            $urandom_range(MAX_PKT_LEN < 8 ? MAX_PKT_LEN : 8, 1) : $urandom_range(MAX_PKT_LEN, 1);
        head_queue.push_back('{$urandom_range(NUM_FLOWS - 1), len, 0});
      end
      if ($urandom_range(999) < 5 && csr_pending_flow.size() == 0) begin
        write_quantum($urandom_range(NUM_FLOWS - 1), random_quantum());
      end
      if (ecc_flow < 0 && $urandom_range(999) < ecc_permille) begin
        ecc_flow = NUM_FLOWS;
        ecc_len  = $urandom_range(MAX_PKT_LEN, 1);
      end
      if (hold && $urandom_range(99) < 2 && release_queue.size() == 0) begin
        int held[$];
        for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (model_state[flow] == StateHeld && !model_request[flow]) begin
            held.push_back(flow);
          end
        end
        if (held.size() != 0 && $urandom_range(9) != 0) begin
          release_queue.push_back(held[$urandom_range(held.size()-1)]);
        end else begin
          release_queue.push_back($urandom_range(NUM_FLOWS - 1));
        end
      end
      run_cycles(1);
    end
    drain(cycles * MAX_PKT_LEN + 1000);
    $display("MEASURE random packets %0d idle_need_cycles %0d ecc_ends %0d releases %0d", pops,
             idle_need_cycles, ecc_ends, releases_applied);
  endtask

  // 1-flit packets from every flow in turn
  task automatic test_flood();
    for (int index = 0; index < 4 * NUM_FLOWS; index++) begin
      add_heads(index % NUM_FLOWS, 1, 1, 0);
    end
    drain(100 * NUM_FLOWS);
    if (idle_need_cycles != 0) begin
      fail($sformatf("%0d cycles without a selection while backlogged", idle_need_cycles));
    end
    $display("MEASURE flood packets %0d cycles %0d", pops, last_pop_cycle - first_pop_cycle + 1);
  endtask

  // damaged EC and C words are reported and the flow restarts with FlowInit
  task automatic test_parity();
    int ec_flow;
    int credit_flow;
    int phi_flow;
    int reports;
    int charges;
    ec_flow = 1;
    credit_flow = 2;
    phi_flow = 3;
    add_heads(ec_flow, 1, 1, 0);
    add_heads(credit_flow, 1, 1, 0);
    drain(200);

    u_flowtab.u_ec_ram.flip_bit(ec_flow, 0);
    u_flowtab.u_ec_sweep_ram.flip_bit(ec_flow, 0);
    model_seen[ec_flow] = 1'b0;
    reports = 0;
    for (int index = 0; index < NUM_FLOWS + 4; index++) begin
      run_cycles(1);
      if (sched_guard_err_valid && sched_guard_err.flow == flow_t'(ec_flow)) begin
        reports++;
        if (sched_guard_err.err_type != ERR_FLOWTAB_PARITY || !sched_events.flowtab_parity) begin
          fail("EC parity error reported wrongly");
        end
      end
    end
    if (reports != 1) begin
      fail($sformatf("EC parity error reported %0d times", reports));
    end
    add_heads(ec_flow, 2, 2, 0);
    drain(200);

    u_flowtab.u_credit_ram.flip_bit(credit_flow, 0);
    u_flowtab.u_ec_ram.flip_bit(credit_flow, RC_W + 1);
    u_alist.damage_words(credit_flow, 1'b1, 1'b0);
    model_credit[credit_flow] = model_phi[credit_flow];
    reports = 0;
    add_heads(credit_flow, 1, 3, 0);
    for (int index = 0; index < 20; index++) begin
      run_cycles(1);
      if (sched_guard_err_valid && sched_guard_err.flow == flow_t'(credit_flow)) begin
        reports++;
        if (sched_guard_err.err_type != ERR_FLOWTAB_PARITY || !sched_events.flowtab_parity) begin
          fail("credit parity error reported wrongly");
        end
      end
    end
    if (reports != 1) begin
      fail($sformatf("credit parity error reported %0d times", reports));
    end
    drain(200);

    // a damaged phi of a queued flow gives FlowInit from the configured quantum
    write_quantum(phi_flow, QUANTUM_MIN + 2);
    read_ok_percent = 5;
    add_heads(0, MAX_PKT_LEN, 2, 0);
    add_heads(phi_flow, 2, 4, 0);
    wait_state(phi_flow, StateQueued, 400);
    write_quantum(phi_flow, QUANTUM_MIN + 1);
    run_cycles(3);
    if (model_state[phi_flow] != StateQueued) begin
      fail("flow with the damaged phi must still be queued");
    end
    u_flowtab.u_phi_ram.flip_bit(phi_flow, 1);
    u_flowtab.u_phi_release_ram.flip_bit(phi_flow, 1);
    u_alist.damage_words(phi_flow, 1'b0, 1'b1);
    u_ebrr.damage_service(phi_flow);
    model_phi_bad[phi_flow] = 1'b1;
    read_ok_percent = 100;
    charges = charge_log.size();
    reports = 0;
    for (int index = 0; index < 4 * MAX_PKT_LEN + 40; index++) begin
      run_cycles(1);
      if (sched_guard_err_valid && sched_guard_err.flow == flow_t'(phi_flow)) begin
        reports++;
      end
    end
    drain(4000);
    if (reports != 1) begin
      fail($sformatf("phi parity error reported %0d times", reports));
    end
    for (int entry = charges; entry < charge_log.size(); entry++) begin
      if (charge_log[entry].flow == phi_flow) begin
        if (charge_log[entry].credit != QUANTUM_MIN + 1 ||
            charge_log[entry].ec != charge_log[entry].rc) begin
          fail("damaged phi must give C = configured quantum, EC = RC");
        end
        break;
      end
    end
    if (model_phi[phi_flow] != QUANTUM_MIN + 1) begin
      fail("phi not replaced by the configured quantum");
    end
  endtask

  task automatic wait_state(int flow, int state, int limit);
    int waited;
    waited = 0;
    while (model_state[flow] != state && waited < limit) begin
      run_cycles(1);
      waited++;
    end
    if (model_state[flow] != state) begin
      fail($sformatf("flow %0d did not reach state %0d", flow, state));
    end
  endtask

  task automatic check_held(logic valid, int flow);
    #1;
    if (sched_csr_held_valid !== valid || (valid && sched_csr_held_flow !== flow_t'(flow))) begin
      fail($sformatf(
           "held flow %b %0d, expected %b %0d",
           sched_csr_held_valid,
           sched_csr_held_flow,
           valid,
           flow
           ));
    end
  endtask

  // a double-bit error ends the packet without a charge: C = phi, EC = RC, same list
  task automatic test_ecc_init();
    int backlogged;
    int lone;
    int index;
    backlogged = 1;
    lone = 2;
    add_heads(0, MAX_PKT_LEN, 2, 0);
    ecc_flow = backlogged;
    ecc_len  = 1;
    add_heads(backlogged, 2, 3, 0);
    drain(4000);
    index = find_charge(backlogged, 0);
    if (index < 0 || charge_log[index].credit != QUANTUM_RESET ||
        charge_log[index].ec != charge_log[index].rc) begin
      fail("packet ended by a double-bit error must leave C = phi, EC = RC");
    end
    if (count_pops(backlogged) != 3) begin
      fail($sformatf("%0d of 3 packets of the flow selected", count_pops(backlogged)));
    end

    ecc_flow = lone;
    ecc_len  = MAX_PKT_LEN;
    add_heads(lone, MAX_PKT_LEN, 1, 0);
    drain(4000);
    index = find_charge(lone, 0);
    if (index < 0 || charge_log[index].credit != QUANTUM_RESET ||
        charge_log[index].ec != charge_log[index].rc || model_state[lone] != StateIdle) begin
      fail("idle flow after a double-bit error must be IDLE with C = phi, EC = RC");
    end
    add_heads(lone, 1, 2, 0);
    drain(200);
    if (count_pops(lone) != 3) begin
      fail("flow not activated again after a double-bit error");
    end
  endtask

  // with the hold set the flow stays out until its release, arrivals only join its queue
  task automatic test_hold_release();
    int held;
    int other;
    int lone;
    int applied;
    held = 1;
    other = 0;
    lone = NUM_FLOWS - 1;
    cfg.quarantine_hold = 1'b1;
    add_heads(other, 2, 20, 0);
    ecc_flow = held;
    ecc_len  = 1;
    add_heads(held, 2, 3, 0);
    wait_state(held, StateHeld, 400);
    run_cycles(2);
    check_held(1'b1, held);
    add_heads(held, 1, 2, 0);
    run_cycles(60);
    if (count_pops(held) != 1 || model_backlog[held] != 4) begin
      fail($sformatf(
           "held flow selected %0d times with backlog %0d", count_pops(held), model_backlog[held]));
    end

    // a release of a flow that is not held has no effect
    release_queue.push_back(other);
    run_cycles(4);
    check_held(1'b1, held);

    // a second held flow without backlog, the register shows the lower number
    ecc_flow = lone;
    ecc_len  = 1;
    add_heads(lone, 1, 1, 0);
    wait_state(lone, StateHeld, 400);
    run_cycles(2);
    check_held(1'b1, held < lone ? held : lone);

    applied = releases_applied;
    release_queue.push_back(held);
    run_cycles(1);
    check_held(1'b1, lone);
    run_cycles(2);
    if (releases_applied != applied + 1 || model_state[held] == StateHeld) begin
      fail("release of a backlogged flow not applied two cycles after the write");
    end
    release_queue.push_back(lone);
    run_cycles(3);
    check_held(1'b0, 0);
    if (releases_applied != applied + 2 || model_state[lone] != StateIdle) begin
      fail("release of a flow without backlog must leave it IDLE");
    end
    drain(4000);
    if (count_pops(held) != 5) begin
      fail($sformatf("%0d of 5 packets of the held flow selected", count_pops(held)));
    end
    add_heads(lone, 1, 1, 0);
    drain(200);
    if (fresh_log_value[$] !== 1'b1) begin
      fail("flow released without backlog must be activated with a fresh quantum");
    end
  endtask

  // the arrival is applied first, so the released flow has backlog and is enqueued
  task automatic test_release_arrival();
    int flow;
    flow = 2 % NUM_FLOWS;
    cfg.quarantine_hold = 1'b1;
    ecc_flow = flow;
    ecc_len = 1;
    add_heads(flow, 3, 1, 0);
    wait_state(flow, StateHeld, 400);
    run_cycles(2);
    release_queue.push_back(flow);
    run_cycles(1);
    add_heads(flow, 1, 1, 0);
    run_cycles(2);
    if (release_arrival_meets != 1) begin
      fail("release and arrival did not meet in one cycle");
    end
    drain(200);
    if (count_pops(flow) != 2) begin
      fail($sformatf("%0d of 2 packets selected", count_pops(flow)));
    end
  endtask

  // arrivals wait behind a stalled packet, so the order in the lists is known
  task automatic queue_behind(int blocker, int len);
    read_ok_percent = 0;
    add_heads(blocker, len, 1, 0);
    run_cycles(1);
  endtask

  task automatic wait_arrivals(int limit);
    int waited;
    waited = 0;
    while ((head_queue.size() != 0 || s1_valid || s2_valid) && waited < limit) begin
      run_cycles(1);
      waited++;
    end
  endtask

  // One flow goes into the head of a later list with the held C and is selected in the next
  // cycle, while the charge of another flow overwrites the held C
  task automatic test_held_credit_next();
    int blocker;
    int requeued;
    int charged;
    int phi;
    int left;
    int short_by;
    int expected;
    int index;
    blocker = 0;
    requeued = 1;
    charged = 2;
    phi = QUANTUM_MIN;
    left = phi > 3 ? 3 : phi - 1;
    short_by = phi > 2 ? 2 : 1;
    write_quantum(requeued, phi);
    write_quantum(charged, phi);
    run_cycles(4);
    queue_behind(blocker, MAX_PKT_LEN);
    add_heads(requeued, phi - left, 1, 0);
    add_heads(charged, phi - 1, 1, 0);
    add_heads(requeued, left + short_by, 1, 0);
    add_heads(charged, 1, 2, 0);
    add_heads(requeued, 1, 2, 0);
    wait_arrivals(100);
    read_ok_percent = 100;
    drain(2000);

    // C goes left, phi - short_by, then one flit less
    expected = phi - short_by - 1;
    if (expected <= 0) begin
      expected += phi;
    end
    index = find_charge(requeued, 2);
    if (index < 0 || charge_log[index].credit != expected) begin
      fail($sformatf("third charge of flow %0d must give C = %0d", requeued, expected));
    end
    if (flagged_select_hits == 0) begin
      fail("no flagged head selected while another flow was charged");
    end
  endtask

  // A flow is activated with a new quantum into the third place, and the blocker's tail is read
  // in the next cycle, so the lookahead's read of that flow is used at once
  task automatic test_phi_ahead();
    int blocker;
    int first;
    int second;
    int flow;
    int index;
    blocker = 0;
    first = 1;
    second = 2;
    flow = 3;
    add_heads(flow, 1, 1, 0);
    drain(200);
    write_quantum(flow, QUANTUM_MIN);
    run_cycles(4);
    add_heads(blocker, 4, 1, 0);
    add_heads(first, 1, 1, 0);
    add_heads(second, 1, 1, 0);
    add_heads(flow, 1, 2, 0);
    drain(400);

    // C = phi - 1 is capped to the new quantum before the charge
    index = find_charge(flow, 1);
    if (model_phi[flow] != QUANTUM_MIN || index < 0 ||
        charge_log[index].credit != (QUANTUM_MIN > 1 ? QUANTUM_MIN - 1 : QUANTUM_MIN)) begin
      fail("activation did not take the new quantum");
    end
    if (ahead_activate_hits == 0) begin
      fail("no lookahead read of a flow activated in the cycle before");
    end
  endtask

  // the rewrite of a damaged phi is issued in the cycle before the flow's next selection
  task automatic test_phi_rewrite_select();
    int blocker;
    int flow;
    int index;
    blocker = 0;
    flow = 3;
    queue_behind(blocker, MAX_PKT_LEN);
    add_heads(flow, 1, 3, 0);
    add_heads(flow, QUANTUM_MIN, 2, 0);
    wait_arrivals(100);
    write_quantum(flow, QUANTUM_MIN);
    run_cycles(3);
    u_flowtab.u_phi_ram.flip_bit(flow, 1);
    u_flowtab.u_phi_release_ram.flip_bit(flow, 1);
    u_alist.damage_words(flow, 1'b0, 1'b1);
    model_phi_bad[flow] = 1'b1;
    read_ok_percent = 100;
    drain(2000);
    index = find_charge(flow, 0);
    if (index < 0 || charge_log[index].credit != QUANTUM_MIN ||
        charge_log[index].ec != charge_log[index].rc) begin
      fail("damaged phi must give C = configured quantum, EC = RC");
    end
    if (model_phi[flow] != QUANTUM_MIN) begin
      fail("phi not replaced by the configured quantum");
    end
    if (rewrite_select_hits == 0) begin
      fail("no selection in the cycle after a phi rewrite");
    end
  endtask

  // The released flow takes the re-enqueue port while a long packet is read, and must join the
  // list of RC, not the list that the unfinished packet's compares point at
  task automatic test_release_in_service();
    int released;
    int busy;
    int arriving;
    int phi;
    int left;
    int long_len;
    int waited;
    released = 1;
    busy = 2;
    arriving = 3;
    phi = QUANTUM_MIN;
    left = phi > 3 ? 3 : phi - 1;
    long_len = MAX_PKT_LEN < 10 ? MAX_PKT_LEN : 10;
    cfg.quarantine_hold = 1'b1;
    end_len_early = 1'b1;
    release_slack = 2;
    write_quantum(busy, phi);
    run_cycles(4);

    // the release is applied three cycles after the selection of the long packet, then in the
    // cycle of its tail
    for (int variant = 0; variant < 2; variant++) begin
      int offset;
      offset = variant == 0 ? 3 : long_len;
      ecc_flow = released;
      ecc_len = 1;
      add_heads(released, 2, 2, 0);
      wait_state(released, StateHeld, 400);
      run_cycles(2);
      add_heads(busy, phi - left, 1, 0);
      add_heads(busy, long_len, 1, 0);
      waited = 0;
      while (!(engine_busy && engine_flow == busy && engine_len == long_len) && waited < 400) begin
        run_cycles(1);
        waited++;
      end
      run_cycles(offset - 3);
      release_queue.push_back(released);
      run_cycles(1);
      add_heads(arriving, 1, 1, 0);
      drain(1000);
      if (count_pops(released) != 2 * (variant + 1)) begin
        fail($sformatf("%0d packets of the released flow selected", count_pops(released)));
      end
    end
    if (release_requeue_hits == 0) begin
      fail("no release on the re-enqueue port while a packet was read");
    end
    if (release_tail_hits == 0) begin
      fail("no release on the re-enqueue port in the cycle of a tail");
    end
  endtask

  task automatic run_test(string name);
    int errors_before;
    errors_before = errors;
    start_test();
    case (name)
      "lone_flow": test_lone_flow();
      "same_cycle": test_same_cycle();
      "empty_arrival": test_empty_arrival();
      "charge_current": test_charge_current();
      "fresh_long": test_fresh_long();
      "credit_zero": test_credit_zero();
      "long_packet": test_long_packet();
      "wrap": test_wrap();
      "quantum_rewrite": test_quantum_rewrite();
      "flood": test_flood();
      "parity": test_parity();
      "random": test_random(NUM_FLOWS > 16 ? 20000 : 40000, 40, 70, 85);
      "random_single": test_random(NUM_FLOWS > 16 ? 20000 : 40000, 100, 100, 100);
      "ecc_init": test_ecc_init();
      "hold_release": test_hold_release();
      "release_arrival": test_release_arrival();
      "random_ecc": test_random(NUM_FLOWS > 16 ? 20000 : 40000, 40, 70, 85, 20);
      "random_hold": test_random(NUM_FLOWS > 16 ? 20000 : 40000, 40, 80, 90, 20, 1'b1);
      "held_credit_next": test_held_credit_next();
      "phi_ahead": test_phi_ahead();
      "phi_rewrite_select": test_phi_rewrite_select();
      "release_in_service": test_release_in_service();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (errors == errors_before) begin
      $display("TEST %s PASSED", name);
    end else begin
      $display("TEST %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  initial begin
    string test;
    int seed;
    string names[$];
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (test == "all") begin
      names = '{
          "lone_flow",
          "same_cycle",
          "empty_arrival",
          "charge_current",
          "fresh_long",
          "credit_zero",
          "long_packet",
          "wrap",
          "quantum_rewrite",
          "flood",
          "parity",
          "random",
          "random_single",
          "ecc_init",
          "hold_release",
          "release_arrival",
          "random_ecc",
          "random_hold",
          "held_credit_next",
          "phi_ahead",
          "phi_rewrite_select",
          "release_in_service"
      };
      foreach (names[index]) begin
        run_test(names[index]);
      end
      if (errors == 0) begin
        $display("TEST all PASSED");
      end
    end else begin
      run_test(test);
    end
    if (errors != 0) begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
