module ro_accounting_checker
  import ro_pkg::*;
#(
    parameter int REF_W = ADDR_W + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    // guard totals
    input count_t                                 free_count,
    input count_t                                 queued_count,
    input count_t                                 open_count,
    input count_t                                 read_count,
    input logic                                   fatal_accounting,
    // free bitmap
    input logic   [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map_q,
    input logic   [NUM_BANKS-1:0][BANK_ADDR_W-1:0] first_q,
    input logic   [NUM_BANKS-1:0]                 first_valid_q,
    // buffer write, packet in and abort
    input logic                                   write_valid_s1,
    input addr_t                                  write_addr_s1,
    input logic                                   write_head_s1,
    input logic                                   write_tail_s1,
    input logic                                   write_poison_s1,
    input logic                                   pkt_in_valid_s1,
    input logic                                   abort_valid,
    // ingress stage 1
    input logic                                   xbar_ready,
    input logic                                   xbar_head,
    input len_t                                   intake_len_q,
    input logic   [1:0]                           intake_state_q,
    input logic                                   slot_load,
    input logic                                   skid_load,
    input logic                                   skid_busy_now,
    input logic                                   flit_valid_s1,
    input logic                                   flit_stomp_s1,
    input logic                                   flit_head_s1,
    input logic                                   flit_tail_s1,
    input logic                                   skid_valid_s1,
    input logic                                   skid_stomp_s1,
    input logic                                   skid_head_s1,
    input logic                                   skid_tail_s1,
    // flit links, read through the ports of the link array
    input logic   [BUF_FLITS-1:0]                 next_valid_q,
    input addr_t                                  link_open_last_q,
    input logic                                   link_open_q,
    input addr_t                                  follow_addr,
    input addr_t                                  follow_next,
    input logic                                   follow_is_last,
    input addr_t                                  drain_link_addr,
    input addr_t                                  drain_link_next,
    // arrival and packet queues
    input logic                                   arrival_valid_s2,
    input arrival_t                               arrival_s2,
    input logic                                   append_valid_s2,
    input pq_append_t                             append_s2,
    input logic                                   pop_valid_s2,
    input flow_t                                  pop_flow_s2,
    input grant_t                                 grant_s2,
    input logic   [NUM_FLOWS-1:0]                 pq_empty_q,
    input logic   [NUM_FLOWS-1:0]                 pq_one_q,
    input logic                                   pq_clear_valid_q,
    input flow_t                                  pq_clear_flow_q,
    input logic                                   pq_pending_valid_q,
    input flow_t                                  pq_pending_flow_q,
    input addr_t                                  pq_pending_addr_q,
    input logic   [1:0]                           pq_head_write_en,
    input flow_t  [1:0]                           pq_head_write_flow,
    input logic   [1:0][REF_W-1:0]                pq_head_write_data,
    input logic                                   pq_tail_write_en,
    input logic                                   pq_link_write_en,
    input addr_t                                  pq_link_write_addr,
    input flow_t  [PQ_LOOKUPS-1:0]                pq_lookup_flow,
    input logic   [PQ_LOOKUPS-1:0][REF_W-1:0]     pq_stored_head,
    input logic   [REF_W-1:0]                     pq_pending_next,
    input addr_t                                  pq_pending_tail,
    // scheduler side of the packet queues
    input logic                                   need_s2,
    input queue_head_t                            dequeue_head_s2,
    input logic                                   dequeue_appended_s2,
    input flow_t                                  ahead_flow_s2,
    input queue_head_t                            ahead_head_s2,
    input logic                                   activate_valid_s2,
    input flow_t                                  activate_flow_s2,
    input queue_head_t                            activate_head_s2,
    input logic                                   requeue_valid_s2,
    input flow_t                                  requeue_flow_s2,
    input queue_head_t                            requeue_head_s2,
    input flow_t                                  release_flow_s2,
    // list heads and the packet queue state kept for them
    input logic   [NUM_LISTS-1:0]                 list_occupied_q,
    input flow_t                                  list_head_q    [NUM_LISTS],
    input queue_head_t                            list_head_queue_q[NUM_LISTS],
    // read engine
    input logic                                   engine_active_q,
    input flow_t                                  engine_flow_q,
    input logic                                   engine_ready_q,
    input addr_t                                  engine_addr_q,
    input logic                                   engine_last_q,
    input len_t                                   engine_count_q,
    input logic                                   engine_ecc_stop_q,
    input logic                                   buffer_open_q,
    input addr_t                                  open_head_q,
    input logic                                   service_open_q,
    input logic                                   ram_read_s3,
    input addr_t                                  read_addr_s3,
    input logic                                   read_valid_s4,
    input logic                                   read_last_s4,
    input logic                                   read_added_s4,
    // drain engine
    input logic                                   drain_active_q,
    input addr_t                                  drain_addr_q,
    input len_t                                   drain_count_q,
    input logic                                   drain_pending_q,
    input addr_t                                  drain_pending_addr_q,
    input logic                                   drain_end_valid_q,
    input len_t                                   drain_end_len_q,
    input count_t                                 drain_unreported_q,
    input logic                                   drain_free_valid,
    input addr_t                                  drain_free_addr
);

  logic [REF_W-1:0] link_entry[BUF_FLITS];
  logic [REF_W-1:0] pq_head[NUM_FLOWS];
  addr_t pq_tail[NUM_FLOWS];
  logic [REF_W-1:0] pq_link[BUF_FLITS];

  count_t packets_q[NUM_FLOWS];
  queue_head_t queue_state[NUM_FLOWS];
  logic [BUF_FLITS-1:0] flit_error;
  logic [BUF_FLITS-1:0] open_flit_error;
  logic [BUF_FLITS-1:0] link_error;
  logic [BUF_FLITS-1:0] queued_error;
  logic [NUM_FLOWS-1:0] queue_error;
  logic [NUM_LISTS-1:0] list_head_error;
  logic [NUM_BANKS-1:0] bitmap_error;
  logic balance_ok;
  logic free_total_ok;
  logic open_total_ok;
  logic queued_total_ok;
  logic read_total_ok;
  logic follow_read_ok;
  logic drain_read_ok;
  logic [PQ_LOOKUPS-1:0] head_read_ok;
  logic pending_read_ok;
  logic buffer_open_ok;
  logic service_open_ok;
  logic open_head_ok;
  logic open_last_ok;
  logic open_end_ok;
  logic intake_state_ok;
  logic ready_room_ok;
  logic intake_room_ok;
  logic slot_ok;
  logic slot_body_ok;
  logic slot_stomp_ok;
  logic slot_head_ok;
  logic skid_ok;
  logic skid_body_ok;
  logic skid_head_ok;
  logic skid_stomp_ok;
  logic skid_order_ok;
  logic intake_open_ok;
  logic intake_closed_ok;
  logic arrival_ok;
  logic pq_pending_ok;
  logic append_ok;
  logic pop_ok;
  logic activate_key_ok;
  logic requeue_key_ok;
  logic ahead_lookup_ok;
  logic activate_lookup_ok;
  logic requeue_lookup_ok;
  logic engine_idle_ok;
  logic engine_ready_ok;
  logic engine_wait_ok;
  logic engine_s4_ok;
  logic engine_read_ok;
  logic drain_idle_ok;
  logic drain_active_ok;
  logic drain_pending_ok;
  logic drain_report_ok;
  logic drain_free_ok;

  // the arrays are split into slices at the full size, so the state keeps copies instead
  always_comb begin
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      link_entry[addr] = '0;
      pq_link[addr] = '0;
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      pq_head[flow] = '0;
      pq_tail[flow] = '0;
    end
  end

  ro_accounting_state #(
      .REF_W           (REF_W),
      .ARRAY_COPIES    (1'b1),
      .FLOW_COUNT_TREES(1'b0)
  ) u_state (.*);

  // the property
  a_acct_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance_ok)
  else $error("free %0d + queued %0d + open %0d - read %0d is not the buffer size",
              free_count, queued_count, open_count, read_count);

  a_acct_not_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) !fatal_accounting);

  // guard totals against the stored flits
  a_acct_free_total :
  assert property (@(posedge clk) disable iff (!rst_n) free_total_ok);

  a_acct_open_total :
  assert property (@(posedge clk) disable iff (!rst_n) open_total_ok);

  a_acct_queued_total :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total_ok);

  a_acct_read_total :
  assert property (@(posedge clk) disable iff (!rst_n) read_total_ok);

  a_acct_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) bitmap_error == '0);

  // stored flits, links and queued packets
  a_acct_flit :
  assert property (@(posedge clk) disable iff (!rst_n) flit_error == '0)
  else $error("stored flit state wrong at addresses %h", flit_error);

  a_acct_open_flit :
  assert property (@(posedge clk) disable iff (!rst_n) open_flit_error == '0)
  else $error("open packet flit wrong at addresses %h", open_flit_error);

  a_acct_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_error == '0)
  else $error("flit link wrong at addresses %h", link_error);

  a_acct_queued :
  assert property (@(posedge clk) disable iff (!rst_n) queued_error == '0)
  else $error("queued packet wrong at head addresses %h", queued_error);

  a_acct_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_error == '0)
  else $error("packet queue state wrong for flows %h", queue_error);

  a_acct_list_head :
  assert property (@(posedge clk) disable iff (!rst_n) list_head_error == '0)
  else $error("queue state of the list head wrong for lists %h", list_head_error);

  // array reads against the copies
  a_acct_follow_read :
  assert property (@(posedge clk) disable iff (!rst_n) follow_read_ok);

  a_acct_drain_read :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read_ok);

  for (genvar port = 0; port < PQ_LOOKUPS; port++) begin : g_head_read
    a_acct_head_read :
    assert property (@(posedge clk) disable iff (!rst_n) head_read_ok[port]);
  end

  a_acct_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n) pending_read_ok);

  // open packet at the buffer
  a_acct_buffer_open :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_open_ok);

  a_acct_service_open :
  assert property (@(posedge clk) disable iff (!rst_n) service_open_ok);

  a_acct_open_head :
  assert property (@(posedge clk) disable iff (!rst_n) open_head_ok);

  a_acct_open_last :
  assert property (@(posedge clk) disable iff (!rst_n) open_last_ok);

  a_acct_open_end :
  assert property (@(posedge clk) disable iff (!rst_n) open_end_ok);

  // ingress stage 1 against the open packet
  a_acct_intake_state :
  assert property (@(posedge clk) disable iff (!rst_n) intake_state_ok);

  a_acct_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready_room_ok);

  a_acct_intake_room :
  assert property (@(posedge clk) disable iff (!rst_n) intake_room_ok);

  a_acct_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok);

  a_acct_slot_body :
  assert property (@(posedge clk) disable iff (!rst_n) slot_body_ok);

  a_acct_slot_stomp :
  assert property (@(posedge clk) disable iff (!rst_n) slot_stomp_ok);

  a_acct_slot_head :
  assert property (@(posedge clk) disable iff (!rst_n) slot_head_ok);

  a_acct_skid :
  assert property (@(posedge clk) disable iff (!rst_n) skid_ok);

  a_acct_skid_body :
  assert property (@(posedge clk) disable iff (!rst_n) skid_body_ok);

  a_acct_skid_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_head_ok);

  a_acct_skid_stomp :
  assert property (@(posedge clk) disable iff (!rst_n) skid_stomp_ok);

  a_acct_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_order_ok);

  a_acct_intake_open :
  assert property (@(posedge clk) disable iff (!rst_n) intake_open_ok);

  a_acct_intake_closed :
  assert property (@(posedge clk) disable iff (!rst_n) intake_closed_ok);

  // arrival register
  a_acct_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_ok);

  a_acct_pq_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pq_pending_ok);

  // scheduler and buffer at the packet queues
  a_acct_append :
  assert property (@(posedge clk) disable iff (!rst_n) append_ok);

  a_acct_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ok);

  a_acct_activate_key :
  assert property (@(posedge clk) disable iff (!rst_n) activate_key_ok);

  a_acct_requeue_key :
  assert property (@(posedge clk) disable iff (!rst_n) requeue_key_ok);

  a_acct_ahead_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_lookup_ok);

  a_acct_activate_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) activate_lookup_ok);

  a_acct_requeue_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) requeue_lookup_ok);

  // read engine
  a_acct_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n) engine_idle_ok);

  a_acct_engine_ready :
  assert property (@(posedge clk) disable iff (!rst_n) engine_ready_ok);

  a_acct_engine_wait :
  assert property (@(posedge clk) disable iff (!rst_n) engine_wait_ok);

  a_acct_engine_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) engine_s4_ok);

  a_acct_engine_read :
  assert property (@(posedge clk) disable iff (!rst_n) engine_read_ok);

  // drain engine
  a_acct_drain_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain_idle_ok);

  a_acct_drain_active :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active_ok);

  a_acct_drain_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drain_pending_ok);

  a_acct_drain_report :
  assert property (@(posedge clk) disable iff (!rst_n) drain_report_ok);

  a_acct_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) drain_free_ok);

endmodule

bind ro_tm ro_accounting_checker u_accounting_checker (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .free_count          (fbuf_free_count),
    .queued_count        (u_guard.queued_total_q),
    .open_count          (ing_guard_open_count),
    .read_count          (fbuf_guard_read_count),
    .fatal_accounting    (guard_csr_fatal_accounting),
    .free_map_q          (u_fbuf.u_alloc.free_map_q),
    .first_q             (u_fbuf.u_alloc.first_q),
    .first_valid_q       (u_fbuf.u_alloc.first_valid_q),
    .write_valid_s1      (ing_fbuf_write_valid_s1),
    .write_addr_s1       (fbuf_ing_write_addr_s1),
    .write_head_s1       (ing_fbuf_write_s1.head),
    .write_tail_s1       (ing_fbuf_write_s1.tail),
    .write_poison_s1     (ing_fbuf_write_s1.poison),
    .pkt_in_valid_s1     (ing_guard_pkt_in_valid_s1),
    .abort_valid         (fbuf_ing_abort_valid),
    .xbar_ready          (xbar_ready),
    .xbar_head           (u_ingress.xbar_head),
    .intake_len_q        (u_ingress.intake_len_q),
    .intake_state_q      (u_ingress.intake_state_q),
    .slot_load           (u_ingress.slot_load),
    .skid_load           (u_ingress.skid_load),
    .skid_busy_now       (u_ingress.skid_busy_now),
    .flit_valid_s1       (u_ingress.flit_valid_s1),
    .flit_stomp_s1       (u_ingress.flit_stomp_s1),
    .flit_head_s1        (u_ingress.flit_s1.head),
    .flit_tail_s1        (u_ingress.flit_s1.tail),
    .skid_valid_s1       (u_ingress.skid_valid_s1),
    .skid_stomp_s1       (u_ingress.skid_stomp_s1),
    .skid_head_s1        (u_ingress.skid_flit_s1.head),
    .skid_tail_s1        (u_ingress.skid_flit_s1.tail),
    .next_valid_q        (u_fbuf.u_link.next_valid_q),
    .link_open_last_q    (u_fbuf.u_link.open_last_q),
    .link_open_q         (u_fbuf.u_link.open_q),
    .follow_addr         (u_fbuf.u_link.follow_addr),
    .follow_next         (u_fbuf.u_link.follow_next),
    .follow_is_last      (u_fbuf.u_link.follow_is_last),
    .drain_link_addr     (u_fbuf.u_link.drain_addr),
    .drain_link_next     (u_fbuf.u_link.drain_next),
    .arrival_valid_s2    (ing_sched_arrival_valid_s2),
    .arrival_s2          (ing_sched_arrival_s2),
    .append_valid_s2     (sched_fbuf_append_valid_s2),
    .append_s2           (sched_fbuf_append_s2),
    .pop_valid_s2        (sched_fbuf_pop_valid_s2),
    .pop_flow_s2         (sched_fbuf_pop_flow_s2),
    .grant_s2            (u_fbuf.grant_s2),
    .pq_empty_q          (u_fbuf.u_pq.empty_q),
    .pq_one_q            (u_fbuf.u_pq.one_q),
    .pq_clear_valid_q    (u_fbuf.u_pq.clear_valid_q),
    .pq_clear_flow_q     (u_fbuf.u_pq.clear_flow_q),
    .pq_pending_valid_q  (u_fbuf.u_pq.pending_valid_q),
    .pq_pending_flow_q   (u_fbuf.u_pq.pending_flow_q),
    .pq_pending_addr_q   (u_fbuf.u_pq.pending_addr_q),
    .pq_head_write_en    (u_fbuf.u_pq.head_write_en),
    .pq_head_write_flow  (u_fbuf.u_pq.head_write_flow),
    .pq_head_write_data  (u_fbuf.u_pq.head_write_data),
    .pq_tail_write_en    (u_fbuf.u_pq.tail_write_en),
    .pq_link_write_en    (u_fbuf.u_pq.link_write_en),
    .pq_link_write_addr  (u_fbuf.u_pq.append_tail),
    .pq_lookup_flow      (u_fbuf.u_pq.lookup_flow),
    .pq_stored_head      (u_fbuf.u_pq.stored_head),
    .pq_pending_next     (u_fbuf.u_pq.pending_next),
    .pq_pending_tail     (u_fbuf.u_pq.pending_tail),
    .need_s2             (fbuf_sched_need_s2),
    .dequeue_head_s2     (alist_fbuf_dequeue_head_s2),
    .dequeue_appended_s2 (alist_fbuf_dequeue_appended_s2),
    .ahead_flow_s2       (alist_fbuf_ahead_flow_s2),
    .ahead_head_s2       (fbuf_alist_ahead_head_s2),
    .activate_valid_s2   (ebrr_alist_activate_valid_s2),
    .activate_flow_s2    (ebrr_alist_activate_flow_s2),
    .activate_head_s2    (fbuf_alist_activate_head_s2),
    .requeue_valid_s2    (ebrr_alist_requeue_valid_s2),
    .requeue_flow_s2     (ebrr_alist_requeue_flow_s2),
    .requeue_head_s2     (fbuf_alist_requeue_head_s2),
    .release_flow_s2     (ebrr_flowtab_release_flow_s2),
    .list_occupied_q     (u_alist.occupied_q),
    .list_head_q         (u_alist.head_q),
    .list_head_queue_q   (u_alist.head_queue_q),
    .engine_active_q     (u_fbuf.u_read.active_q),
    .engine_flow_q       (u_fbuf.u_read.flow_q),
    .engine_ready_q      (u_fbuf.u_read.ready_q),
    .engine_addr_q       (u_fbuf.u_read.current_addr_q),
    .engine_last_q       (u_fbuf.u_read.current_last_q),
    .engine_count_q      (u_fbuf.u_read.count_q),
    .engine_ecc_stop_q   (u_fbuf.u_read.ecc_stop_q),
    .buffer_open_q       (u_fbuf.u_read.buffer_open_q),
    .open_head_q         (u_fbuf.u_read.open_head_q),
    .service_open_q      (u_fbuf.u_read.service_open_q),
    .ram_read_s3         (u_fbuf.ram_read_s3),
    .read_addr_s3        (u_fbuf.read_addr_s3),
    .read_valid_s4       (u_fbuf.read_valid_s4),
    .read_last_s4        (u_fbuf.last_s4),
    .read_added_s4       (u_fbuf.read_info_s4.added),
    .drain_active_q      (u_fbuf.u_drain.active_q),
    .drain_addr_q        (u_fbuf.u_drain.addr_q),
    .drain_count_q       (u_fbuf.u_drain.count_q),
    .drain_pending_q     (u_fbuf.u_drain.pending_q),
    .drain_pending_addr_q(u_fbuf.u_drain.pending_addr_q),
    .drain_end_valid_q   (u_fbuf.u_drain.end_valid_q),
    .drain_end_len_q     (u_fbuf.u_drain.end_q.len),
    .drain_unreported_q  (u_fbuf.u_drain.unreported_q),
    .drain_free_valid    (u_fbuf.drain_free_valid),
    .drain_free_addr     (u_fbuf.drain_free_addr)
);
