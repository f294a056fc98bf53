module ro_ebrr
  import ro_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // only the quarantine hold is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        ing_sched_lookup_valid_s1,
    input  flow_t                       ing_sched_lookup_flow_s1,
    input  logic                        ing_sched_arrival_valid_s2,
    input  arrival_t                    ing_sched_arrival_s2,
    output logic                        sched_fbuf_append_valid_s2,
    output pq_append_t                  sched_fbuf_append_s2,
    output logic                        sched_fbuf_pop_valid_s2,
    output flow_t                       sched_fbuf_pop_flow_s2,
    input  logic                        fbuf_sched_pop_last_s2,
    input  logic                        fbuf_sched_need_s2,
    input  logic                        fbuf_pkt_end_valid_s3,
    // the charged flow is the one in service, and stomp and added have no effect on the charge
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_end_t                    fbuf_pkt_end_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        flowtab_ebrr_arrival_fresh_s2,
    // only the list bits of EC select the list
    /* verilator lint_off UNUSEDSIGNAL */
    input  round_t                      flowtab_ebrr_arrival_ec_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        flowtab_ebrr_arrival_parity_error_s2,
    output logic                        ebrr_flowtab_activate_valid_s2,
    output flow_t                       ebrr_flowtab_activate_flow_s2,
    output logic                        ebrr_flowtab_charge_valid_s2,
    output flow_t                       ebrr_flowtab_charge_flow_s2,
    output credit_t                     ebrr_flowtab_charge_credit_s2,
    output round_t                      ebrr_flowtab_charge_ec_s2,
    output logic                        ebrr_flowtab_release_valid_s2,
    output flow_t                       ebrr_flowtab_release_flow_s2,
    output logic                        ebrr_flowtab_release_queued_s2,
    output logic                        ebrr_flowtab_select_valid_s2,
    output flow_t                       ebrr_flowtab_select_flow_s2,
    input  credit_t                     flowtab_ebrr_select_credit_s3,
    input  quantum_t                    flowtab_ebrr_select_phi_s3,
    input  logic                        flowtab_ebrr_select_fresh_s3,
    input  logic                        flowtab_ebrr_select_parity_error_s3,
    input  logic                        flowtab_ebrr_select_phi_bad_s3,
    input  quantum_t                    flowtab_ebrr_select_quantum_s3,
    input  logic                        flowtab_ebrr_repair_busy,
    input  flow_words_t                 flowtab_ebrr_arrival_words_s2,
    input  flow_words_t                 flowtab_ebrr_release_words_s2,
    output logic                        ebrr_flowtab_release_pick_valid,
    output flow_t                       ebrr_flowtab_release_pick_flow,
    output round_t                      ebrr_flowtab_round,
    output logic        [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle,
    input  logic                        flowtab_ebrr_sweep_parity_error,
    input  flow_t                       flowtab_ebrr_sweep_flow,
    output logic                        ebrr_alist_activate_valid_s2,
    output flow_t                       ebrr_alist_activate_flow_s2,
    output list_t                       ebrr_alist_activate_list_s2,
    output flow_words_t                 ebrr_alist_activate_words_s2,
    output logic                        ebrr_alist_requeue_valid_s2,
    output flow_t                       ebrr_alist_requeue_flow_s2,
    output list_t                       ebrr_alist_requeue_list_s2,
    output flow_words_t                 ebrr_alist_requeue_words_s2,
    output logic        [NUM_LISTS-1:0] ebrr_alist_requeue_ahead_s2,
    output logic                        ebrr_alist_dequeue_valid_s2,
    output list_t                       ebrr_alist_dequeue_list_s2,
    output logic                        ebrr_alist_requeue_first_s2,
    input  flow_t                       alist_ebrr_dequeue_flow_s2,
    input  logic        [NUM_LISTS-1:0] alist_ebrr_occupied,
    input  logic                        csr_sched_release_valid,
    input  flow_t                       csr_sched_release_flow,
    output logic                        sched_csr_held_valid,
    output flow_t                       sched_csr_held_flow,
    output logic                        sched_guard_err_valid,
    output err_report_t                 sched_guard_err,
    output tm_events_t                  sched_events
);

  // charge sums cover C + (q-1) phi, one bit of headroom and the sign
  localparam int SumW = QUANTUM_W + LIST_W + 2;
  localparam int ErrSelect = 0;
  localparam int ErrArrival = 1;
  localparam int ErrSweep = 2;

  typedef logic signed [SumW-1:0] sum_t;

  function automatic flow_t lowest_flow(logic [NUM_FLOWS-1:0] flows);
    flow_t lowest;
    lowest = '0;
    for (int flow = NUM_FLOWS - 1; flow >= 0; flow --) begin
      if (flows[flow]) begin
        lowest = flow_t'(flow);
      end
    end
    return lowest;
  endfunction

  // per-flow state
  flow_state_e state_q[NUM_FLOWS];
  flow_state_e state_d[NUM_FLOWS];
  logic select_valid_q;
  flow_t select_flow_q;

  // round counter
  round_t rc_q;
  round_t rc_d;
  logic rc_en;
  list_t rc_list;

  // flow in service
  logic service_valid_q;
  logic service_valid_d;
  flow_t service_flow_q;
  logic service_backlog_q;
  logic service_backlog_d;
  logic service_first_q;
  credit_t service_credit_q;
  quantum_t service_phi_q;
  logic service_phi_bad_q;
  logic service_rewrite_dropped_q;
  logic rewrite_dropped_s2;
  quantum_t phi_next_s2;
  flow_words_t charge_words_s2;
  logic phi_bad_s2;
  credit_t quantum_credit_s2;
  credit_t init_credit_s2;

  // quarantine and release
  logic [NUM_FLOWS-1:0] quarantined;
  logic [NUM_FLOWS-1:0] held_backlog_q;
  logic [NUM_FLOWS-1:0] held_backlog_d;
  logic [NUM_FLOWS-1:0] release_request_q;
  logic [NUM_FLOWS-1:0] release_request_d;
  logic [NUM_FLOWS-1:0] release_written;
  logic [NUM_FLOWS-1:0] held_visible;
  logic release_pick_valid_q;
  flow_t release_pick_flow_q;
  logic held_first_valid_q;
  flow_t held_first_flow_q;
  logic release_live_s2;
  logic release_backlog_s2;
  logic release_apply_s2;
  logic release_by_activate_s2;
  logic release_by_requeue_s2;
  logic release_enqueue_s2;
  logic charge_init_s2;
  logic charge_hold_s2;
  logic charge_backlog_s2;

  // arrival
  flow_state_e arrival_state_s1;
  logic arrival_idle_q;
  logic arrival_to_service_s2;
  logic activate_s2;
  list_t activate_list_s2;

  // charge
  logic charge_s2;
  credit_t credit_raw_s2;
  quantum_t phi_s2;
  logic fresh_s2;
  credit_t phi_credit_s2;
  logic credit_capped_s2;
  credit_t credit_s2;
  sum_t credit_ext_s2;
  sum_t len_ext_s2;
  sum_t phi_ext_s2;
  sum_t raw_sum_s2[NUM_LISTS];
  sum_t capped_sum_s2[NUM_LISTS];
  sum_t charge_sum_s2[NUM_LISTS];
  sum_t multiple_s2[NUM_LISTS];
  sum_t raw_need_s2;
  sum_t capped_need_s2;
  logic [NUM_LISTS-1:0] raw_positive_s2;
  logic [NUM_LISTS-1:0] capped_positive_s2;
  logic [NUM_LISTS-1:0] charge_positive_s2;
  logic [NUM_LISTS-1:0] charge_reach_s2;
  logic [NUM_LISTS-1:0] charge_pick_s2;
  logic requeue_s2;
  list_t requeue_list_s2;
  credit_t charge_credit_s2;
  round_t charge_ec_s2;

  // new round and selection, distances counted from RC
  round_t round_ahead[NUM_LISTS];
  logic [NUM_LISTS-1:0] occupied_ahead_s2;
  logic [NUM_LISTS-1:0] activate_ahead_s2;
  logic [NUM_LISTS-1:0] requeue_ahead_s2;
  logic [NUM_LISTS-1:0] pending_ahead_s2;
  logic pending_any_s2;
  logic service_pending_s2;
  logic [NUM_LISTS-1:0] early_ahead_s2;
  logic [NUM_LISTS-1:0] before_early_s2;
  logic [NUM_LISTS-1:0] last_before_s2;
  logic [NUM_LISTS-1:0] round_step_s2;
  list_t select_list_s2;
  logic select_s2;
  flow_t select_flow_s2;

  // error report
  logic [2:0] err_source;
  logic err_valid_d;
  err_report_t err_d;

  assign rc_list = rc_q[LIST_W-1:0];

  // step 1, arrival
  assign sched_fbuf_append_valid_s2 = ing_sched_arrival_valid_s2;
  assign sched_fbuf_append_s2 = pq_append_t'{
          flow : ing_sched_arrival_s2.flow,
          head_addr: ing_sched_arrival_s2.head_addr,
          single: ing_sched_arrival_s2.single
      };

  assign arrival_to_service_s2 = ing_sched_arrival_valid_s2 && service_valid_q &&
                                 ing_sched_arrival_s2.flow == service_flow_q;
  assign activate_s2 = ing_sched_arrival_valid_s2 && arrival_idle_q;
  assign activate_list_s2 = flowtab_ebrr_arrival_fresh_s2 ? rc_list :
                            flowtab_ebrr_arrival_ec_s2[LIST_W-1:0];

  // step 2, charge of the flow in service
  assign charge_s2 = fbuf_pkt_end_valid_s3;
  assign credit_raw_s2 = service_first_q ? flowtab_ebrr_select_credit_s3 : service_credit_q;
  assign phi_s2 = service_first_q ? flowtab_ebrr_select_phi_s3 : service_phi_q;
  assign fresh_s2 = service_first_q && flowtab_ebrr_select_fresh_s3;

  // a fresh flow starts with phi, a reactivated one keeps at most phi
  assign phi_credit_s2 = credit_t'({1'b0, phi_s2});

  // a damaged phi is replaced by the configured quantum and the packet ends in FlowInit
  assign phi_bad_s2 = service_first_q ? flowtab_ebrr_select_phi_bad_s3 : service_phi_bad_q;
  assign quantum_credit_s2 = credit_t'({1'b0, flowtab_ebrr_select_quantum_s3});
  assign init_credit_s2 = service_first_q && flowtab_ebrr_select_phi_bad_s3 ? quantum_credit_s2 :
                          phi_credit_s2;
  assign credit_capped_s2 = fresh_s2 || credit_raw_s2 > phi_credit_s2;
  assign credit_s2 = credit_capped_s2 ? phi_credit_s2 : credit_raw_s2;

  assign credit_ext_s2 = sum_t'(credit_raw_s2);
  assign len_ext_s2 = sum_t'($unsigned(fbuf_pkt_end_s3.len));
  assign phi_ext_s2 = sum_t'($unsigned(phi_s2));

  // C - n + m phi > 0 is found as m phi > n - C, two-operand sums on each side of a compare. Both
  // the raw and the capped credit are compared and the cap picks one late, because the cap waits
  // for the parity of the table read. The sums themselves only give the credit written.
  assign raw_need_s2 = len_ext_s2 - credit_ext_s2;
  assign capped_need_s2 = len_ext_s2 - phi_ext_s2;

  always_comb begin
    for (int m = 0; m < NUM_LISTS; m++) begin
      multiple_s2[m] = '0;
      for (int b = 0; b < LIST_W; b++) begin
        if (m[b]) begin
          multiple_s2[m] = multiple_s2[m] + (phi_ext_s2 <<< b);
        end
      end
      raw_positive_s2[m] = multiple_s2[m] > raw_need_s2;
      capped_positive_s2[m] = multiple_s2[m] > capped_need_s2;
      charge_positive_s2[m] = credit_capped_s2 ? capped_positive_s2[m] : raw_positive_s2[m];

      raw_sum_s2[m] = multiple_s2[m] - raw_need_s2;
      capped_sum_s2[m] = multiple_s2[m] - capped_need_s2;
      charge_sum_s2[m] = credit_capped_s2 ? capped_sum_s2[m] : raw_sum_s2[m];
    end
  end

  // k is the first m with C - n + m phi > 0, m = 0 meaning still eligible, held one-hot
  // FlowInit after a double-bit error takes k = 0, so the flow keeps EC = RC and its list
  // The compare only turns on as m grows, because phi is not negative, so k <= m is the compare at
  // m itself and k is the lowest m where that holds.
  always_comb begin
    for (int m = 0; m < NUM_LISTS - 1; m++) begin
      charge_reach_s2[m] = charge_positive_s2[m] || charge_init_s2;
    end
    charge_reach_s2[NUM_LISTS-1] = 1'b1;
  end

  assign charge_pick_s2 = charge_reach_s2 & ~(charge_reach_s2 << 1);

  for (genvar m = 0; m < NUM_LISTS; m++) begin : g_round_ahead
    assign round_ahead[m] = rc_q + round_t'(m);
  end

  always_comb begin
    charge_credit_s2 = '0;
    charge_ec_s2 = '0;
    requeue_list_s2 = '0;
    for (int m = 0; m < NUM_LISTS; m++) begin
      if (charge_pick_s2[m]) begin
        charge_credit_s2 = charge_credit_s2 | credit_t'(charge_sum_s2[m]);
        charge_ec_s2 = charge_ec_s2 | round_ahead[m];
        requeue_list_s2 = requeue_list_s2 | round_ahead[m][LIST_W-1:0];
      end
    end
  end

  assign charge_init_s2 = charge_s2 && (fbuf_pkt_end_s3.ecc_error || phi_bad_s2);
  assign charge_hold_s2 = charge_s2 && fbuf_pkt_end_s3.ecc_error && cfg.quarantine_hold;
  assign charge_backlog_s2 = service_backlog_q || arrival_to_service_s2;
  assign requeue_s2 = charge_s2 && charge_backlog_s2 && !charge_hold_s2;

  // release of a held flow, through a list port that no arrival or charge uses this cycle
  assign release_live_s2 = release_pick_valid_q && release_request_q[release_pick_flow_q];
  assign release_backlog_s2 = held_backlog_q[release_pick_flow_q] ||
                              (ing_sched_arrival_valid_s2 &&
                               ing_sched_arrival_s2.flow == release_pick_flow_q);
  assign release_by_activate_s2 = release_live_s2 && release_backlog_s2 && !activate_s2;
  assign release_by_requeue_s2 = release_live_s2 && release_backlog_s2 && activate_s2 &&
                                 !requeue_s2;
  assign release_enqueue_s2 = release_by_activate_s2 || release_by_requeue_s2;
  assign release_apply_s2 = release_enqueue_s2 || (release_live_s2 && !release_backlog_s2);

  // step 3, new round, on the occupancy seen from RC so that a requeue lands k lists ahead
  always_comb begin
    for (int index = 0; index < NUM_LISTS; index++) begin
      occupied_ahead_s2[index] = alist_ebrr_occupied[rc_list+list_t'(index)];
      activate_ahead_s2[index] = activate_s2 && activate_list_s2 - rc_list == list_t'(index);
      requeue_ahead_s2[index]  = requeue_s2 && charge_pick_s2[index];
    end
  end

  assign pending_ahead_s2 = occupied_ahead_s2 | activate_ahead_s2 | requeue_ahead_s2 |
                           NUM_LISTS'(release_enqueue_s2);

  // whether any list is pending, without waiting for k
  assign pending_any_s2 = |alist_ebrr_occupied || activate_s2 || requeue_s2 || release_enqueue_s2;

  // The requeued flow is selected only on a list ahead of every list with a flow or an
  // activation. That is k <= e - 1 for the first such list e, the compare at e - 1 picked by a
  // mask known early in the cycle.
  assign early_ahead_s2 = occupied_ahead_s2 | activate_ahead_s2 |
                          NUM_LISTS'(release_by_activate_s2);

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int index = 0; index < NUM_LISTS; index++) begin
      seen = seen || early_ahead_s2[index];
      before_early_s2[index] = !seen;
    end
  end

  assign last_before_s2 = before_early_s2 & ~(before_early_s2 >> 1);

  assign ebrr_alist_requeue_first_s2 = (requeue_s2 && |(charge_reach_s2 & last_before_s2)) ||
                                       (release_by_requeue_s2 && before_early_s2[0]);

  // a flow still in service may be charged back into the current round, so the round waits
  assign service_pending_s2 = service_valid_q && !charge_s2;

  always_comb begin
    round_step_s2 = '0;
    if (pending_ahead_s2[0] || service_pending_s2 || !pending_any_s2) begin
      round_step_s2[0] = 1'b1;
    end else begin
      for (int index = NUM_LISTS - 1; index > 0; index--) begin
        if (pending_ahead_s2[index]) begin
          round_step_s2 = '0;
          round_step_s2[index] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    rc_d = '0;
    select_list_s2 = '0;
    for (int index = 0; index < NUM_LISTS; index++) begin
      if (round_step_s2[index]) begin
        rc_d = rc_d | round_ahead[index];
        select_list_s2 = select_list_s2 | round_ahead[index][LIST_W-1:0];
      end
    end
  end

  assign rc_en = !round_step_s2[0];

  // step 4, selection
  // With need the engine has no packet, so no flow is in service and the round step always lands
  // on a pending list when there is one.
  assign select_s2 = fbuf_sched_need_s2 && pending_any_s2;
  assign select_flow_s2 = alist_ebrr_dequeue_flow_s2;

  assign sched_fbuf_pop_valid_s2 = select_s2;
  assign sched_fbuf_pop_flow_s2 = select_flow_s2;

  // list and table commands
  assign ebrr_alist_activate_valid_s2 = activate_s2 || release_by_activate_s2;
  assign ebrr_alist_activate_flow_s2 = activate_s2 ? ing_sched_arrival_s2.flow :
                                       release_pick_flow_q;
  assign ebrr_alist_activate_list_s2 = activate_s2 ? activate_list_s2 : rc_list;
  assign ebrr_alist_activate_words_s2 = activate_s2 ? flowtab_ebrr_arrival_words_s2 :
                                        flowtab_ebrr_release_words_s2;
  assign ebrr_alist_requeue_valid_s2 = requeue_s2 || release_by_requeue_s2;
  assign ebrr_alist_requeue_flow_s2 = release_by_requeue_s2 ? release_pick_flow_q : service_flow_q;
  assign ebrr_alist_requeue_list_s2 = release_by_requeue_s2 ? rc_list : requeue_list_s2;
  assign ebrr_alist_requeue_ahead_s2 = release_by_requeue_s2 ? NUM_LISTS'(1) : requeue_ahead_s2;
  assign ebrr_alist_requeue_words_s2 = release_by_requeue_s2 ? flowtab_ebrr_release_words_s2 :
                                       charge_words_s2;

`ifndef SYNTHESIS
  // Test hook. A phi damaged in the flow table while its flow is in service reaches the next
  // selection through the re-enqueue words, as a read of the table would.
  logic service_damage;

  /* verilator lint_off BLKSEQ */
  function automatic void damage_service(input flow_t flow);
    if (service_valid_q && service_flow_q == flow) begin
      service_damage = 1'b1;
    end
  endfunction
  /* verilator lint_on BLKSEQ */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || charge_s2) begin
      service_damage <= 1'b0;
    end
  end
`endif

  // The charged flow's C stays in the flow table's held write, which the lists and the next charge
  // take a cycle later, so the new credit does not pass through the selection. A damaged phi whose
  // rewrite could not be queued keeps its flag, so the next selection repeats FlowInit.
  assign phi_next_s2 = service_first_q && flowtab_ebrr_select_phi_bad_s3 ?
                       flowtab_ebrr_select_quantum_s3 : phi_s2;
  assign rewrite_dropped_s2 = service_first_q ?
                              flowtab_ebrr_select_phi_bad_s3 && flowtab_ebrr_repair_busy :
                              service_rewrite_dropped_q;
  always_comb begin
    charge_words_s2 = '{
        credit: '0,
        credit_held: 1'b1,
        credit_bad: 1'b0,
        phi: phi_next_s2,
        phi_bad: rewrite_dropped_s2
    };
`ifndef SYNTHESIS
    charge_words_s2.phi_bad = charge_words_s2.phi_bad || service_damage;
`endif
  end

  assign ebrr_alist_dequeue_valid_s2 = select_s2;
  assign ebrr_alist_dequeue_list_s2 = select_list_s2;

  assign ebrr_flowtab_activate_valid_s2 = activate_s2;
  assign ebrr_flowtab_activate_flow_s2 = ing_sched_arrival_s2.flow;
  assign ebrr_flowtab_charge_valid_s2 = charge_s2;
  assign ebrr_flowtab_charge_flow_s2 = service_flow_q;
  assign ebrr_flowtab_charge_credit_s2 = charge_init_s2 ? init_credit_s2 : charge_credit_s2;
  assign ebrr_flowtab_charge_ec_s2 = charge_ec_s2;
  assign ebrr_flowtab_release_valid_s2 = release_apply_s2;
  assign ebrr_flowtab_release_flow_s2 = release_pick_flow_q;
  assign ebrr_flowtab_release_queued_s2 = release_enqueue_s2;
  assign ebrr_flowtab_select_valid_s2 = select_s2;
  assign ebrr_flowtab_select_flow_s2 = select_flow_s2;
  assign ebrr_flowtab_round = rc_q;

  // The selection's IN_SERVICE write lands one cycle late, below every other writer, because the
  // selected flow is known too late for a 512-way decode. Until then the flow still reads QUEUED,
  // which every reader here treats like IN_SERVICE, and a charge in that cycle overrides the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= select_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (select_s2) begin
      select_flow_q <= select_flow_s2;
    end
  end

  // flow state
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      state_d[flow] = state_q[flow];
      ebrr_flowtab_flow_idle[flow] = state_q[flow] == FLOW_IDLE;
    end
    if (select_valid_q) begin
      state_d[select_flow_q] = FLOW_IN_SERVICE;
    end
    if (activate_s2) begin
      state_d[ing_sched_arrival_s2.flow] = FLOW_QUEUED;
    end
    if (release_apply_s2) begin
      state_d[release_pick_flow_q] = release_enqueue_s2 ? FLOW_QUEUED : FLOW_IDLE;
    end
    if (charge_s2) begin
      state_d[service_flow_q] = charge_hold_s2 ? FLOW_QUARANTINED :
                                requeue_s2 ? FLOW_QUEUED : FLOW_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        state_q[flow] <= FLOW_IDLE;
      end
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        state_q[flow] <= state_d[flow];
      end
    end
  end

  // The state of an arriving flow is looked up a cycle early from the flow in s1, with this cycle's
  // writes compared in the order of the state update above, because a 512-way read in s2 would sit
  // in front of the whole selection.
  always_comb begin
    arrival_state_s1 = state_q[ing_sched_lookup_flow_s1];
    if (select_valid_q && select_flow_q == ing_sched_lookup_flow_s1) begin
      arrival_state_s1 = FLOW_IN_SERVICE;
    end
    if (activate_s2 && ing_sched_arrival_s2.flow == ing_sched_lookup_flow_s1) begin
      arrival_state_s1 = FLOW_QUEUED;
    end
    if (release_apply_s2 && release_pick_flow_q == ing_sched_lookup_flow_s1) begin
      arrival_state_s1 = release_enqueue_s2 ? FLOW_QUEUED : FLOW_IDLE;
    end
    if (charge_s2 && service_flow_q == ing_sched_lookup_flow_s1) begin
      arrival_state_s1 = charge_hold_s2 ? FLOW_QUARANTINED : requeue_s2 ? FLOW_QUEUED : FLOW_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_idle_q <= 1'b1;
    end else if (ing_sched_lookup_valid_s1) begin
      arrival_idle_q <= arrival_state_s1 == FLOW_IDLE;
    end
  end

  // held flows, their backlog and the releases written for them
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      quarantined[flow] = state_q[flow] == FLOW_QUARANTINED;
      release_written[flow] = csr_sched_release_valid && csr_sched_release_flow == flow_t'(flow);
    end
    held_backlog_d = held_backlog_q;
    release_request_d = release_request_q | (release_written & quarantined);
    if (ing_sched_arrival_valid_s2 && quarantined[ing_sched_arrival_s2.flow]) begin
      held_backlog_d[ing_sched_arrival_s2.flow] = 1'b1;
    end
    if (charge_hold_s2) begin
      held_backlog_d[service_flow_q] = charge_backlog_s2;
    end
    if (release_apply_s2) begin
      held_backlog_d[release_pick_flow_q] = 1'b0;
      release_request_d[release_pick_flow_q] = 1'b0;
    end
  end

  assign held_visible = quarantined & ~release_request_q & ~release_written;

  // the pick also addresses the release copy of phi, whose data comes with the applied pick
  assign ebrr_flowtab_release_pick_valid = |release_request_q;
  assign ebrr_flowtab_release_pick_flow = lowest_flow(release_request_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_backlog_q <= '0;
      release_request_q <= '0;
      release_pick_valid_q <= 1'b0;
      release_pick_flow_q <= '0;
      held_first_valid_q <= 1'b0;
      held_first_flow_q <= '0;
    end else begin
      held_backlog_q <= held_backlog_d;
      release_request_q <= release_request_d;
      release_pick_valid_q <= ebrr_flowtab_release_pick_valid;
      release_pick_flow_q <= ebrr_flowtab_release_pick_flow;
      held_first_valid_q <= |held_visible;
      held_first_flow_q <= lowest_flow(held_visible);
    end
  end

  assign sched_csr_held_valid = held_first_valid_q;
  assign sched_csr_held_flow  = held_first_flow_q;

  // round counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_q <= '0;
    end else if (rc_en) begin
      rc_q <= rc_d;
    end
  end

  // flow in service
  always_comb begin
    service_valid_d   = service_valid_q;
    service_backlog_d = service_backlog_q || arrival_to_service_s2;
    if (select_s2) begin
      service_valid_d   = 1'b1;
      service_backlog_d = !fbuf_sched_pop_last_s2;
    end else if (charge_s2) begin
      service_valid_d   = 1'b0;
      service_backlog_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_valid_q <= 1'b0;
      service_flow_q <= '0;
      service_backlog_q <= 1'b0;
      service_first_q <= 1'b0;
      service_phi_bad_q <= 1'b0;
      service_rewrite_dropped_q <= 1'b0;
    end else begin
      service_valid_q   <= service_valid_d;
      service_backlog_q <= service_backlog_d;
      service_first_q   <= select_s2;
      if (select_s2) begin
        service_flow_q <= select_flow_s2;
      end
      if (service_first_q) begin
        service_phi_bad_q <= flowtab_ebrr_select_phi_bad_s3;
        service_rewrite_dropped_q <= rewrite_dropped_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (service_first_q) begin
      if (flowtab_ebrr_select_phi_bad_s3) begin
        service_credit_q <= quantum_credit_s2;
        service_phi_q <= flowtab_ebrr_select_quantum_s3;
      end else begin
        service_credit_q <= credit_s2;
        service_phi_q <= phi_s2;
      end
    end
  end

  // parity reports, one a cycle
  assign err_source[ErrSelect] = service_first_q && flowtab_ebrr_select_parity_error_s3;
  assign err_source[ErrArrival] = activate_s2 && flowtab_ebrr_arrival_parity_error_s2;
  assign err_source[ErrSweep] = flowtab_ebrr_sweep_parity_error;
  assign err_valid_d = |err_source;

  always_comb begin
    err_d = '0;
    err_d.err_type = ERR_FLOWTAB_PARITY;
    err_d.info = 16'(err_source);
    if (err_source[ErrSelect]) begin
      err_d.flow = service_flow_q;
    end else if (err_source[ErrArrival]) begin
      err_d.flow = ing_sched_arrival_s2.flow;
    end else begin
      err_d.flow = flowtab_ebrr_sweep_flow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_guard_err_valid <= 1'b0;
      sched_guard_err <= '0;
    end else begin
      sched_guard_err_valid <= err_valid_d;
      if (err_valid_d) begin
        sched_guard_err <= err_d;
      end
    end
  end

  always_comb begin
    sched_events = '0;
    sched_events.flowtab_parity = sched_guard_err_valid;
  end

endmodule
