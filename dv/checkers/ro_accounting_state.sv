module ro_accounting_state
  import ro_pkg::*;
#(
    parameter int REF_W = ADDR_W + 1,
    // keep the link and packet queue arrays from their write ports instead of reading them
    parameter bit ARRAY_COPIES = 1'b1,
    // count each flow's queued packets as a balanced tree per flow instead of one histogram pass
    parameter bit FLOW_COUNT_TREES = 1'b1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // guard totals
    input  count_t                                 free_count,
    input  count_t                                 queued_count,
    input  count_t                                 open_count,
    input  count_t                                 read_count,
    // free bitmap
    input  logic   [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map_q,
    input  logic   [NUM_BANKS-1:0][BANK_ADDR_W-1:0] first_q,
    input  logic   [NUM_BANKS-1:0]                 first_valid_q,
    // buffer write, packet in and abort
    input  logic                                   write_valid_s1,
    input  addr_t                                  write_addr_s1,
    input  logic                                   write_head_s1,
    input  logic                                   write_tail_s1,
    input  logic                                   write_poison_s1,
    input  logic                                   pkt_in_valid_s1,
    input  logic                                   abort_valid,
    // ingress stage 1
    input  logic                                   xbar_ready,
    input  logic                                   xbar_head,
    input  len_t                                   intake_len_q,
    input  logic   [1:0]                           intake_state_q,
    input  logic                                   slot_load,
    input  logic                                   skid_load,
    input  logic                                   skid_busy_now,
    input  logic                                   flit_valid_s1,
    input  logic                                   flit_stomp_s1,
    input  logic                                   flit_head_s1,
    input  logic                                   flit_tail_s1,
    input  logic                                   skid_valid_s1,
    input  logic                                   skid_stomp_s1,
    input  logic                                   skid_head_s1,
    input  logic                                   skid_tail_s1,
    // flit links
    input  logic   [BUF_FLITS-1:0]                 next_valid_q,
    input  addr_t                                  link_open_last_q,
    input  logic                                   link_open_q,
    input  logic   [REF_W-1:0]                     link_entry     [BUF_FLITS],
    input  addr_t                                  follow_addr,
    input  addr_t                                  follow_next,
    input  logic                                   follow_is_last,
    input  addr_t                                  drain_link_addr,
    input  addr_t                                  drain_link_next,
    // arrival and packet queues
    input  logic                                   arrival_valid_s2,
    input  arrival_t                               arrival_s2,
    input  logic                                   append_valid_s2,
    input  pq_append_t                             append_s2,
    input  logic                                   pop_valid_s2,
    input  flow_t                                  pop_flow_s2,
    input  grant_t                                 grant_s2,
    input  logic   [NUM_FLOWS-1:0]                 pq_empty_q,
    input  logic   [NUM_FLOWS-1:0]                 pq_one_q,
    input  logic                                   pq_clear_valid_q,
    input  flow_t                                  pq_clear_flow_q,
    input  logic                                   pq_pending_valid_q,
    input  flow_t                                  pq_pending_flow_q,
    input  addr_t                                  pq_pending_addr_q,
    input  logic   [REF_W-1:0]                     pq_head        [NUM_FLOWS],
    input  addr_t                                  pq_tail        [NUM_FLOWS],
    input  logic   [REF_W-1:0]                     pq_link        [BUF_FLITS],
    input  logic   [1:0]                           pq_head_write_en,
    input  flow_t  [1:0]                           pq_head_write_flow,
    input  logic   [1:0][REF_W-1:0]                pq_head_write_data,
    input  logic                                   pq_tail_write_en,
    input  logic                                   pq_link_write_en,
    input  addr_t                                  pq_link_write_addr,
    input  flow_t  [PQ_LOOKUPS-1:0]                pq_lookup_flow,
    input  logic   [PQ_LOOKUPS-1:0][REF_W-1:0]     pq_stored_head,
    input  logic   [REF_W-1:0]                     pq_pending_next,
    input  addr_t                                  pq_pending_tail,
    // scheduler side of the packet queues
    input  logic                                   need_s2,
    input  queue_head_t                            dequeue_head_s2,
    input  logic                                   dequeue_appended_s2,
    input  flow_t                                  ahead_flow_s2,
    input  queue_head_t                            ahead_head_s2,
    input  logic                                   activate_valid_s2,
    input  flow_t                                  activate_flow_s2,
    input  queue_head_t                            activate_head_s2,
    input  logic                                   requeue_valid_s2,
    input  flow_t                                  requeue_flow_s2,
    input  queue_head_t                            requeue_head_s2,
    input  flow_t                                  release_flow_s2,
    // list heads and the packet queue state kept for them
    input  logic   [NUM_LISTS-1:0]                 list_occupied_q,
    input  flow_t                                  list_head_q    [NUM_LISTS],
    input  queue_head_t                            list_head_queue_q[NUM_LISTS],
    // read engine
    input  logic                                   engine_active_q,
    input  flow_t                                  engine_flow_q,
    input  logic                                   engine_ready_q,
    input  addr_t                                  engine_addr_q,
    input  logic                                   engine_last_q,
    input  len_t                                   engine_count_q,
    input  logic                                   engine_ecc_stop_q,
    input  logic                                   buffer_open_q,
    input  addr_t                                  open_head_q,
    input  logic                                   service_open_q,
    input  logic                                   ram_read_s3,
    input  addr_t                                  read_addr_s3,
    input  logic                                   read_valid_s4,
    input  logic                                   read_last_s4,
    input  logic                                   read_added_s4,
    // drain engine
    input  logic                                   drain_active_q,
    input  addr_t                                  drain_addr_q,
    input  len_t                                   drain_count_q,
    input  logic                                   drain_pending_q,
    input  addr_t                                  drain_pending_addr_q,
    input  logic                                   drain_end_valid_q,
    input  len_t                                   drain_end_len_q,
    input  count_t                                 drain_unreported_q,
    input  logic                                   drain_free_valid,
    input  addr_t                                  drain_free_addr,

    // shadow state the harnesses use
    output count_t                                 packets_q      [NUM_FLOWS],
    output queue_head_t                            queue_state    [NUM_FLOWS],

    // invariant violations, one bit per address, flow, list or bank
    output logic   [BUF_FLITS-1:0]                 flit_error,
    output logic   [BUF_FLITS-1:0]                 open_flit_error,
    output logic   [BUF_FLITS-1:0]                 link_error,
    output logic   [BUF_FLITS-1:0]                 queued_error,
    output logic   [NUM_FLOWS-1:0]                 queue_error,
    output logic   [NUM_LISTS-1:0]                 list_head_error,
    output logic   [NUM_BANKS-1:0]                 bitmap_error,

    // one result per assertion
    output logic                                   balance_ok,
    output logic                                   free_total_ok,
    output logic                                   open_total_ok,
    output logic                                   queued_total_ok,
    output logic                                   read_total_ok,
    output logic                                   follow_read_ok,
    output logic                                   drain_read_ok,
    output logic   [PQ_LOOKUPS-1:0]                head_read_ok,
    output logic                                   pending_read_ok,
    output logic                                   buffer_open_ok,
    output logic                                   service_open_ok,
    output logic                                   open_head_ok,
    output logic                                   open_last_ok,
    output logic                                   open_end_ok,
    output logic                                   intake_state_ok,
    output logic                                   ready_room_ok,
    output logic                                   intake_room_ok,
    output logic                                   slot_ok,
    output logic                                   slot_body_ok,
    output logic                                   slot_stomp_ok,
    output logic                                   slot_head_ok,
    output logic                                   skid_ok,
    output logic                                   skid_body_ok,
    output logic                                   skid_head_ok,
    output logic                                   skid_stomp_ok,
    output logic                                   skid_order_ok,
    output logic                                   intake_open_ok,
    output logic                                   intake_closed_ok,
    output logic                                   arrival_ok,
    output logic                                   pq_pending_ok,
    output logic                                   append_ok,
    output logic                                   pop_ok,
    output logic                                   activate_key_ok,
    output logic                                   requeue_key_ok,
    output logic                                   ahead_lookup_ok,
    output logic                                   activate_lookup_ok,
    output logic                                   requeue_lookup_ok,
    output logic                                   engine_idle_ok,
    output logic                                   engine_ready_ok,
    output logic                                   engine_wait_ok,
    output logic                                   engine_s4_ok,
    output logic                                   engine_read_ok,
    output logic                                   drain_idle_ok,
    output logic                                   drain_active_ok,
    output logic                                   drain_pending_ok,
    output logic                                   drain_report_ok,
    output logic                                   drain_free_ok
);

  localparam int SumW = COUNT_W + 2;
  localparam len_t LastPos = len_t'(MAX_PKT_LEN - 1);
  localparam logic [1:0] IntakeOpen = 2'd1;
  localparam logic [1:0] IntakeUnused = 2'd3;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [COUNT_W-1:0] queue_index_t;

  typedef struct packed {
    addr_t addr;
    logic  last;
  } link_t;

  // flit state kept beside the buffer
  logic [BUF_FLITS-1:0] stored;
  len_t position_q[BUF_FLITS];
  logic [BUF_FLITS-1:0] last_q;
  logic [BUF_FLITS-1:0] tail_q;
  logic [BUF_FLITS-1:0] uncounted_q;
  logic [BUF_FLITS-1:0] uncounted_d;
  logic [BUF_FLITS-1:0] aborted_q;
  logic [BUF_FLITS-1:0] aborted_d;
  len_t write_position;
  logic link_write;

  // the flit that links to each address, so that a flit has one predecessor by construction
  addr_t previous_q[BUF_FLITS];

  // views of the link and packet queue arrays
  link_t link_copy_q[BUF_FLITS];
  logic [BUF_FLITS-1:0] link_written_q;
  logic [REF_W-1:0] pq_head_copy_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] pq_head_written_q;
  addr_t pq_tail_copy_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] pq_tail_written_q;
  logic [REF_W-1:0] pq_link_copy_q[BUF_FLITS];
  logic [BUF_FLITS-1:0] pq_link_written_q;

  // packets in the packet queues, by head address, index 0 is the next packet popped
  logic [BUF_FLITS-1:0] queued_q;
  logic [BUF_FLITS-1:0] queued_d;
  flow_t queue_flow_q[BUF_FLITS];
  queue_index_t queue_index_q[BUF_FLITS];
  logic [NUM_FLOWS-1:0] pop_of_flow;
  logic [NUM_FLOWS-1:0] append_of_flow;

  // the first packet of each queue and the packet queued ahead of each head, so that the
  // queue order is stated between neighbours only
  addr_t first_packet_q[NUM_FLOWS];
  addr_t previous_packet_q[BUF_FLITS];

  // positions of the flits waiting in ingress stage 1
  len_t intake_position;
  len_t slot_position_q;
  len_t skid_position_q;

  // totals
  sum_t stored_total;
  sum_t uncounted_total;
  sum_t counted_total;
  count_t queued_of_flow[NUM_FLOWS];

  always_comb begin
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      stored[addr] = !free_map_q[addr/BANK_DEPTH][addr%BANK_DEPTH];
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      pop_of_flow[flow] = pop_valid_s2 && pop_flow_s2 == flow_t'(flow);
      append_of_flow[flow] = append_valid_s2 && append_s2.flow == flow_t'(flow);
    end
  end

  // flit positions, end marks, packet-in and abort state
  assign write_position = write_head_s1 ? '0 : position_q[link_open_last_q] + 1'b1;
  assign link_write = write_valid_s1 && !write_head_s1 && link_open_q;

  always_comb begin
    uncounted_d = uncounted_q;
    aborted_d = aborted_q;
    if (write_valid_s1) begin
      uncounted_d[write_addr_s1] = 1'b1;
      aborted_d[write_addr_s1] = 1'b0;
    end
    if (abort_valid) begin
      aborted_d = aborted_d | uncounted_d;
    end
    if (pkt_in_valid_s1) begin
      uncounted_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncounted_q <= '0;
      aborted_q <= '0;
      last_q <= '0;
      tail_q <= '0;
      for (int addr = 0; addr < BUF_FLITS; addr++) begin
        position_q[addr] <= '0;
        previous_q[addr] <= '0;
      end
    end else begin
      uncounted_q <= uncounted_d;
      aborted_q <= aborted_d;
      if (write_valid_s1) begin
        position_q[write_addr_s1] <= write_position;
        last_q[write_addr_s1] <= write_tail_s1 || write_poison_s1;
        tail_q[write_addr_s1] <= write_tail_s1;
      end
      if (link_write) begin
        previous_q[write_addr_s1] <= link_open_last_q;
      end
    end
  end

  // array views
  if (ARRAY_COPIES) begin : g_copies
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_written_q <= '0;
        pq_head_written_q <= '0;
        pq_tail_written_q <= '0;
        pq_link_written_q <= '0;
      end else begin
        if (link_write) begin
          link_written_q[link_open_last_q] <= 1'b1;
        end
        for (int port = 0; port < 2; port++) begin
          if (pq_head_write_en[port]) begin
            pq_head_written_q[pq_head_write_flow[port]] <= 1'b1;
          end
        end
        if (pq_tail_write_en) begin
          pq_tail_written_q[append_s2.flow] <= 1'b1;
        end
        if (pq_link_write_en) begin
          pq_link_written_q[pq_link_write_addr] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (link_write) begin
        link_copy_q[link_open_last_q] <= '{
            addr: write_addr_s1,
            last: write_tail_s1 || write_poison_s1
        };
      end
      for (int port = 0; port < 2; port++) begin
        if (pq_head_write_en[port]) begin
          pq_head_copy_q[pq_head_write_flow[port]] <= pq_head_write_data[port];
        end
      end
      if (pq_tail_write_en) begin
        pq_tail_copy_q[append_s2.flow] <= append_s2.head_addr;
      end
      if (pq_link_write_en) begin
        pq_link_copy_q[pq_link_write_addr] <= {append_s2.head_addr, append_s2.single};
      end
    end
  end else begin : g_arrays
    assign link_written_q = '1;
    assign pq_head_written_q = '1;
    assign pq_tail_written_q = '1;
    assign pq_link_written_q = '1;

    always_comb begin
      for (int addr = 0; addr < BUF_FLITS; addr++) begin
        link_copy_q[addr] = link_entry[addr];
        pq_link_copy_q[addr] = pq_link[addr];
      end
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        pq_head_copy_q[flow] = pq_head[flow];
        pq_tail_copy_q[flow] = pq_tail[flow];
      end
    end
  end

  // queue membership
  always_comb begin
    queued_d = queued_q;
    if (append_valid_s2) begin
      queued_d[append_s2.head_addr] = 1'b1;
    end
    if (pop_valid_s2) begin
      queued_d[grant_s2.head_addr] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        packets_q[flow] <= '0;
      end
      for (int addr = 0; addr < BUF_FLITS; addr++) begin
        queue_flow_q[addr]  <= '0;
        queue_index_q[addr] <= '0;
        previous_packet_q[addr] <= '0;
      end
    end else begin
      queued_q <= queued_d;
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        packets_q[flow] <= packets_q[flow] + count_t'(append_of_flow[flow]) -
            count_t'(pop_of_flow[flow]);
      end
      for (int addr = 0; addr < BUF_FLITS; addr++) begin
        if (pop_of_flow[queue_flow_q[addr]]) begin
          queue_index_q[addr] <= queue_index_q[addr] - 1'b1;
        end
      end
      if (append_valid_s2) begin
        queue_flow_q[append_s2.head_addr] <= append_s2.flow;
        queue_index_q[append_s2.head_addr] <= queue_index_t'(packets_q[append_s2.flow]) -
            queue_index_t'(pop_of_flow[append_s2.flow]);
        previous_packet_q[append_s2.head_addr] <= pq_tail_copy_q[append_s2.flow];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        first_packet_q[flow] <= '0;
      end
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        if (pop_of_flow[flow] && packets_q[flow] > count_t'(1)) begin
          first_packet_q[flow] <= addr_t'(pq_link_copy_q[first_packet_q[flow]] >> 1);
        end else if (append_of_flow[flow] && (pop_of_flow[flow] || packets_q[flow] == '0)) begin
          first_packet_q[flow] <= append_s2.head_addr;
        end
      end
    end
  end

  // the queue state that a pop or a lookup must see, an empty queue forwards the append
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      queue_state[flow].empty = packets_q[flow] == '0;
      queue_state[flow].one = packets_q[flow] == count_t'(1);
      if (packets_q[flow] == '0) begin
        queue_state[flow].head_addr = append_s2.head_addr;
        queue_state[flow].single = append_s2.single;
      end else begin
        queue_state[flow].head_addr = first_packet_q[flow];
        queue_state[flow].single = last_q[first_packet_q[flow]];
      end
    end
  end

  // ingress stage 1 positions
  assign intake_position = xbar_head ? '0 : intake_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_position_q <= '0;
      skid_position_q <= '0;
    end else begin
      if (slot_load) begin
        slot_position_q <= skid_busy_now ? skid_position_q : intake_position;
      end
      if (skid_load) begin
        skid_position_q <= intake_position;
      end
    end
  end

  // totals
  // Counts are summed as balanced trees, because the solvers proved a chain of adders far more
  // slowly in the induction step.
  function automatic sum_t count_ones(logic [BUF_FLITS-1:0] bits);
    sum_t partial[BUF_FLITS];
    for (int index = 0; index < BUF_FLITS; index++) begin
      partial[index] = sum_t'(bits[index]);
    end
    for (int width = BUF_FLITS / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  always_comb begin
    stored_total = count_ones(stored);
    uncounted_total = count_ones(stored & uncounted_q);
    counted_total = stored_total - uncounted_total;
  end

  // stored flits
  always_comb begin
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      flit_error[addr] = 1'b0;
      open_flit_error[addr] = 1'b0;
      if (stored[addr]) begin
        flit_error[addr] = position_q[addr] > LastPos ||
            (!tail_q[addr] && position_q[addr] >= LastPos) ||
            (tail_q[addr] && next_valid_q[addr]) ||
            (!last_q[addr] && !next_valid_q[addr] && !aborted_q[addr] &&
             !(uncounted_q[addr] && buffer_open_q && link_open_last_q == addr_t'(addr)));
        open_flit_error[addr] = uncounted_q[addr] &&
            (aborted_q[addr] || !buffer_open_q ||
             (position_q[addr] == '0 &&
              (open_head_q != addr_t'(addr) ||
               (service_open_q && !(engine_ready_q && engine_addr_q == addr_t'(addr) &&
                                    engine_count_q == '0)))));
      end
    end
  end

  // stored links
  always_comb begin
    addr_t next;
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      next = link_copy_q[addr].addr;
      link_error[addr] = 1'b0;
      if (stored[addr] && next_valid_q[addr]) begin
        link_error[addr] = !link_written_q[addr] || !stored[next] ||
            previous_q[next] != addr_t'(addr) ||
            position_q[next] != position_q[addr] + 1'b1 ||
            uncounted_q[next] != uncounted_q[addr] ||
            aborted_q[next] != aborted_q[addr] ||
            link_copy_q[addr].last != last_q[next] || queued_q[next] ||
            (arrival_valid_s2 && arrival_s2.head_addr == next) ||
            (engine_active_q && engine_ready_q && engine_addr_q == next) ||
            (drain_active_q && drain_addr_q == next) ||
            (drain_pending_q && drain_pending_addr_q == next);
      end
    end
  end

  // queued packets
  // The trees suit the induction step, and the histogram pass suits a long simulation at the full
  // size, where a tree per flow costs NUM_FLOWS times BUF_FLITS compares in every cycle.
  if (FLOW_COUNT_TREES) begin : g_flow_trees
    always_comb begin
      logic [BUF_FLITS-1:0] of_flow;
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        for (int addr = 0; addr < BUF_FLITS; addr++) begin
          of_flow[addr] = queued_q[addr] && queue_flow_q[addr] == flow_t'(flow);
        end
        queued_of_flow[flow] = count_t'(count_ones(of_flow));
      end
    end
  end else begin : g_flow_histogram
    always_comb begin
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        queued_of_flow[flow] = '0;
      end
      for (int addr = 0; addr < BUF_FLITS; addr++) begin
        if (queued_q[addr]) begin
          queued_of_flow[queue_flow_q[addr]] = queued_of_flow[queue_flow_q[addr]] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    addr_t next;
    addr_t previous;
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      next = addr_t'(pq_link_copy_q[addr] >> 1);
      previous = previous_packet_q[addr];
      queued_error[addr] = 1'b0;
      if (queued_q[addr]) begin
        queued_error[addr] = !stored[addr] || position_q[addr] != '0 || aborted_q[addr] ||
            count_t'(queue_index_q[addr]) >= packets_q[queue_flow_q[addr]] ||
            (queue_index_q[addr] == '0 ? first_packet_q[queue_flow_q[addr]] != addr_t'(addr) :
             !queued_q[previous] || queue_flow_q[previous] != queue_flow_q[addr] ||
             queue_index_q[previous] + 1'b1 != queue_index_q[addr] ||
             !pq_link_written_q[previous] ||
             addr_t'(pq_link_copy_q[previous] >> 1) != addr_t'(addr)) ||
            (engine_active_q && engine_ready_q && engine_addr_q == addr_t'(addr)) ||
            (drain_active_q && drain_addr_q == addr_t'(addr)) ||
            (drain_pending_q && drain_pending_addr_q == addr_t'(addr));
        if (count_t'(queue_index_q[addr]) + 1'b1 < packets_q[queue_flow_q[addr]]) begin
          queued_error[addr] = queued_error[addr] || !pq_link_written_q[addr] ||
              !queued_q[next] || queue_flow_q[next] != queue_flow_q[addr] ||
              queue_index_q[next] != queue_index_q[addr] + 1'b1 ||
              pq_link_copy_q[addr][0] != last_q[next];
        end
      end
    end
  end

  // per-flow queue state
  always_comb begin
    logic pending;
    logic cleared;
    logic one_now;
    logic empty_now;
    logic [REF_W-1:0] head;
    addr_t head_addr;
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      pending = pq_pending_valid_q && pq_pending_flow_q == flow_t'(flow);
      cleared = pq_clear_valid_q && pq_clear_flow_q == flow_t'(flow);
      empty_now = pq_empty_q[flow] || cleared;
      head = pending ? pq_link_copy_q[pq_pending_addr_q] : pq_head_copy_q[flow];
      head_addr = addr_t'(head >> 1);
      one_now = pending ? (head_addr == pq_tail_copy_q[flow]) : pq_one_q[flow] && !cleared;
      queue_error[flow] = empty_now != (packets_q[flow] == '0) ||
          queued_of_flow[flow] != packets_q[flow] || (pending && packets_q[flow] == '0);
      if (packets_q[flow] != '0) begin
        queue_error[flow] = queue_error[flow] || one_now != (packets_q[flow] == count_t'(1)) ||
            !(pending ? pq_link_written_q[pq_pending_addr_q] : pq_head_written_q[flow]) ||
            !pq_tail_written_q[flow] ||
            !queued_q[head_addr] || queue_flow_q[head_addr] != flow_t'(flow) ||
            queue_index_q[head_addr] != '0 || head[0] != last_q[head_addr] ||
            !queued_q[pq_tail_copy_q[flow]] ||
            queue_flow_q[pq_tail_copy_q[flow]] != flow_t'(flow) ||
            count_t'(queue_index_q[pq_tail_copy_q[flow]]) != packets_q[flow] - 1'b1;
      end
    end
  end

  // queue state kept for each list head
  always_comb begin
    flow_t flow;
    queue_head_t queue;
    for (int list = 0; list < NUM_LISTS; list++) begin
      flow = list_head_q[list];
      queue = list_head_queue_q[list];
      list_head_error[list] = 1'b0;
      if (list_occupied_q[list]) begin
        list_head_error[list] = queue.empty != (packets_q[flow] == '0) ||
            queue.one != (packets_q[flow] == count_t'(1)) ||
            (packets_q[flow] != '0 &&
             (!queued_q[queue.head_addr] || queue_flow_q[queue.head_addr] != flow ||
              queue_index_q[queue.head_addr] != '0 || queue.single != last_q[queue.head_addr]));
      end
    end
  end

  // free bitmap
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bitmap_error[bank] = first_valid_q[bank] != (free_map_q[bank] != '0) ||
          (first_valid_q[bank] && !free_map_q[bank][first_q[bank]]);
    end
  end

  // guard totals against the stored flits
  assign balance_ok = sum_t'(free_count) + sum_t'(queued_count) + sum_t'(open_count) -
      sum_t'(read_count) == sum_t'(BUF_FLITS);
  assign free_total_ok = sum_t'(free_count) + stored_total == sum_t'(BUF_FLITS);
  assign open_total_ok = sum_t'(open_count) ==
      uncounted_total + (service_open_q ? sum_t'(engine_count_q) : '0);
  assign queued_total_ok = sum_t'(queued_count) == counted_total + sum_t'(drain_unreported_q) +
      (service_open_q ? '0 : sum_t'(engine_count_q));
  assign read_total_ok = sum_t'(read_count) == sum_t'(engine_count_q) + sum_t'(drain_unreported_q);

  // array reads against the copies
  assign follow_read_ok = !next_valid_q[follow_addr] ||
      (link_written_q[follow_addr] && follow_next == link_copy_q[follow_addr].addr &&
       follow_is_last == link_copy_q[follow_addr].last);
  assign drain_read_ok = !(drain_active_q && next_valid_q[drain_link_addr]) ||
      drain_link_next == link_copy_q[drain_link_addr].addr;

  for (genvar port = 0; port < PQ_LOOKUPS; port++) begin : g_head_read
    assign head_read_ok[port] = !pq_head_written_q[pq_lookup_flow[port]] ||
        pq_stored_head[port] == pq_head_copy_q[pq_lookup_flow[port]];
  end

  assign pending_read_ok = !pq_pending_valid_q ||
      (pq_pending_next == pq_link_copy_q[pq_pending_addr_q] &&
       pq_pending_tail == pq_tail_copy_q[pq_pending_flow_q]);

  // open packet at the buffer
  assign buffer_open_ok = buffer_open_q == (open_count != '0);
  assign service_open_ok = !service_open_q || (buffer_open_q && engine_active_q);
  assign open_head_ok = !(buffer_open_q && !service_open_q) ||
      (stored[open_head_q] && uncounted_q[open_head_q] && position_q[open_head_q] == '0);
  assign open_last_ok = !buffer_open_q ||
      (link_open_q && uncounted_q[link_open_last_q] && !tail_q[link_open_last_q] &&
       position_q[link_open_last_q] < LastPos &&
       sum_t'(open_count) == sum_t'(position_q[link_open_last_q]) + 1'b1);
  assign open_end_ok = !(link_open_q && uncounted_q[link_open_last_q]) ||
      (buffer_open_q && !(stored[link_open_last_q] && next_valid_q[link_open_last_q]));

  // ingress stage 1 against the open packet
  assign intake_state_ok = intake_state_q != IntakeUnused;
  assign ready_room_ok = !xbar_ready ||
      2'(flit_valid_s1) + 2'(flit_stomp_s1) + 2'(skid_valid_s1) + 2'(skid_stomp_s1) <= 2'd1;
  assign intake_room_ok = sum_t'(free_count) >= sum_t'(flit_valid_s1) + sum_t'(flit_stomp_s1) +
      sum_t'(skid_valid_s1) + sum_t'(skid_stomp_s1) +
      (intake_state_q == IntakeOpen ? sum_t'(MAX_PKT_LEN) - sum_t'(intake_len_q) : '0);
  assign slot_ok = !flit_valid_s1 ||
      (flit_head_s1 == (slot_position_q == '0) && slot_position_q <= LastPos &&
       (flit_tail_s1 || slot_position_q < LastPos));
  assign slot_body_ok = !(flit_valid_s1 && !flit_head_s1) ||
      (!flit_stomp_s1 && buffer_open_q && position_q[link_open_last_q] < slot_position_q);
  assign slot_stomp_ok = !flit_stomp_s1 ||
      (buffer_open_q && (!flit_valid_s1 || flit_head_s1) &&
       (!flit_valid_s1 || (!skid_valid_s1 && !skid_stomp_s1)));
  assign slot_head_ok = !(flit_valid_s1 && flit_head_s1 && !flit_stomp_s1) || !buffer_open_q;
  assign skid_ok = !skid_valid_s1 ||
      (skid_head_s1 == (skid_position_q == '0) && skid_position_q <= LastPos &&
       (skid_tail_s1 || skid_position_q < LastPos));
  assign skid_body_ok = !(skid_valid_s1 && !skid_head_s1) ||
      (!skid_stomp_s1 && flit_valid_s1 && !flit_tail_s1 && slot_position_q < skid_position_q);
  assign skid_head_ok = !(skid_valid_s1 && skid_head_s1 && !skid_stomp_s1 && flit_valid_s1) ||
      flit_tail_s1;
  assign skid_stomp_ok = !skid_stomp_s1 || (flit_valid_s1 && !flit_tail_s1 && !flit_stomp_s1);
  assign skid_order_ok = !(skid_valid_s1 || skid_stomp_s1) || flit_valid_s1 || flit_stomp_s1;
  assign intake_open_ok = intake_state_q != IntakeOpen ||
      (intake_len_q <= LastPos && intake_len_q != '0 &&
       (skid_valid_s1 ? !skid_tail_s1 && skid_position_q < intake_len_q :
        flit_valid_s1 ? !flit_tail_s1 && slot_position_q < intake_len_q && !skid_stomp_s1 :
        !flit_stomp_s1 && !skid_stomp_s1 && buffer_open_q &&
        position_q[link_open_last_q] < intake_len_q));
  assign intake_closed_ok = intake_state_q == IntakeOpen ||
      (skid_valid_s1 ? skid_tail_s1 :
       flit_valid_s1 && !skid_stomp_s1 ? flit_tail_s1 :
       flit_stomp_s1 || skid_stomp_s1 || !buffer_open_q);

  // arrival register and packet queue update
  assign arrival_ok = !arrival_valid_s2 ||
      (stored[arrival_s2.head_addr] && position_q[arrival_s2.head_addr] == '0 &&
       arrival_s2.single == last_q[arrival_s2.head_addr] &&
       !aborted_q[arrival_s2.head_addr] && !queued_q[arrival_s2.head_addr] &&
       !(engine_active_q && engine_ready_q && engine_addr_q == arrival_s2.head_addr) &&
       !(drain_active_q && drain_addr_q == arrival_s2.head_addr) &&
       !(drain_pending_q && drain_pending_addr_q == arrival_s2.head_addr));
  assign pq_pending_ok = !pq_pending_valid_q ||
      (!queued_q[pq_pending_addr_q] &&
       !(pq_clear_valid_q && pq_clear_flow_q == pq_pending_flow_q));

  // Scheduler and buffer meet at the packet queues. The scheduler appends every arrival and
  // pops with the queue state that it kept, and the buffer looks up the state for the flows it
  // is keyed with. An empty queue forwards this cycle's append.
  function automatic logic queue_matches(queue_head_t seen, queue_head_t expected);
    return seen.empty == expected.empty && seen.head_addr == expected.head_addr &&
        seen.single == expected.single && (seen.empty || seen.one == expected.one);
  endfunction

  assign append_ok = append_valid_s2 == arrival_valid_s2 &&
      (!arrival_valid_s2 || (append_s2.flow == arrival_s2.flow &&
                             append_s2.head_addr == arrival_s2.head_addr &&
                             append_s2.single == arrival_s2.single));
  assign pop_ok = !pop_valid_s2 ||
      (need_s2 && packets_q[pop_flow_s2] + count_t'(append_of_flow[pop_flow_s2]) != '0 &&
       queue_matches(dequeue_head_s2, queue_state[pop_flow_s2]) &&
       dequeue_appended_s2 == append_of_flow[pop_flow_s2]);
  assign activate_key_ok = !(activate_valid_s2 && activate_flow_s2 != release_flow_s2) ||
      (append_of_flow[activate_flow_s2] && packets_q[activate_flow_s2] == '0);
  assign requeue_key_ok = !requeue_valid_s2 || requeue_flow_s2 == release_flow_s2 ||
      (engine_active_q && requeue_flow_s2 == engine_flow_q);
  assign ahead_lookup_ok = queue_matches(ahead_head_s2, queue_state[ahead_flow_s2]);
  assign activate_lookup_ok = activate_flow_s2 != release_flow_s2 ||
      queue_matches(activate_head_s2, queue_state[release_flow_s2]);
  assign requeue_lookup_ok =
      !(requeue_flow_s2 == release_flow_s2 ||
        (engine_active_q && requeue_flow_s2 == engine_flow_q)) ||
      queue_matches(requeue_head_s2, queue_state[requeue_flow_s2]);

  // read engine
  assign engine_idle_ok = engine_active_q ||
      (engine_count_q == '0 && !engine_ready_q && !engine_ecc_stop_q);
  assign engine_ready_ok = !(engine_active_q && engine_ready_q) ||
      (stored[engine_addr_q] && position_q[engine_addr_q] == engine_count_q &&
       engine_last_q == last_q[engine_addr_q] &&
       uncounted_q[engine_addr_q] == service_open_q && !aborted_q[engine_addr_q] &&
       !(drain_active_q && drain_addr_q == engine_addr_q) &&
       !(drain_pending_q && drain_pending_addr_q == engine_addr_q));
  assign engine_wait_ok = !(engine_active_q && !engine_ready_q) ||
      (!stored[engine_addr_q] && !next_valid_q[engine_addr_q] && service_open_q &&
       link_open_q && link_open_last_q == engine_addr_q &&
       position_q[engine_addr_q] + 1'b1 == engine_count_q && !last_q[engine_addr_q]);
  assign engine_s4_ok = !(read_valid_s4 && !read_last_s4 && !read_added_s4) ||
      (engine_active_q && !drain_pending_q && engine_count_q != '0);
  assign engine_read_ok = !ram_read_s3 ||
      (engine_active_q && engine_ready_q && read_addr_s3 == engine_addr_q);

  // drain engine
  assign drain_idle_ok = drain_active_q || (drain_count_q == '0 && !drain_pending_q);
  assign drain_active_ok = !drain_active_q ||
      (stored[drain_addr_q] && !uncounted_q[drain_addr_q] &&
       drain_count_q <= position_q[drain_addr_q]);
  assign drain_pending_ok = !drain_pending_q ||
      (stored[drain_pending_addr_q] && !uncounted_q[drain_pending_addr_q] &&
       drain_pending_addr_q != drain_addr_q && !engine_ecc_stop_q);
  assign drain_report_ok = sum_t'(drain_unreported_q) ==
      (drain_active_q ? sum_t'(drain_count_q) : '0) +
      (drain_end_valid_q ? sum_t'(drain_end_len_q) : '0) &&
      (!drain_end_valid_q || (drain_end_len_q != '0 && drain_end_len_q <= len_t'(MAX_PKT_LEN)));
  assign drain_free_ok = !drain_free_valid || (drain_active_q && drain_free_addr == drain_addr_q);

endmodule
