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
    // the requeue's list is taken one-hot from RC, without a decode after k
    /* verilator lint_off UNUSEDSIGNAL */
    input  list_t                       ebrr_alist_requeue_list_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_LISTS-1:0] ebrr_alist_requeue_ahead_s2,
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
    output logic                        alist_fbuf_dequeue_appended_s2,
    input  flow_words_t                 ebrr_alist_activate_words_s2,
    input  flow_words_t                 ebrr_alist_requeue_words_s2,
    output flow_t                       alist_flowtab_ahead_flow_s2,
    input  flow_words_t                 flowtab_alist_ahead_words_s2,
    input  credit_t                     flowtab_alist_held_credit,
    output flow_words_t                 alist_flowtab_select_words_s2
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

  function automatic flow_words_t words_now(flow_words_t words, credit_t held_credit);
    flow_words_t now;
    now = words;
    if (words.credit_held) begin
      now.credit = held_credit;
      now.credit_held = 1'b0;
    end
    return now;
  endfunction

  // next state of a list's places
  typedef struct packed {
    logic        occupied;
    logic        second_valid;
    logic        third_valid;
    flow_t       head;
    flow_t       second;
    flow_t       third;
    queue_head_t head_queue;
    queue_head_t second_queue;
    flow_words_t head_words;
    flow_words_t second_words;
    logic        ahead_pending;
  } places_t;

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
  logic [NUM_LISTS-1:0] second_valid_q;
  logic [NUM_LISTS-1:0] third_valid_q;
  flow_t head_q[NUM_LISTS];
  flow_t second_q[NUM_LISTS];
  flow_t third_q[NUM_LISTS];
  flow_t tail_q[NUM_LISTS];
  flow_t tail_d[NUM_LISTS];
  logic [NUM_LISTS-1:0] tail_en;
  queue_head_t head_queue_q[NUM_LISTS];
  queue_head_t second_queue_q[NUM_LISTS];

  // table words of the head and second, the second's taken from the lookahead read a cycle late
  flow_words_t head_words_q[NUM_LISTS];
  flow_words_t second_words_q[NUM_LISTS];
  flow_words_t head_words_now_s2[NUM_LISTS];
  flow_words_t second_words_now_s2[NUM_LISTS];
  flow_words_t enqueue_words_s2[NUM_LISTS];
  logic ahead_pending_q;
  logic ahead_pending_d;
  list_t ahead_pending_list_q;

  // place update, prepared for each outcome of the late dequeue and requeue
  logic [1:0] stored_s2[NUM_LISTS];
  logic [NUM_LISTS-1:0] more_s2;
  places_t places_s2[NUM_LISTS][2][2];
  places_t places_d[NUM_LISTS];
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

`ifndef SYNTHESIS
  // Test hook. A word damaged in the flow table is also damaged in the copies that the places
  // hold, at the next clock edge, so that the selection finds it as a read of the table would.
  logic  damage_valid;
  flow_t damage_flow;
  logic  damage_credit;
  logic  damage_phi;

  /* verilator lint_off BLKSEQ */
  function automatic void damage_words(input flow_t flow, input logic credit, input logic phi);
    damage_valid = 1'b1;
    damage_flow = flow;
    damage_credit = credit;
    damage_phi = phi;
  endfunction
  /* verilator lint_on BLKSEQ */

  always @(posedge clk or negedge rst_n) begin
    damage_valid <= 1'b0;
  end
`endif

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
  assign alist_flowtab_ahead_flow_s2 = ahead_flow_s2;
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
  assign alist_flowtab_select_words_s2 = ebrr_alist_requeue_first_s2 ? ebrr_alist_requeue_words_s2 :
                                         activate_first_s2 ? ebrr_alist_activate_words_s2 :
                                         head_words_now_s2[occupied_list];

  // A place's words take the held charge write in the cycle after a re-enqueue, and the second
  // takes the lookahead's read data in the cycle after it moved up from the third.
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      head_words_now_s2[list] = words_now(head_words_q[list], flowtab_alist_held_credit);
      second_words_now_s2[list] = ahead_pending_q && ahead_pending_list_q == list_t'(list) ?
                                  flowtab_alist_ahead_words_s2 :
                                  words_now(second_words_q[list], flowtab_alist_held_credit);
    end
  end

  // next pointer writes
  assign next_write0_valid_s2 = ebrr_alist_activate_valid_s2 &&
                                occupied_q[ebrr_alist_activate_list_s2];
  assign next_write0_flow_s2 = tail_q[ebrr_alist_activate_list_s2];
  always_comb begin
    next_write1_valid_s2 = 1'b0;
    next_write1_flow_s2  = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (requeue_hit_s2[list]) begin
        next_write1_valid_s2 = occupied_q[list] || activate_hit_s2[list];
        next_write1_flow_s2  = activate_hit_s2[list] ? ebrr_alist_activate_flow_s2 : tail_q[list];
      end
    end
  end

  // A dequeued list that held flows is the first occupied list, so the lookahead serves it. Each
  // place takes the entry one further on when its list is dequeued. The places are prepared for
  // either outcome of the dequeue and the requeue, which the charge decides late, and those two
  // only pick among them.
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      activate_hit_s2[list] = ebrr_alist_activate_valid_s2 &&
                              ebrr_alist_activate_list_s2 == list_t'(list);
      requeue_hit_s2[list] = ebrr_alist_requeue_valid_s2 &&
                             ebrr_alist_requeue_ahead_s2[list_t'(list) - ebrr_alist_round_list];
      dequeue_hit_s2[list] = ebrr_alist_dequeue_valid_s2 &&
                             (ebrr_alist_requeue_first_s2 ? requeue_hit_s2[list] :
                                                            early_list_s2 == list_t'(list));

      stored_s2[list] = third_valid_q[list] ? 2'd3 : second_valid_q[list] ? 2'd2 :
                        occupied_q[list] ? 2'd1 : 2'd0;
      more_s2[list] = third_valid_q[list] && third_q[list] != tail_q[list];

      if (activate_hit_s2[list]) begin
        enqueue_flow_s2[list] = ebrr_alist_activate_flow_s2;
        enqueue_queue_s2[list] = fbuf_alist_activate_head_s2;
        enqueue_appended_s2[list] = activate_appended_s2;
        enqueue_words_s2[list] = ebrr_alist_activate_words_s2;
      end else begin
        enqueue_flow_s2[list] = ebrr_alist_requeue_flow_s2;
        enqueue_queue_s2[list] = fbuf_alist_requeue_head_s2;
        enqueue_appended_s2[list] = requeue_appended_s2;
        enqueue_words_s2[list] = ebrr_alist_requeue_words_s2;
      end

      tail_en[list] = activate_hit_s2[list] || requeue_hit_s2[list];
      tail_d[list] = requeue_hit_s2[list] ? ebrr_alist_requeue_flow_s2 : ebrr_alist_activate_flow_s2;
    end
  end

  // Every flow entering the head or second place takes the append of its own cycle, because the
  // buffer's lookups see a same-cycle append only for an empty queue.
  always_comb begin
    place_source_e source;
    logic [1:0] enqueued;
    for (int list = 0; list < NUM_LISTS; list++) begin
      for (int dequeued = 0; dequeued < 2; dequeued++) begin
        for (int requeued = 0; requeued < 2; requeued++) begin
          enqueued = 2'(activate_hit_s2[list]) + 2'(requeued);

          source = place_source(3'(dequeued), stored_s2[list], more_s2[list], enqueued);
          places_s2[list][dequeued][requeued].occupied = source != PLACE_NONE;
          unique case (source)
            PLACE_SECOND: begin
              places_s2[list][dequeued][requeued].head = second_q[list];
              places_s2[list][dequeued][requeued].head_queue =
                  queue_after(second_queue_q[list], second_appended_s2[list]);
              places_s2[list][dequeued][requeued].head_words = second_words_now_s2[list];
            end
            PLACE_ENQUEUE: begin
              places_s2[list][dequeued][requeued].head = enqueue_flow_s2[list];
              places_s2[list][dequeued][requeued].head_queue =
                  queue_after(enqueue_queue_s2[list], enqueue_appended_s2[list]);
              places_s2[list][dequeued][requeued].head_words = enqueue_words_s2[list];
            end
            PLACE_REQUEUE: begin
              places_s2[list][dequeued][requeued].head = ebrr_alist_requeue_flow_s2;
              places_s2[list][dequeued][requeued].head_queue =
                  queue_after(fbuf_alist_requeue_head_s2, requeue_appended_s2);
              places_s2[list][dequeued][requeued].head_words = ebrr_alist_requeue_words_s2;
            end
            default: begin
              places_s2[list][dequeued][requeued].head = head_q[list];
              places_s2[list][dequeued][requeued].head_queue =
                  queue_after(head_queue_q[list], head_appended_s2[list]);
              places_s2[list][dequeued][requeued].head_words = head_words_now_s2[list];
            end
          endcase

          source = place_source(3'd1 + 3'(dequeued), stored_s2[list], more_s2[list], enqueued);
          places_s2[list][dequeued][requeued].second_valid = source != PLACE_NONE;
          places_s2[list][dequeued][requeued].ahead_pending = source == PLACE_THIRD;
          unique case (source)
            PLACE_THIRD: begin
              places_s2[list][dequeued][requeued].second = third_q[list];
              places_s2[list][dequeued][requeued].second_queue =
                  queue_after(fbuf_alist_ahead_head_s2, ahead_appended_s2);
              places_s2[list][dequeued][requeued].second_words = second_words_now_s2[list];
            end
            PLACE_ENQUEUE: begin
              places_s2[list][dequeued][requeued].second = enqueue_flow_s2[list];
              places_s2[list][dequeued][requeued].second_queue =
                  queue_after(enqueue_queue_s2[list], enqueue_appended_s2[list]);
              places_s2[list][dequeued][requeued].second_words = enqueue_words_s2[list];
            end
            PLACE_REQUEUE: begin
              places_s2[list][dequeued][requeued].second = ebrr_alist_requeue_flow_s2;
              places_s2[list][dequeued][requeued].second_queue =
                  queue_after(fbuf_alist_requeue_head_s2, requeue_appended_s2);
              places_s2[list][dequeued][requeued].second_words = ebrr_alist_requeue_words_s2;
            end
            default: begin
              places_s2[list][dequeued][requeued].second = second_q[list];
              places_s2[list][dequeued][requeued].second_queue =
                  queue_after(second_queue_q[list], second_appended_s2[list]);
              places_s2[list][dequeued][requeued].second_words = second_words_now_s2[list];
            end
          endcase

          source = place_source(3'd2 + 3'(dequeued), stored_s2[list], more_s2[list], enqueued);
          places_s2[list][dequeued][requeued].third_valid = source != PLACE_NONE;
          unique case (source)
            PLACE_NEXT: places_s2[list][dequeued][requeued].third = ahead_next_s2;
            PLACE_ENQUEUE: places_s2[list][dequeued][requeued].third = enqueue_flow_s2[list];
            PLACE_REQUEUE: places_s2[list][dequeued][requeued].third = ebrr_alist_requeue_flow_s2;
            default: places_s2[list][dequeued][requeued].third = third_q[list];
          endcase
        end
      end
    end
  end

  always_comb begin
    ahead_pending_d = 1'b0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      places_d[list] = places_s2[list][dequeue_hit_s2[list]][requeue_hit_s2[list]];
`ifndef SYNTHESIS
      if (damage_valid && places_d[list].head == damage_flow) begin
        places_d[list].head_words.credit_bad = places_d[list].head_words.credit_bad ||
                                               damage_credit;
        places_d[list].head_words.phi_bad = places_d[list].head_words.phi_bad || damage_phi;
      end
      if (damage_valid && places_d[list].second == damage_flow) begin
        places_d[list].second_words.credit_bad = places_d[list].second_words.credit_bad ||
                                                 damage_credit;
        places_d[list].second_words.phi_bad = places_d[list].second_words.phi_bad || damage_phi;
      end
`endif
      ahead_pending_d = ahead_pending_d || places_d[list].ahead_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_pending_q <= 1'b0;
      ahead_pending_list_q <= '0;
    end else begin
      ahead_pending_q <= ahead_pending_d;
      ahead_pending_list_q <= occupied_list;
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
        head_words_q[list] <= '0;
        second_words_q[list] <= '0;
      end
    end else begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        occupied_q[list] <= places_d[list].occupied;
        second_valid_q[list] <= places_d[list].second_valid;
        third_valid_q[list] <= places_d[list].third_valid;
        head_q[list] <= places_d[list].head;
        second_q[list] <= places_d[list].second;
        third_q[list] <= places_d[list].third;
        head_queue_q[list] <= places_d[list].head_queue;
        second_queue_q[list] <= places_d[list].second_queue;
        head_words_q[list] <= places_d[list].head_words;
        second_words_q[list] <= places_d[list].second_words;
        if (tail_en[list]) begin
          tail_q[list] <= tail_d[list];
        end
      end
    end
  end

  assign alist_ebrr_occupied = occupied_q;

endmodule
