// the cut options leave different inputs and outputs unused
/* verilator lint_off UNUSEDSIGNAL */
module ro_formal_scheduler
  import ro_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        head_valid_s1,
    input flow_t                       head_flow_s1,
    input addr_t                       head_addr_s1,
    input logic                        head_single_s1,
    input logic                        tail_read_s3,
    input len_t                        tail_len_s3,
    input logic                        tail_ecc_error_s3,
    input logic                        tail_added_s3,
    input logic                        quarantine_hold,
    input logic                        release_valid,
    input flow_t                       release_flow,
    input logic                        quantum_write_valid,
    input flow_t                       quantum_write_flow,
    input quantum_t                    quantum_write_value,
    input flow_t                       quantum_read_flow,
    input logic                        table_fresh_s2,
    input round_t                      table_ec_s2,
    input credit_t                     table_credit_s3,
    input quantum_t                    table_phi_s3,
    input logic                        table_fresh_s3,
    input logic                        table_parity_error,
    input logic                        table_phi_bad_s3,
    input quantum_t                    table_quantum_s3,
    input flow_t                       table_sweep_flow,
    input flow_t                       list_head_s2,
    input flow_words_t                 list_words_s2,
    input flow_t                       list_ahead_flow_s2,
    input logic        [NUM_LISTS-1:0] list_occupied,
    input addr_t                       next_packet_addr_s2,
    input logic                        next_packet_single_s2
);

  logic rst_sync_n;
  csr_cfg_t cfg;

  // ingress side
  logic ing_sched_lookup_valid_s1;
  flow_t ing_sched_lookup_flow_s1;
  logic ing_sched_arrival_valid_s2;
  arrival_t ing_sched_arrival_s2;

  // buffer side
  logic sched_fbuf_append_valid_s2;
  pq_append_t sched_fbuf_append_s2;
  logic sched_fbuf_pop_valid_s2;
  flow_t sched_fbuf_pop_flow_s2;
  logic fbuf_sched_pop_last_s2;
  logic fbuf_sched_need_s2;
  logic fbuf_pkt_end_valid_s3;
  pkt_end_t fbuf_pkt_end_s3;
  quantum_t sched_csr_quantum_read_value;
  logic sched_csr_held_valid;
  flow_t sched_csr_held_flow;
  logic sched_guard_err_valid;
  err_report_t sched_guard_err;
  tm_events_t sched_events;

  // buffer contract
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic engine_active_q;
  flow_t engine_flow_q;
  count_t packets_q[NUM_FLOWS];
  count_t packets_joined_s2;

  logic flowtab_ebrr_arrival_fresh_s2;
  round_t flowtab_ebrr_arrival_ec_s2;
  logic flowtab_ebrr_arrival_parity_error_s2;
  logic ebrr_flowtab_activate_valid_s2;
  flow_t ebrr_flowtab_activate_flow_s2;
  logic ebrr_flowtab_charge_valid_s2;
  flow_t ebrr_flowtab_charge_flow_s2;
  credit_t ebrr_flowtab_charge_credit_s2;
  round_t ebrr_flowtab_charge_ec_s2;
  logic ebrr_flowtab_select_valid_s2;
  flow_t ebrr_flowtab_select_flow_s2;
  credit_t flowtab_ebrr_select_credit_s3;
  quantum_t flowtab_ebrr_select_phi_s3;
  logic flowtab_ebrr_select_fresh_s3;
  logic flowtab_ebrr_select_parity_error_s3;
  logic flowtab_ebrr_select_phi_bad_s3;
  quantum_t flowtab_ebrr_select_quantum_s3;
  logic ebrr_flowtab_release_valid_s2;
  flow_t ebrr_flowtab_release_flow_s2;
  logic ebrr_flowtab_release_queued_s2;
  round_t ebrr_flowtab_round;
  logic [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle;
  logic flowtab_ebrr_sweep_parity_error;
  flow_t flowtab_ebrr_sweep_flow;
  logic ebrr_alist_activate_valid_s2;
  flow_t ebrr_alist_activate_flow_s2;
  list_t ebrr_alist_activate_list_s2;
  logic ebrr_alist_requeue_valid_s2;
  flow_t ebrr_alist_requeue_flow_s2;
  list_t ebrr_alist_requeue_list_s2;
  logic ebrr_alist_dequeue_valid_s2;
  list_t ebrr_alist_dequeue_list_s2;
  logic ebrr_alist_requeue_first_s2;
  flow_t alist_ebrr_dequeue_flow_s2;
  logic [NUM_LISTS-1:0] alist_ebrr_occupied;
  logic flowtab_ebrr_repair_busy;
  flow_words_t flowtab_ebrr_arrival_words_s2;
  flow_words_t flowtab_ebrr_release_words_s2;
  logic ebrr_flowtab_release_pick_valid;
  flow_t ebrr_flowtab_release_pick_flow;
  flow_words_t ebrr_alist_activate_words_s2;
  flow_words_t ebrr_alist_requeue_words_s2;
  logic [NUM_LISTS-1:0] ebrr_alist_requeue_ahead_s2;
  flow_t alist_flowtab_ahead_flow_s2;
  flow_words_t flowtab_alist_ahead_words_s2;
  credit_t flowtab_alist_held_credit;
  flow_words_t alist_flowtab_select_words_s2;

  // packet queue heads that the lists keep and hand back to the buffer
  flow_t alist_fbuf_ahead_flow_s2;
  queue_head_t fbuf_alist_ahead_head_s2;
  queue_head_t fbuf_alist_activate_head_s2;
  queue_head_t fbuf_alist_requeue_head_s2;
  queue_head_t alist_fbuf_dequeue_head_s2;
  logic alist_fbuf_dequeue_appended_s2;
  addr_t first_packet_q[NUM_FLOWS];
  logic first_single_q[NUM_FLOWS];

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  assign rst_sync_n = rst_n;

  // only the quarantine hold reaches the scheduler, releases may name any flow at any time
  always_comb begin
    cfg = '0;
    cfg.quarantine_hold = quarantine_hold;
  end

  // a head written in s1 is looked up and arrives in s2
  assign ing_sched_lookup_valid_s1 = head_valid_s1;
  assign ing_sched_lookup_flow_s1  = head_flow_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sched_arrival_valid_s2 <= 1'b0;
    end else begin
      ing_sched_arrival_valid_s2 <= head_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid_s1) begin
      ing_sched_arrival_s2 <= '{
          flow : head_flow_s1,
          head_addr: head_addr_s1,
          single: head_single_s1
      };
    end
  end

  // configured quanta stay in the range that the registers accept
  always_comb begin
    if (quantum_write_valid) begin
      assume (quantum_write_value >= quantum_t'(QUANTUM_MIN));
    end
  end

  // packet queues, an append is seen by a pop of the same cycle
  always_comb begin
    packets_joined_s2 = packets_q[sched_fbuf_pop_flow_s2] +
        count_t'(sched_fbuf_append_valid_s2 &&
                 sched_fbuf_append_s2.flow == sched_fbuf_pop_flow_s2);
  end

  assign fbuf_sched_pop_last_s2 = packets_joined_s2 <= count_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= '0;
      end
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(sched_fbuf_append_valid_s2 && sched_fbuf_append_s2.flow == flow_t'(flow)) -
            count_t'(sched_fbuf_pop_valid_s2 && sched_fbuf_pop_flow_s2 == flow_t'(flow));
      end
    end
  end

  // the buffer never holds more packets than entries
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (head_valid_s1 && head_flow_s1 == flow_t'(flow)) begin
        assume (packets_q[flow] < count_t'(BUF_FLITS - 1));
      end
    end
  end

  // read engine, the tail of a granted packet is read from the next cycle on, after 1 to L flits
  assign fbuf_pkt_end_valid_s3 = engine_active_q && tail_read_s3;
  always_comb begin
    fbuf_pkt_end_s3 = '0;
    fbuf_pkt_end_s3.flow = engine_flow_q;
    fbuf_pkt_end_s3.len = tail_len_s3;
    fbuf_pkt_end_s3.ecc_error = tail_ecc_error_s3;
    fbuf_pkt_end_s3.added = tail_added_s3;
  end
  assign fbuf_sched_need_s2 = !engine_active_q || fbuf_pkt_end_valid_s3;

  always_comb begin
    assume (tail_len_s3 >= len_t'(1) && tail_len_s3 <= len_t'(MAX_PKT_LEN));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_active_q <= 1'b0;
      engine_flow_q   <= '0;
    end else begin
      if (sched_fbuf_pop_valid_s2) begin
        engine_active_q <= 1'b1;
        engine_flow_q   <= sched_fbuf_pop_flow_s2;
      end else if (fbuf_pkt_end_valid_s3) begin
        engine_active_q <= 1'b0;
      end
    end
  end

`ifdef RO_FORMAL_QUEUE_HEADS
  // First packet of each queue. The packet behind a popped head can be any packet, because
  // the scheduler learns it only from a lookup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        first_packet_q[flow] <= '0;
        first_single_q[flow] <= 1'b0;
      end
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (sched_fbuf_pop_valid_s2 && sched_fbuf_pop_flow_s2 == flow_t'(flow) &&
            packets_q[flow] > count_t'(1)) begin
          first_packet_q[flow] <= next_packet_addr_s2;
          first_single_q[flow] <= next_packet_single_s2;
        end else if (sched_fbuf_append_valid_s2 && sched_fbuf_append_s2.flow == flow_t'(flow) &&
                     ((sched_fbuf_pop_valid_s2 && sched_fbuf_pop_flow_s2 == flow_t'(flow)) ||
                      packets_q[flow] == '0)) begin
          first_packet_q[flow] <= sched_fbuf_append_s2.head_addr;
          first_single_q[flow] <= sched_fbuf_append_s2.single;
        end
      end
    end
  end

  // buffer lookups as the buffer harness proves them, an empty queue forwards the append
  function automatic queue_head_t queue_of(flow_t flow);
    queue_head_t queue;
    queue.empty = packets_q[flow] == '0;
    queue.one = packets_q[flow] == count_t'(1);
    queue.head_addr = queue.empty ? sched_fbuf_append_s2.head_addr : first_packet_q[flow];
    queue.single = queue.empty ? sched_fbuf_append_s2.single : first_single_q[flow];
    return queue;
  endfunction

  function automatic logic queue_matches(queue_head_t seen, queue_head_t expected);
    return seen.empty == expected.empty && seen.head_addr == expected.head_addr &&
        seen.single == expected.single && (seen.empty || seen.one == expected.one);
  endfunction

  assign fbuf_alist_ahead_head_s2 = queue_of(alist_fbuf_ahead_flow_s2);
  assign fbuf_alist_requeue_head_s2 = queue_of(ebrr_alist_requeue_flow_s2);

  always_comb begin
    fbuf_alist_activate_head_s2 = '{
        head_addr: sched_fbuf_append_s2.head_addr,
        single: sched_fbuf_append_s2.single,
        empty: 1'b1,
        one: 1'b0
    };
    if (ebrr_alist_activate_flow_s2 == ebrr_flowtab_release_flow_s2) begin
      fbuf_alist_activate_head_s2 = queue_of(ebrr_flowtab_release_flow_s2);
    end
  end
`else
  // the list proofs do not need the queue heads
  assign fbuf_alist_ahead_head_s2 = '0;
  assign fbuf_alist_activate_head_s2 = '0;
  assign fbuf_alist_requeue_head_s2 = '0;
`endif

  // the scheduler pops only flows with a packet, and the engine serves the flow in service
  always_comb begin
    if (rst_n) begin
      assert (!sched_fbuf_pop_valid_s2 || packets_joined_s2 != '0);
      assert (engine_active_q == u_ebrr.service_valid_q);
      assert (!engine_active_q || engine_flow_q == u_ebrr.service_flow_q);
`ifndef RO_FORMAL_FREE_LISTS
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        assert (packets_q[flow] == u_formal_lists.packets_q[flow]);
      end
`endif
    end
  end

  ro_ebrr u_ebrr (
      .clk                                 (clk),
      .rst_n                               (rst_sync_n),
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
      .csr_sched_release_valid             (release_valid),
      .csr_sched_release_flow              (release_flow),
      .sched_csr_held_valid                (sched_csr_held_valid),
      .sched_csr_held_flow                 (sched_csr_held_flow),
      .sched_guard_err_valid               (sched_guard_err_valid),
      .sched_guard_err                     (sched_guard_err),
      .sched_events                        (sched_events)
  );

`ifdef RO_FORMAL_QUEUE_HEADS
  // what the buffer harness assumes of the scheduler
  always_comb begin
    if (rst_n) begin
      a_sched_append :
      assert (sched_fbuf_append_valid_s2 == ing_sched_arrival_valid_s2 &&
              sched_fbuf_append_s2.flow == ing_sched_arrival_s2.flow &&
              sched_fbuf_append_s2.head_addr == ing_sched_arrival_s2.head_addr &&
              sched_fbuf_append_s2.single == ing_sched_arrival_s2.single);
    end
  end

  always_comb begin
    if (rst_n && sched_fbuf_pop_valid_s2) begin
      a_sched_pop :
      assert (fbuf_sched_need_s2 && packets_joined_s2 != '0 &&
              queue_matches(alist_fbuf_dequeue_head_s2, queue_of(sched_fbuf_pop_flow_s2)) &&
              alist_fbuf_dequeue_appended_s2 ==
              (sched_fbuf_append_valid_s2 && sched_fbuf_append_s2.flow == sched_fbuf_pop_flow_s2));
    end
  end

  // the lookups answer for the keys that the buffer serves
  always_comb begin
    if (rst_n && ebrr_alist_activate_valid_s2 &&
        ebrr_alist_activate_flow_s2 != ebrr_flowtab_release_flow_s2) begin
      a_sched_activate_key :
      assert (sched_fbuf_append_valid_s2 &&
              sched_fbuf_append_s2.flow == ebrr_alist_activate_flow_s2 &&
              packets_q[ebrr_alist_activate_flow_s2] == '0);
    end
  end

  always_comb begin
    if (rst_n && ebrr_alist_requeue_valid_s2) begin
      a_sched_requeue_key :
      assert (ebrr_alist_requeue_flow_s2 == ebrr_flowtab_release_flow_s2 ||
              (engine_active_q && ebrr_alist_requeue_flow_s2 == engine_flow_q));
    end
  end

  // queue state kept for the head and second of each list
  function automatic logic kept_error(flow_t flow, queue_head_t kept);
    return kept.empty != (packets_q[flow] == '0) ||
        kept.one != (packets_q[flow] == count_t'(1)) ||
        (!kept.empty && (kept.head_addr != first_packet_q[flow] ||
                         kept.single != first_single_q[flow]));
  endfunction

  logic [NUM_LISTS-1:0] list_head_error;
  logic [NUM_LISTS-1:0] list_second_error;

  always_comb begin
    for (int list = 0; list < NUM_LISTS; list ++) begin
      list_head_error[list] = u_alist.occupied_q[list] &&
          kept_error(u_alist.head_q[list], u_alist.head_queue_q[list]);
      list_second_error[list] = u_alist.second_valid_q[list] &&
          kept_error(u_alist.second_q[list], u_alist.second_queue_q[list]);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_sched_list_head :
      assert (list_head_error == '0);
      a_sched_list_second :
      assert (list_second_error == '0);
    end
  end
`endif

`ifdef RO_FORMAL_FREE_TABLES
  // the list proofs take any table contents, so the tables are left out
  assign flowtab_ebrr_arrival_fresh_s2 = table_fresh_s2;
  assign flowtab_ebrr_arrival_ec_s2 = table_ec_s2;
  assign flowtab_ebrr_arrival_parity_error_s2 = table_parity_error;
  assign flowtab_ebrr_select_credit_s3 = table_credit_s3;
  assign flowtab_ebrr_select_phi_s3 = table_phi_s3;
  assign flowtab_ebrr_select_fresh_s3 = table_fresh_s3;
  assign flowtab_ebrr_select_parity_error_s3 = table_parity_error;
  assign flowtab_ebrr_select_phi_bad_s3 = table_phi_bad_s3;
  assign flowtab_ebrr_select_quantum_s3 = table_quantum_s3;
  assign flowtab_ebrr_sweep_parity_error = table_parity_error;
  assign flowtab_ebrr_sweep_flow = table_sweep_flow;
  assign sched_csr_quantum_read_value = '0;
  assign flowtab_ebrr_repair_busy = 1'b0;
  assign flowtab_ebrr_arrival_words_s2 = '0;
  assign flowtab_ebrr_release_words_s2 = '0;
  assign flowtab_alist_ahead_words_s2 = '0;
  assign flowtab_alist_held_credit = '0;
`else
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
      .alist_flowtab_head_flow_s2          (alist_ebrr_dequeue_flow_s2),
      .alist_flowtab_head_selected_s2      (1'b1),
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
      .csr_sched_quantum_write_valid       (quantum_write_valid),
      .csr_sched_quantum_write_flow        (quantum_write_flow),
      .csr_sched_quantum_write_value       (quantum_write_value),
      .csr_sched_quantum_read_flow         (quantum_read_flow),
      .sched_csr_quantum_read_value        (sched_csr_quantum_read_value)
  );
`endif

`ifdef RO_FORMAL_FREE_LISTS
  // the credit proof takes the list order from the list proof: a dequeue returns a queued flow
  assign alist_ebrr_dequeue_flow_s2 = list_head_s2;
  assign alist_ebrr_occupied = list_occupied;
  assign alist_flowtab_select_words_s2 = list_words_s2;
  assign alist_flowtab_ahead_flow_s2 = list_ahead_flow_s2;

  always_comb begin
    if (ebrr_alist_dequeue_valid_s2) begin
      assume ((u_ebrr.state_q[list_head_s2] == FLOW_QUEUED &&
               !(u_ebrr.select_valid_q && u_ebrr.select_flow_q == list_head_s2)) ||
              (ebrr_alist_activate_valid_s2 && ebrr_alist_activate_flow_s2 == list_head_s2) ||
              (ebrr_alist_requeue_valid_s2 && ebrr_alist_requeue_flow_s2 == list_head_s2));
    end
  end
`else
  ro_alist u_alist (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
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
      .alist_flowtab_head_flow_s2    (),
      .alist_flowtab_head_selected_s2(),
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
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
