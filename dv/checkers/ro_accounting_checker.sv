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
    // flit links, written and read through the ports of the link array
    input logic   [BUF_FLITS-1:0]                 next_valid_q,
    input logic                                   link_write,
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
    // list heads and the packet queue state kept for them
    input logic   [NUM_LISTS-1:0]                 list_occupied_q,
    input flow_t                                  list_head_q    [NUM_LISTS],
    input queue_head_t                            list_head_queue_q[NUM_LISTS],
    // read engine
    input logic                                   engine_active_q,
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

  // copies of the link and packet queue arrays, taken from their write ports
  link_t link_copy_q[BUF_FLITS];
  logic [BUF_FLITS-1:0] link_written_q;
  logic [REF_W-1:0] pq_head_copy_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] pq_head_written_q;
  addr_t pq_tail_copy_q[NUM_FLOWS];
  logic [NUM_FLOWS-1:0] pq_tail_written_q;
  logic [REF_W-1:0] pq_link_copy_q[BUF_FLITS];
  logic [BUF_FLITS-1:0] pq_link_written_q;

  // packets in the packet queues, by head address
  count_t packets_q[NUM_FLOWS];
  logic [BUF_FLITS-1:0] queued_q;
  logic [BUF_FLITS-1:0] queued_d;
  flow_t queue_flow_q[BUF_FLITS];
  queue_index_t queue_index_q[BUF_FLITS];
  logic [NUM_FLOWS-1:0] pop_of_flow;

  // positions of the flits waiting in ingress stage 1
  len_t intake_position;
  len_t slot_position_q;
  len_t skid_position_q;

  // totals
  sum_t stored_total;
  sum_t uncounted_total;
  sum_t counted_total;
  sum_t balance;
  count_t queued_of_flow[NUM_FLOWS];
  logic [BUF_FLITS-1:0] predecessors_many;
  logic [BUF_FLITS-1:0] predecessor_seen;

  // invariant violations, one bit per address or flow
  logic [BUF_FLITS-1:0] flit_error;
  logic [BUF_FLITS-1:0] link_error;
  logic [BUF_FLITS-1:0] open_flit_error;
  logic [BUF_FLITS-1:0] queued_error;
  logic [NUM_FLOWS-1:0] queue_error;
  logic [NUM_LISTS-1:0] list_head_error;
  logic [NUM_BANKS-1:0] bitmap_error;

  always_comb begin
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      stored[addr] = !free_map_q[addr/BANK_DEPTH][addr%BANK_DEPTH];
    end
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      pop_of_flow[flow] = pop_valid_s2 && pop_flow_s2 == flow_t'(flow);
    end
  end

  // flit positions, end marks, packet-in and abort state
  assign write_position = write_head_s1 ? '0 : position_q[link_open_last_q] + 1'b1;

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
      end
    end else begin
      uncounted_q <= uncounted_d;
      aborted_q <= aborted_d;
      if (write_valid_s1) begin
        position_q[write_addr_s1] <= write_position;
        last_q[write_addr_s1] <= write_tail_s1 || write_poison_s1;
        tail_q[write_addr_s1] <= write_tail_s1;
      end
    end
  end

  // array copies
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

  // queue membership, index 0 is the next packet popped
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
      end
    end else begin
      queued_q <= queued_d;
      for (int flow = 0; flow < NUM_FLOWS; flow++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(append_valid_s2 && append_s2.flow == flow_t'(flow)) -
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
  always_comb begin
    stored_total = '0;
    uncounted_total = '0;
    counted_total = '0;
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      stored_total = stored_total + sum_t'(stored[addr]);
      uncounted_total = uncounted_total + sum_t'(stored[addr] && uncounted_q[addr]);
      counted_total = counted_total + sum_t'(stored[addr] && !uncounted_q[addr]);
    end
  end

  assign balance = sum_t'(free_count) + sum_t'(queued_count) + sum_t'(open_count) -
      sum_t'(read_count);

  // a stored flit has at most one stored predecessor
  always_comb begin
    predecessor_seen  = '0;
    predecessors_many = '0;
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      if (stored[addr] && next_valid_q[addr]) begin
        predecessors_many[link_copy_q[addr].addr] = predecessors_many[link_copy_q[addr].addr] ||
            predecessor_seen[link_copy_q[addr].addr];
        predecessor_seen[link_copy_q[addr].addr] = 1'b1;
      end
    end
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

  // stored links, read through the copy
  always_comb begin
    addr_t next;
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      next = link_copy_q[addr].addr;
      link_error[addr] = 1'b0;
      if (stored[addr] && next_valid_q[addr]) begin
        link_error[addr] = !link_written_q[addr] || !stored[next] ||
            position_q[next] != position_q[addr] + 1'b1 ||
            uncounted_q[next] != uncounted_q[addr] ||
            aborted_q[next] != aborted_q[addr] ||
            link_copy_q[addr].last != last_q[next] ||
            predecessors_many[next] || queued_q[next] ||
            (arrival_valid_s2 && arrival_s2.head_addr == next) ||
            (engine_active_q && engine_ready_q && engine_addr_q == next) ||
            (drain_active_q && drain_addr_q == next) ||
            (drain_pending_q && drain_pending_addr_q == next);
      end
    end
  end

  // queued packets
  always_comb begin
    addr_t next;
    for (int flow = 0; flow < NUM_FLOWS; flow++) begin
      queued_of_flow[flow] = '0;
    end
    for (int addr = 0; addr < BUF_FLITS; addr++) begin
      next = addr_t'(pq_link_copy_q[addr] >> 1);
      queued_error[addr] = 1'b0;
      if (queued_q[addr]) begin
        queued_of_flow[queue_flow_q[addr]] = queued_of_flow[queue_flow_q[addr]] + 1'b1;
        queued_error[addr] = !stored[addr] || position_q[addr] != '0 || aborted_q[addr] ||
            count_t'(queue_index_q[addr]) >= packets_q[queue_flow_q[addr]] ||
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

  // the property
  a_acct_balance :
  assert property (@(posedge clk) disable iff (!rst_n) balance == sum_t'(BUF_FLITS))
  else $error("free %0d + queued %0d + open %0d - read %0d is not the buffer size",
              free_count, queued_count, open_count, read_count);

  a_acct_not_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) !fatal_accounting);

  // guard totals against the stored flits
  a_acct_free_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(free_count) + stored_total == sum_t'(BUF_FLITS));

  a_acct_open_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(open_count) ==
                   uncounted_total + (service_open_q ? sum_t'(engine_count_q) : '0));

  a_acct_queued_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(queued_count) == counted_total + sum_t'(drain_unreported_q) +
                   (service_open_q ? '0 : sum_t'(engine_count_q)));

  a_acct_read_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(read_count) == sum_t'(engine_count_q) + sum_t'(drain_unreported_q));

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
  assert property (@(posedge clk) disable iff (!rst_n)
                   next_valid_q[follow_addr] |->
                   link_written_q[follow_addr] && follow_next == link_copy_q[follow_addr].addr &&
                   follow_is_last == link_copy_q[follow_addr].last);

  a_acct_drain_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_active_q && next_valid_q[drain_link_addr] |->
                   drain_link_next == link_copy_q[drain_link_addr].addr);

  for (genvar port = 0; port < PQ_LOOKUPS; port++) begin : g_head_read
    a_acct_head_read :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pq_head_written_q[pq_lookup_flow[port]] |->
                     pq_stored_head[port] == pq_head_copy_q[pq_lookup_flow[port]]);
  end

  a_acct_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pq_pending_valid_q |->
                   pq_pending_next == pq_link_copy_q[pq_pending_addr_q] &&
                   pq_pending_tail == pq_tail_copy_q[pq_pending_flow_q]);

  // open packet at the buffer
  a_acct_buffer_open :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_open_q == (open_count != '0));

  a_acct_service_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_open_q |-> buffer_open_q && engine_active_q);

  a_acct_open_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buffer_open_q && !service_open_q |->
                   stored[open_head_q] && uncounted_q[open_head_q] &&
                   position_q[open_head_q] == '0);

  a_acct_open_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buffer_open_q |->
                   link_open_q && uncounted_q[link_open_last_q] && !tail_q[link_open_last_q] &&
                   position_q[link_open_last_q] < LastPos &&
                   sum_t'(open_count) == sum_t'(position_q[link_open_last_q]) + 1'b1);

  a_acct_open_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_open_q && uncounted_q[link_open_last_q] |->
                   buffer_open_q &&
                   !(stored[link_open_last_q] && next_valid_q[link_open_last_q]));

  // ingress stage 1 against the open packet
  a_acct_intake_state :
  assert property (@(posedge clk) disable iff (!rst_n) intake_state_q != IntakeUnused);

  a_acct_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   xbar_ready |->
                   2'(flit_valid_s1) + 2'(flit_stomp_s1) + 2'(skid_valid_s1) +
                   2'(skid_stomp_s1) <= 2'd1);

  a_acct_intake_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(free_count) >= sum_t'(flit_valid_s1) + sum_t'(flit_stomp_s1) +
                   sum_t'(skid_valid_s1) + sum_t'(skid_stomp_s1) +
                   (intake_state_q == IntakeOpen ? sum_t'(MAX_PKT_LEN) - sum_t'(intake_len_q) :
                                                   '0));

  a_acct_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flit_valid_s1 |->
                   flit_head_s1 == (slot_position_q == '0) && slot_position_q <= LastPos &&
                   (flit_tail_s1 || slot_position_q < LastPos));

  a_acct_slot_body :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flit_valid_s1 && !flit_head_s1 |->
                   !flit_stomp_s1 && buffer_open_q &&
                   position_q[link_open_last_q] < slot_position_q);

  a_acct_slot_stomp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flit_stomp_s1 |->
                   buffer_open_q && (!flit_valid_s1 || flit_head_s1) &&
                   (!flit_valid_s1 || (!skid_valid_s1 && !skid_stomp_s1)));

  a_acct_slot_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flit_valid_s1 && flit_head_s1 && !flit_stomp_s1 |-> !buffer_open_q);

  a_acct_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_valid_s1 |->
                   skid_head_s1 == (skid_position_q == '0) && skid_position_q <= LastPos &&
                   (skid_tail_s1 || skid_position_q < LastPos));

  a_acct_skid_body :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_valid_s1 && !skid_head_s1 |->
                   !skid_stomp_s1 && flit_valid_s1 && !flit_tail_s1 &&
                   slot_position_q < skid_position_q);

  a_acct_skid_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_valid_s1 && skid_head_s1 && !skid_stomp_s1 && flit_valid_s1 |->
                   flit_tail_s1);

  a_acct_skid_stomp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_stomp_s1 |-> flit_valid_s1 && !flit_tail_s1 && !flit_stomp_s1);

  a_acct_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_valid_s1 || skid_stomp_s1 |-> flit_valid_s1 || flit_stomp_s1);

  a_acct_intake_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   intake_state_q == IntakeOpen |->
                   intake_len_q <= LastPos && intake_len_q != '0 &&
                   (skid_valid_s1 ? !skid_tail_s1 && skid_position_q < intake_len_q :
                    flit_valid_s1 ? !flit_tail_s1 && slot_position_q < intake_len_q &&
                                    !skid_stomp_s1 :
                    !flit_stomp_s1 && !skid_stomp_s1 && buffer_open_q &&
                    position_q[link_open_last_q] < intake_len_q));

  a_acct_intake_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   intake_state_q != IntakeOpen |->
                   (skid_valid_s1 ? skid_tail_s1 :
                    flit_valid_s1 && !skid_stomp_s1 ? flit_tail_s1 :
                    flit_stomp_s1 || skid_stomp_s1 || !buffer_open_q));

  // arrival register
  a_acct_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arrival_valid_s2 |->
                   stored[arrival_s2.head_addr] && position_q[arrival_s2.head_addr] == '0 &&
                   arrival_s2.single == last_q[arrival_s2.head_addr] &&
                   !aborted_q[arrival_s2.head_addr] && !queued_q[arrival_s2.head_addr] &&
                   !(engine_active_q && engine_ready_q && engine_addr_q == arrival_s2.head_addr) &&
                   !(drain_active_q && drain_addr_q == arrival_s2.head_addr) &&
                   !(drain_pending_q && drain_pending_addr_q == arrival_s2.head_addr));

  a_acct_pq_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pq_pending_valid_q |->
                   !queued_q[pq_pending_addr_q] &&
                   !(pq_clear_valid_q && pq_clear_flow_q == pq_pending_flow_q));

  // read engine
  a_acct_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !engine_active_q |-> engine_count_q == '0 && !engine_ready_q &&
                   !engine_ecc_stop_q);

  a_acct_engine_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_active_q && engine_ready_q |->
                   stored[engine_addr_q] && position_q[engine_addr_q] == engine_count_q &&
                   engine_last_q == last_q[engine_addr_q] &&
                   uncounted_q[engine_addr_q] == service_open_q && !aborted_q[engine_addr_q] &&
                   !(drain_active_q && drain_addr_q == engine_addr_q) &&
                   !(drain_pending_q && drain_pending_addr_q == engine_addr_q));

  a_acct_engine_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_active_q && !engine_ready_q |->
                   !stored[engine_addr_q] && !next_valid_q[engine_addr_q] && service_open_q &&
                   link_open_q && link_open_last_q == engine_addr_q &&
                   position_q[engine_addr_q] + 1'b1 == engine_count_q &&
                   !last_q[engine_addr_q]);

  a_acct_engine_s4 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid_s4 && !read_last_s4 && !read_added_s4 |->
                   engine_active_q && !drain_pending_q && engine_count_q != '0);

  a_acct_engine_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_read_s3 |->
                   engine_active_q && engine_ready_q && read_addr_s3 == engine_addr_q);

  // drain engine
  a_acct_drain_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !drain_active_q |-> drain_count_q == '0 && !drain_pending_q);

  a_acct_drain_active :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_active_q |->
                   stored[drain_addr_q] && !uncounted_q[drain_addr_q] &&
                   drain_count_q <= position_q[drain_addr_q]);

  a_acct_drain_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_pending_q |->
                   stored[drain_pending_addr_q] && !uncounted_q[drain_pending_addr_q] &&
                   drain_pending_addr_q != drain_addr_q && !engine_ecc_stop_q);

  a_acct_drain_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_t'(drain_unreported_q) ==
                   (drain_active_q ? sum_t'(drain_count_q) : '0) +
                   (drain_end_valid_q ? sum_t'(drain_end_len_q) : '0) &&
                   (!drain_end_valid_q ||
                    (drain_end_len_q != '0 && drain_end_len_q <= len_t'(MAX_PKT_LEN))));

  a_acct_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_free_valid |-> drain_active_q && drain_free_addr == drain_addr_q);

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
    .link_write          (u_fbuf.u_link.link_write),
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
    .list_occupied_q     (u_alist.occupied_q),
    .list_head_q         (u_alist.head_q),
    .list_head_queue_q   (u_alist.head_queue_q),
    .engine_active_q     (u_fbuf.u_read.active_q),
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
