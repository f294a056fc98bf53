module ro_alist
  import ro_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ebrr_alist_activate_valid_s2,
    input  flow_t                 ebrr_alist_activate_flow_s2,
    input  list_t                 ebrr_alist_activate_list_s2,
    input  logic                  ebrr_alist_requeue_valid_s2,
    input  flow_t                 ebrr_alist_requeue_flow_s2,
    input  list_t                 ebrr_alist_requeue_list_s2,
    input  logic                  ebrr_alist_dequeue_valid_s2,
    input  list_t                 ebrr_alist_dequeue_list_s2,
    output flow_t                 alist_ebrr_dequeue_flow_s2,
    output logic  [NUM_LISTS-1:0] alist_ebrr_occupied
);

  localparam int MaxArrayBits = 4096;
  localparam int NextBankW = $clog2((NUM_FLOWS * FLOW_W + MaxArrayBits - 1) / MaxArrayBits);
  localparam int NextBanks = 1 << NextBankW;
  localparam int BankDepth = NUM_FLOWS / NextBanks;
  localparam int BankIndexW = $clog2(BankDepth);

  typedef logic [BankIndexW-1:0] bank_index_t;

  logic [NUM_LISTS-1:0] occupied_q;
  logic [NUM_LISTS-1:0] occupied_d;
  flow_t head_q[NUM_LISTS];
  flow_t head_d[NUM_LISTS];
  logic [NUM_LISTS-1:0] head_en;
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
  flow_t head_after_s2[NUM_LISTS];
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
                             ebrr_alist_dequeue_list_s2 == list_t'(list);
      head_now_s2[list] = deferred_q && deferred_list_q == list_t'(list) ?
                          deferred_next_s2 : head_q[list];
      single_s2[list] = head_now_s2[list] == tail_q[list];
      head_after_s2[list] = occupied_q[list] ? head_now_s2[list] :
                            activate_hit_s2[list] ? ebrr_alist_activate_flow_s2 :
                            ebrr_alist_requeue_flow_s2;
    end
  end

  assign alist_ebrr_dequeue_flow_s2 = head_after_s2[ebrr_alist_dequeue_list_s2];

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
      head_en[list] = tail_en[list] || dequeue_hit_s2[list] ||
                      (deferred_q && deferred_list_q == list_t'(list));
      head_d[list] = head_now_s2[list];
      occupied_d[list] = occupied_q[list] || tail_en[list];
      if (!dequeue_hit_s2[list]) begin
        if (!occupied_q[list]) begin
          head_d[list] = activate_hit_s2[list] ? ebrr_alist_activate_flow_s2 :
                         ebrr_alist_requeue_flow_s2;
        end
      end else if (occupied_q[list]) begin
        if (single_s2[list]) begin
          head_d[list] = activate_hit_s2[list] ? ebrr_alist_activate_flow_s2 :
                         ebrr_alist_requeue_flow_s2;
          occupied_d[list] = tail_en[list];
        end
      end else begin
        head_d[list] = ebrr_alist_requeue_flow_s2;
        occupied_d[list] = activate_hit_s2[list] && requeue_hit_s2[list];
      end
    end
  end

  assign deferred_d = ebrr_alist_dequeue_valid_s2 && occupied_q[ebrr_alist_dequeue_list_s2] &&
                      !single_s2[ebrr_alist_dequeue_list_s2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      deferred_q <= 1'b0;
      deferred_list_q <= '0;
      deferred_flow_q <= '0;
      for (int list = 0; list < NUM_LISTS; list++) begin
        head_q[list] <= '0;
        tail_q[list] <= '0;
      end
    end else begin
      occupied_q <= occupied_d;
      deferred_q <= deferred_d;
      if (ebrr_alist_dequeue_valid_s2) begin
        deferred_list_q <= ebrr_alist_dequeue_list_s2;
        deferred_flow_q <= alist_ebrr_dequeue_flow_s2;
      end
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (head_en[list]) begin
          head_q[list] <= head_d[list];
        end
        if (tail_en[list]) begin
          tail_q[list] <= tail_d[list];
        end
      end
    end
  end

  assign alist_ebrr_occupied = occupied_q;

endmodule
