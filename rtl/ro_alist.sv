module ro_alist
  import ro_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ebrr_alist_activate_valid_s2,
    input  flow_t                       ebrr_alist_activate_flow_s2,
    input  list_t                       ebrr_alist_activate_list_s2,
    input  logic                        ebrr_alist_requeue_valid_s2,
    input  flow_t                       ebrr_alist_requeue_flow_s2,
    input  list_t                       ebrr_alist_requeue_list_s2,
    input  logic                        ebrr_alist_dequeue_valid_s2,
    input  list_t                       ebrr_alist_dequeue_list_s2,
    input  list_t                       ebrr_alist_round_list,
    input  logic                        ebrr_alist_requeue_first_s2,
    output flow_t                       alist_ebrr_dequeue_flow_s2,
    output flow_t                       alist_flowtab_head_flow_s2,
    output logic                        alist_flowtab_head_selected_s2,
    output logic        [NUM_LISTS-1:0] alist_ebrr_occupied,
    input  logic                        ebrr_alist_append_valid_s2,
    input  flow_t                       ebrr_alist_append_flow_s2,
    output flow_t                       alist_fbuf_deferred_flow_s2,
    input  queue_head_t                 fbuf_alist_deferred_head_s2,
    input  queue_head_t                 fbuf_alist_activate_head_s2,
    input  queue_head_t                 fbuf_alist_requeue_head_s2,
    output queue_head_t                 alist_fbuf_dequeue_head_s2,
    output logic                        alist_fbuf_dequeue_appended_s2
);

  localparam int MaxArrayBits = 4096;
  localparam int NextBankW = $clog2((NUM_FLOWS * FLOW_W + MaxArrayBits - 1) / MaxArrayBits);
  localparam int NextBanks = 1 << NextBankW;
  localparam int BankDepth = NUM_FLOWS / NextBanks;
  localparam int BankIndexW = $clog2(BankDepth);

  typedef logic [BankIndexW-1:0] bank_index_t;

  typedef enum logic [1:0] {
    HEAD_KEEP     = 2'd0,
    HEAD_ACTIVATE = 2'd1,
    HEAD_REQUEUE  = 2'd2
  } head_source_e;

  function automatic queue_head_t queue_after(queue_head_t queue, logic appended);
    queue_head_t after;
    after = queue;
    if (appended) begin
      after.empty = 1'b0;
      after.one   = queue.empty;
    end
    return after;
  endfunction

  logic [NUM_LISTS-1:0] occupied_q;
  logic [NUM_LISTS-1:0] occupied_d;
  flow_t head_q[NUM_LISTS];
  flow_t head_d[NUM_LISTS];
  flow_t tail_q[NUM_LISTS];
  flow_t tail_d[NUM_LISTS];
  logic [NUM_LISTS-1:0] tail_en;

  // the dequeued flow whose successor becomes its list's head
  logic deferred_q;
  logic deferred_d;
  list_t deferred_list_q;
  flow_t deferred_flow_q;

  logic [NUM_LISTS-1:0] activate_hit_s2;
  logic [NUM_LISTS-1:0] requeue_hit_s2;
  logic [NUM_LISTS-1:0] dequeue_hit_s2;
  logic [NUM_LISTS-1:0] single_s2;
  flow_t head_now_s2[NUM_LISTS];
  flow_t deferred_next_s2;

  logic next_write0_valid_s2;
  flow_t next_write0_flow_s2;
  logic next_write1_valid_s2;
  flow_t next_write1_flow_s2;

  // next pointer writes, held one cycle
  logic next_write0_valid_q;
  flow_t next_write0_flow_q;
  flow_t next_write0_data_q;
  logic next_write1_valid_q;
  flow_t next_write1_flow_q;
  flow_t next_write1_data_q;

  flow_t bank_read_s2[NextBanks];

  // packet queue of each head flow, kept beside the head so that a pop needs no lookup by flow
  queue_head_t head_queue_q[NUM_LISTS];
  queue_head_t head_queue_d[NUM_LISTS];
  head_source_e head_source[NUM_LISTS];
  queue_head_t head_queue_now_s2[NUM_LISTS];
  logic [NUM_LISTS-1:0] now_appended_s2;
  logic activate_appended_s2;
  logic requeue_appended_s2;

  // the dequeued list found early without the requeue, which is known late and only overrides it
  logic occupied_found;
  list_t occupied_distance;
  list_t occupied_list;
  list_t activate_distance_s2;
  logic activate_first_s2;
  list_t early_list_s2;
  flow_t early_flow_s2;
  queue_head_t early_queue_s2;
  logic early_appended_s2;

  // A next pointer is written a cycle after its enqueue, because the requeue list is late. The
  // pointer is read no sooner than two cycles after the enqueue behind its flow, so no forwarding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write0_valid_q <= 1'b0;
      next_write1_valid_q <= 1'b0;
    end else begin
      next_write0_valid_q <= next_write0_valid_s2;
      next_write1_valid_q <= next_write1_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (next_write0_valid_s2) begin
      next_write0_flow_q <= next_write0_flow_s2;
      next_write0_data_q <= ebrr_alist_activate_flow_s2;
    end
    if (next_write1_valid_s2) begin
      next_write1_flow_q <= next_write1_flow_s2;
      next_write1_data_q <= ebrr_alist_requeue_flow_s2;
    end
  end

  // next pointers, split into flop arrays of at most MaxArrayBits
  for (genvar bank = 0; bank < NextBanks; bank++) begin : g_next_bank
    flow_t next_q[BankDepth];

    always_ff @(posedge clk) begin
      for (int index = 0; index < BankDepth; index++) begin
        if (next_write0_valid_q && next_write0_flow_q == flow_t'(bank * BankDepth + index)) begin
          next_q[index] <= next_write0_data_q;
        end else if (next_write1_valid_q &&
                     next_write1_flow_q == flow_t'(bank * BankDepth + index)) begin
          next_q[index] <= next_write1_data_q;
        end
      end
    end

    assign bank_read_s2[bank] = next_q[bank_index_t'(deferred_flow_q)];
  end

  if (NextBanks > 1) begin : g_bank_select
    assign deferred_next_s2 = bank_read_s2[deferred_flow_q[FLOW_W-1:BankIndexW]];
  end else begin : g_bank_single
    assign deferred_next_s2 = bank_read_s2[0];
  end

  // list state after this cycle's enqueues
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      activate_hit_s2[list] = ebrr_alist_activate_valid_s2 &&
                              ebrr_alist_activate_list_s2 == list_t'(list);
      requeue_hit_s2[list] = ebrr_alist_requeue_valid_s2 &&
                             ebrr_alist_requeue_list_s2 == list_t'(list);
      dequeue_hit_s2[list] = ebrr_alist_dequeue_valid_s2 &&
                             (ebrr_alist_requeue_first_s2 ? requeue_hit_s2[list] :
                                                            early_list_s2 == list_t'(list));
      head_now_s2[list] = deferred_q && deferred_list_q == list_t'(list) ?
                          deferred_next_s2 : head_q[list];
      single_s2[list] = head_now_s2[list] == tail_q[list];
    end
  end

  // queue state of the list heads, the deferred head looked up by the buffer
  assign alist_fbuf_deferred_flow_s2 = deferred_next_s2;
  assign activate_appended_s2 = ebrr_alist_append_valid_s2 &&
                                ebrr_alist_append_flow_s2 == ebrr_alist_activate_flow_s2;
  assign requeue_appended_s2 = ebrr_alist_append_valid_s2 &&
                               ebrr_alist_append_flow_s2 == ebrr_alist_requeue_flow_s2;

  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      head_queue_now_s2[list] = deferred_q && deferred_list_q == list_t'(list) ?
                                fbuf_alist_deferred_head_s2 : head_queue_q[list];
      now_appended_s2[list] = ebrr_alist_append_valid_s2 &&
                              ebrr_alist_append_flow_s2 == head_now_s2[list];
    end
  end

  // Dequeued flow. The scheduler takes the first list from RC with a flow or an enqueue, so the
  // flow comes from one of three candidates: the first occupied list (from registers), the
  // activation and the requeue. The requeue, decided late by the charge, wins only before both
  // others, where it passes straight through an empty list, and the scheduler says when.
  always_comb begin
    list_t list;
    occupied_found = 1'b0;
    occupied_distance = '0;
    for (int distance = NUM_LISTS - 1; distance >= 0; distance--) begin
      list = ebrr_alist_round_list + list_t'(distance);
      if (occupied_q[list]) begin
        occupied_found = 1'b1;
        occupied_distance = list_t'(distance);
      end
    end
  end

  assign occupied_list = ebrr_alist_round_list + occupied_distance;
  assign activate_distance_s2 = ebrr_alist_activate_list_s2 - ebrr_alist_round_list;
  assign activate_first_s2 = ebrr_alist_activate_valid_s2 &&
                             (!occupied_found || activate_distance_s2 < occupied_distance);
  assign early_list_s2 = activate_first_s2 ? ebrr_alist_activate_list_s2 : occupied_list;

  always_comb begin
    if (activate_first_s2) begin
      early_flow_s2 = ebrr_alist_activate_flow_s2;
      early_queue_s2 = fbuf_alist_activate_head_s2;
      early_appended_s2 = activate_appended_s2;
    end else begin
      early_flow_s2 = head_now_s2[occupied_list];
      early_queue_s2 = head_queue_now_s2[occupied_list];
      early_appended_s2 = now_appended_s2[occupied_list];
    end
  end

  assign alist_flowtab_head_flow_s2 = head_now_s2[occupied_list];
  assign alist_flowtab_head_selected_s2 = !activate_first_s2 && !ebrr_alist_requeue_first_s2;
  assign alist_ebrr_dequeue_flow_s2 = ebrr_alist_requeue_first_s2 ?
                                      ebrr_alist_requeue_flow_s2 : early_flow_s2;
  assign alist_fbuf_dequeue_head_s2 = ebrr_alist_requeue_first_s2 ?
                                      fbuf_alist_requeue_head_s2 : early_queue_s2;
  assign alist_fbuf_dequeue_appended_s2 = ebrr_alist_requeue_first_s2 ?
                                          requeue_appended_s2 : early_appended_s2;

  // next pointer writes
  assign next_write0_valid_s2 = ebrr_alist_activate_valid_s2 &&
                                occupied_q[ebrr_alist_activate_list_s2];
  assign next_write0_flow_s2 = tail_q[ebrr_alist_activate_list_s2];
  assign next_write1_valid_s2 = ebrr_alist_requeue_valid_s2 &&
                                (occupied_q[ebrr_alist_requeue_list_s2] ||
                                 activate_hit_s2[ebrr_alist_requeue_list_s2]);
  assign next_write1_flow_s2 = activate_hit_s2[ebrr_alist_requeue_list_s2] ?
                               ebrr_alist_activate_flow_s2 : tail_q[ebrr_alist_requeue_list_s2];

  // heads, tails and occupancy
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      tail_en[list] = activate_hit_s2[list] || requeue_hit_s2[list];
      tail_d[list] = requeue_hit_s2[list] ? ebrr_alist_requeue_flow_s2 : ebrr_alist_activate_flow_s2;
      head_source[list] = HEAD_KEEP;
      occupied_d[list] = occupied_q[list] || tail_en[list];
      if (!dequeue_hit_s2[list]) begin
        if (!occupied_q[list]) begin
          head_source[list] = activate_hit_s2[list] ? HEAD_ACTIVATE : HEAD_REQUEUE;
        end
      end else if (occupied_q[list]) begin
        if (single_s2[list]) begin
          head_source[list] = activate_hit_s2[list] ? HEAD_ACTIVATE : HEAD_REQUEUE;
          occupied_d[list]  = tail_en[list];
        end
      end else begin
        head_source[list] = HEAD_REQUEUE;
        occupied_d[list]  = activate_hit_s2[list] && requeue_hit_s2[list];
      end

      unique case (head_source[list])
        HEAD_ACTIVATE: begin
          head_d[list] = ebrr_alist_activate_flow_s2;
          head_queue_d[list] = queue_after(fbuf_alist_activate_head_s2, activate_appended_s2);
        end
        HEAD_REQUEUE: begin
          head_d[list] = ebrr_alist_requeue_flow_s2;
          head_queue_d[list] = queue_after(fbuf_alist_requeue_head_s2, requeue_appended_s2);
        end
        default: begin
          head_d[list] = head_now_s2[list];
          head_queue_d[list] = queue_after(head_queue_now_s2[list], now_appended_s2[list]);
        end
      endcase
    end
  end

  assign deferred_d = |(dequeue_hit_s2 & occupied_q & ~single_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      deferred_q <= 1'b0;
      deferred_list_q <= '0;
      deferred_flow_q <= '0;
      for (int list = 0; list < NUM_LISTS; list++) begin
        head_q[list] <= '0;
        tail_q[list] <= '0;
        head_queue_q[list] <= '0;
      end
    end else begin
      occupied_q <= occupied_d;
      deferred_q <= deferred_d;
      if (ebrr_alist_dequeue_valid_s2) begin
        deferred_list_q <= ebrr_alist_dequeue_list_s2;
        deferred_flow_q <= alist_ebrr_dequeue_flow_s2;
      end
      for (int list = 0; list < NUM_LISTS; list++) begin
        head_q[list] <= head_d[list];
        head_queue_q[list] <= head_queue_d[list];
        if (tail_en[list]) begin
          tail_q[list] <= tail_d[list];
        end
      end
    end
  end

  assign alist_ebrr_occupied = occupied_q;

endmodule
