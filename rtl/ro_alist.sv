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
    // the dequeued list is found here from the candidates, the scheduler's copy feeds the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  list_t                       ebrr_alist_dequeue_list_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  list_t                       ebrr_alist_round_list,
    input  logic                        ebrr_alist_requeue_first_s2,
    output flow_t                       alist_ebrr_dequeue_flow_s2,
    output flow_t                       alist_flowtab_head_flow_s2,
    output logic                        alist_flowtab_head_selected_s2,
    output logic        [NUM_LISTS-1:0] alist_ebrr_occupied,
    input  logic                        ebrr_alist_append_valid_s2,
    input  flow_t                       ebrr_alist_append_flow_s2,
    output flow_t                       alist_fbuf_ahead_flow_s2,
    input  queue_head_t                 fbuf_alist_ahead_head_s2,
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

  // where a list place takes its flow from: a registered place, the successor of the third in the
  // next array, or this cycle's first or second enqueue
  typedef enum logic [2:0] {
    PLACE_NONE    = 3'd0,
    PLACE_HEAD    = 3'd1,
    PLACE_SECOND  = 3'd2,
    PLACE_THIRD   = 3'd3,
    PLACE_NEXT    = 3'd4,
    PLACE_ENQUEUE = 3'd5,
    PLACE_REQUEUE = 3'd6
  } place_source_e;

  function automatic queue_head_t queue_after(queue_head_t queue, logic appended);
    queue_head_t after;
    after = queue;
    if (appended) begin
      after.empty = 1'b0;
      after.one   = queue.empty;
    end
    return after;
  endfunction

  // Entry is the place counted before the dequeue, stored the registered flows, more whether flows
  // follow the third in the array and enqueued the flows joining in this cycle.
  function automatic place_source_e place_source(logic [2:0] entry, logic [1:0] stored, logic more,
                                                 logic [1:0] enqueued);
    place_source_e source;
    source = PLACE_NONE;
    if (entry < 3'(stored)) begin
      unique case (entry)
        3'd0: source = PLACE_HEAD;
        3'd1: source = PLACE_SECOND;
        default: source = PLACE_THIRD;
      endcase
    end else if (more) begin
      source = PLACE_NEXT;
    end else if (entry - 3'(stored) < 3'(enqueued)) begin
      source = entry == 3'(stored) ? PLACE_ENQUEUE : PLACE_REQUEUE;
    end
    return source;
  endfunction

  // the first three flows of each list, the head and second with their packet-queue state
  logic [NUM_LISTS-1:0] occupied_q;
  logic [NUM_LISTS-1:0] occupied_d;
  logic [NUM_LISTS-1:0] second_valid_q;
  logic [NUM_LISTS-1:0] second_valid_d;
  logic [NUM_LISTS-1:0] third_valid_q;
  logic [NUM_LISTS-1:0] third_valid_d;
  flow_t head_q[NUM_LISTS];
  flow_t head_d[NUM_LISTS];
  flow_t second_q[NUM_LISTS];
  flow_t second_d[NUM_LISTS];
  flow_t third_q[NUM_LISTS];
  flow_t third_d[NUM_LISTS];
  flow_t tail_q[NUM_LISTS];
  flow_t tail_d[NUM_LISTS];
  logic [NUM_LISTS-1:0] tail_en;
  queue_head_t head_queue_q[NUM_LISTS];
  queue_head_t head_queue_d[NUM_LISTS];
  queue_head_t second_queue_q[NUM_LISTS];
  queue_head_t second_queue_d[NUM_LISTS];

  // place update
  logic [1:0] stored_s2[NUM_LISTS];
  logic [1:0] enqueued_s2[NUM_LISTS];
  logic [NUM_LISTS-1:0] more_s2;
  place_source_e head_source_s2[NUM_LISTS];
  place_source_e second_source_s2[NUM_LISTS];
  place_source_e third_source_s2[NUM_LISTS];
  flow_t enqueue_flow_s2[NUM_LISTS];
  queue_head_t enqueue_queue_s2[NUM_LISTS];
  logic [NUM_LISTS-1:0] enqueue_appended_s2;

  logic [NUM_LISTS-1:0] activate_hit_s2;
  logic [NUM_LISTS-1:0] requeue_hit_s2;
  logic [NUM_LISTS-1:0] dequeue_hit_s2;
  logic [NUM_LISTS-1:0] head_appended_s2;
  logic [NUM_LISTS-1:0] second_appended_s2;
  logic activate_appended_s2;
  logic requeue_appended_s2;

  // lookahead of the first occupied list, keyed by its third flow
  flow_t ahead_flow_s2;
  flow_t ahead_stored_next_s2;
  flow_t ahead_next_s2;
  logic ahead_appended_s2;
  flow_t bank_read_s2[NextBanks];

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
  // lookahead can read it in the cycle of the held write and forwards it.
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

    assign bank_read_s2[bank] = next_q[bank_index_t'(ahead_flow_s2)];
  end

  if (NextBanks > 1) begin : g_bank_select
    assign ahead_stored_next_s2 = bank_read_s2[ahead_flow_s2[FLOW_W-1:BankIndexW]];
  end else begin : g_bank_single
    assign ahead_stored_next_s2 = bank_read_s2[0];
  end

  // first occupied list from RC, from registers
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

  // lookahead: the successor and the packet-queue state of the third flow
  assign ahead_flow_s2 = third_q[occupied_list];
  assign alist_fbuf_ahead_flow_s2 = ahead_flow_s2;
  assign ahead_appended_s2 = ebrr_alist_append_valid_s2 &&
                             ebrr_alist_append_flow_s2 == ahead_flow_s2;

  always_comb begin
    ahead_next_s2 = ahead_stored_next_s2;
    if (next_write1_valid_q && next_write1_flow_q == ahead_flow_s2) begin
      ahead_next_s2 = next_write1_data_q;
    end
    if (next_write0_valid_q && next_write0_flow_q == ahead_flow_s2) begin
      ahead_next_s2 = next_write0_data_q;
    end
  end

  // appends that reach a flow entering or holding a place
  assign activate_appended_s2 = ebrr_alist_append_valid_s2 &&
                                ebrr_alist_append_flow_s2 == ebrr_alist_activate_flow_s2;
  assign requeue_appended_s2 = ebrr_alist_append_valid_s2 &&
                               ebrr_alist_append_flow_s2 == ebrr_alist_requeue_flow_s2;

  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      head_appended_s2[list] = ebrr_alist_append_valid_s2 &&
                               ebrr_alist_append_flow_s2 == head_q[list];
      second_appended_s2[list] = ebrr_alist_append_valid_s2 &&
                                 ebrr_alist_append_flow_s2 == second_q[list];
    end
  end

  // Dequeued flow. The scheduler takes the first list from RC with a flow or an enqueue, so the
  // flow comes from one of three candidates: the first occupied list (from registers), the
  // activation and the requeue. The requeue, decided late by the charge, wins only before both
  // others, where it passes straight through an empty list, and the scheduler says when.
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
      early_flow_s2 = head_q[occupied_list];
      early_queue_s2 = head_queue_q[occupied_list];
      early_appended_s2 = head_appended_s2[occupied_list];
    end
  end

  assign alist_flowtab_head_flow_s2 = head_q[occupied_list];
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

  // A dequeued list that held flows is the first occupied list, so the lookahead serves it. Each
  // place takes the entry one further on when its list is dequeued.
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      activate_hit_s2[list] = ebrr_alist_activate_valid_s2 &&
                              ebrr_alist_activate_list_s2 == list_t'(list);
      requeue_hit_s2[list] = ebrr_alist_requeue_valid_s2 &&
                             ebrr_alist_requeue_list_s2 == list_t'(list);
      dequeue_hit_s2[list] = ebrr_alist_dequeue_valid_s2 &&
                             (ebrr_alist_requeue_first_s2 ? requeue_hit_s2[list] :
                                                            early_list_s2 == list_t'(list));

      stored_s2[list] = third_valid_q[list] ? 2'd3 : second_valid_q[list] ? 2'd2 :
                        occupied_q[list] ? 2'd1 : 2'd0;
      more_s2[list] = third_valid_q[list] && third_q[list] != tail_q[list];
      enqueued_s2[list] = 2'(activate_hit_s2[list]) + 2'(requeue_hit_s2[list]);

      head_source_s2[list] =
          place_source(3'(dequeue_hit_s2[list]), stored_s2[list], more_s2[list], enqueued_s2[list]);
      second_source_s2[list] = place_source(3'd1 + 3'(dequeue_hit_s2[list]), stored_s2[list],
                                            more_s2[list], enqueued_s2[list]);
      third_source_s2[list] = place_source(3'd2 + 3'(dequeue_hit_s2[list]), stored_s2[list],
                                           more_s2[list], enqueued_s2[list]);

      if (activate_hit_s2[list]) begin
        enqueue_flow_s2[list] = ebrr_alist_activate_flow_s2;
        enqueue_queue_s2[list] = fbuf_alist_activate_head_s2;
        enqueue_appended_s2[list] = activate_appended_s2;
      end else begin
        enqueue_flow_s2[list] = ebrr_alist_requeue_flow_s2;
        enqueue_queue_s2[list] = fbuf_alist_requeue_head_s2;
        enqueue_appended_s2[list] = requeue_appended_s2;
      end

      tail_en[list] = activate_hit_s2[list] || requeue_hit_s2[list];
      tail_d[list] = requeue_hit_s2[list] ? ebrr_alist_requeue_flow_s2 : ebrr_alist_activate_flow_s2;
    end
  end

  // Every flow entering the head or second place takes the append of its own cycle, because the
  // buffer's lookups see a same-cycle append only for an empty queue.
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      occupied_d[list] = head_source_s2[list] != PLACE_NONE;
      unique case (head_source_s2[list])
        PLACE_SECOND: begin
          head_d[list] = second_q[list];
          head_queue_d[list] = queue_after(second_queue_q[list], second_appended_s2[list]);
        end
        PLACE_ENQUEUE: begin
          head_d[list] = enqueue_flow_s2[list];
          head_queue_d[list] = queue_after(enqueue_queue_s2[list], enqueue_appended_s2[list]);
        end
        PLACE_REQUEUE: begin
          head_d[list] = ebrr_alist_requeue_flow_s2;
          head_queue_d[list] = queue_after(fbuf_alist_requeue_head_s2, requeue_appended_s2);
        end
        default: begin
          head_d[list] = head_q[list];
          head_queue_d[list] = queue_after(head_queue_q[list], head_appended_s2[list]);
        end
      endcase

      second_valid_d[list] = second_source_s2[list] != PLACE_NONE;
      unique case (second_source_s2[list])
        PLACE_THIRD: begin
          second_d[list] = third_q[list];
          second_queue_d[list] = queue_after(fbuf_alist_ahead_head_s2, ahead_appended_s2);
        end
        PLACE_ENQUEUE: begin
          second_d[list] = enqueue_flow_s2[list];
          second_queue_d[list] = queue_after(enqueue_queue_s2[list], enqueue_appended_s2[list]);
        end
        PLACE_REQUEUE: begin
          second_d[list] = ebrr_alist_requeue_flow_s2;
          second_queue_d[list] = queue_after(fbuf_alist_requeue_head_s2, requeue_appended_s2);
        end
        default: begin
          second_d[list] = second_q[list];
          second_queue_d[list] = queue_after(second_queue_q[list], second_appended_s2[list]);
        end
      endcase

      third_valid_d[list] = third_source_s2[list] != PLACE_NONE;
      unique case (third_source_s2[list])
        PLACE_NEXT: third_d[list] = ahead_next_s2;
        PLACE_ENQUEUE: third_d[list] = enqueue_flow_s2[list];
        PLACE_REQUEUE: third_d[list] = ebrr_alist_requeue_flow_s2;
        default: third_d[list] = third_q[list];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      second_valid_q <= '0;
      third_valid_q <= '0;
      for (int list = 0; list < NUM_LISTS; list++) begin
        head_q[list] <= '0;
        second_q[list] <= '0;
        third_q[list] <= '0;
        tail_q[list] <= '0;
        head_queue_q[list] <= '0;
        second_queue_q[list] <= '0;
      end
    end else begin
      occupied_q <= occupied_d;
      second_valid_q <= second_valid_d;
      third_valid_q <= third_valid_d;
      for (int list = 0; list < NUM_LISTS; list++) begin
        head_q[list] <= head_d[list];
        second_q[list] <= second_d[list];
        third_q[list] <= third_d[list];
        head_queue_q[list] <= head_queue_d[list];
        second_queue_q[list] <= second_queue_d[list];
        if (tail_en[list]) begin
          tail_q[list] <= tail_d[list];
        end
      end
    end
  end

  assign alist_ebrr_occupied = occupied_q;

endmodule
