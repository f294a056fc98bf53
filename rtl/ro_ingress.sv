module ro_ingress
  import ro_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // only the packet length limit applies at intake
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       xbar_valid,
    input  xbar_flit_t                 xbar_flit,
    output logic                       xbar_ready,
    output logic       [NUM_FLOWS-1:0] xbar_xoff,

    output logic       ing_fbuf_write_valid_s1,
    output buf_write_t ing_fbuf_write_s1,
    input  addr_t      fbuf_ing_write_addr_s1,
    input  logic       fbuf_ing_write_stall_s1,
    input  count_t     fbuf_free_count,

    output logic     ing_sched_lookup_valid_s1,
    output flow_t    ing_sched_lookup_flow_s1,
    output logic     ing_sched_arrival_valid_s2,
    output arrival_t ing_sched_arrival_s2,

    input logic     fbuf_pkt_end_valid_s3,
    // only the flits that left the buffer change the flow count
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_end_t fbuf_pkt_end_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     fbuf_ing_abort_valid,
    input flow_t    fbuf_ing_abort_flow,
    input logic     fbuf_drain_end_valid,
    input pkt_in_t  fbuf_drain_end,

    output logic    ing_guard_pkt_in_valid_s1,
    output pkt_in_t ing_guard_pkt_in_s1,
    output count_t  ing_guard_open_count,

    output logic        [NUM_ING_REPORTS-1:0] ing_guard_err_valid,
    output err_report_t [NUM_ING_REPORTS-1:0] ing_guard_err,
    output tm_events_t                        ing_events,

    input  logic   csr_ing_cap_write_valid,
    input  flow_t  csr_ing_cap_write_flow,
    input  count_t csr_ing_cap_write_value,
    input  flow_t  csr_ing_cap_read_flow,
    output count_t ing_csr_cap_read_value
);

  localparam int ROOM_W = COUNT_W + 1;
  localparam int ARRAY_BITS_MAX = 4096;
  localparam int COUNT_BANK_FLOWS_FIT = 1 << ($clog2(ARRAY_BITS_MAX / (2 * COUNT_W) + 1) - 1);
  localparam int COUNT_BANK_FLOWS =
      (COUNT_BANK_FLOWS_FIT < NUM_FLOWS) ? COUNT_BANK_FLOWS_FIT : NUM_FLOWS;
  localparam int COUNT_BANKS = NUM_FLOWS / COUNT_BANK_FLOWS;
  localparam int COUNT_INDEX_W = $clog2(COUNT_BANK_FLOWS);

  // a packet end and the abort of its cycle, applied to the flow count in the next cycle
  typedef struct packed {
    flow_t flow;
    len_t read;
    len_t stored;
    len_t dropped;
  } count_end_t;

  typedef enum logic [1:0] {
    INTAKE_IDLE = 2'd0,
    INTAKE_OPEN = 2'd1,
    INTAKE_DROP = 2'd2
  } intake_state_e;

  // intake state
  intake_state_e intake_state_q;
  intake_state_e intake_state_d;
  flow_t intake_flow_q;
  len_t intake_len_q;
  len_t intake_len_d;
  logic intake_en;
  logic headless_run_q;
  logic headless_run_d;
  logic packet_open;
  logic packet_drop;
  logic packet_after;
  intake_state_e intake_state_now;
  logic head_pending_s1;
  logic abort_intake;

  // transfer decode
  logic xbar_transfer;
  logic xbar_head;
  logic xbar_tail;
  logic xbar_held_q;
  logic xbar_held_xoff_q;
  logic xbar_held_xoff_en;
  logic [NUM_FLOWS-1:0] xoff_window;
  logic xoff_window_flow;
  logic head_xoff;
  logic head_room;
  logic head_admit;
  logic head_drop_xoff;
  logic head_drop_nospace;
  logic head_missing_tail;
  logic body_store;
  logic flit_headless;
  logic flit_store;
  logic flit_cut;
  logic flit_at_limit;
  logic head_at_limit;
  logic body_at_limit;
  logic stomp_store;
  flow_t flit_flow;
  logic xbar_ready_d;
  logic intake_any;
  xbar_flit_t intake_flit;
  logic [1:0] store_count;
  logic [1:0] pending_count_s1;
  logic [2:0] pending_count_d;
  logic [3:0] buf_room;

  // stage 1, write slot and skid slot
  logic flit_valid_s1;
  logic flit_valid_d;
  logic flit_stomp_s1;
  logic flit_stomp_d;
  xbar_flit_t flit_s1;
  logic flit_cut_s1;
  logic skid_valid_s1;
  logic skid_valid_d;
  logic skid_stomp_s1;
  logic skid_stomp_d;
  xbar_flit_t skid_flit_s1;
  logic skid_cut_s1;
  logic slot_valid_now;
  logic slot_stomp_now;
  logic skid_valid_now;
  logic skid_stomp_now;
  logic slot_request_now;
  logic skid_busy_now;
  logic slot_free_s1;
  logic slot_load;
  logic skid_load;
  flow_t stomp_flow_s1;
  logic write_request_s1;
  logic write_stomp_s1;
  logic write_flit_s1;
  logic write_tail_s1;
  logic [NUM_WORDS-1:0] parity_bad_s1;
  logic parity_error_s1;
  len_t open_len_q;
  len_t open_len_d;

  // count events, registered from the transfer and from the packet end
  logic tail_accept;
  pkt_in_t tail_count;
  pkt_in_t stomp_count;
  logic count_in_valid_q;
  logic count_in_valid_d;
  flow_t count_in_flow_q;
  len_t count_in_len_q;
  pkt_in_t count_in_d;
  logic count_wait_valid_q;
  logic count_wait_valid_d;
  pkt_in_t count_wait_q;
  logic [NUM_FLOWS-1:0] count_in_select_q;
  logic [NUM_FLOWS-1:0] count_in_select_d;
  logic [NUM_FLOWS-1:0] count_wait_select_q;
  logic count_end_load;
  logic [NUM_FLOWS-1:0] count_end_select_q;
  logic [NUM_FLOWS-1:0] count_end_select_d;
  logic count_drain_valid_q;
  pkt_in_t count_drain_q;
  logic [NUM_FLOWS-1:0] count_drain_select_q;
  logic count_end_valid_q;
  flow_t count_end_flow_q;
  count_end_t count_end_d;
  logic abort_tail_s1;
  logic [1:0] abort_flits_s1;

  // per-flow flit counts and caps
  flow_hold_t flow_hold[NUM_FLOWS];
  flow_hold_t hold_in;
  flow_hold_t hold_end;
  flow_hold_t hold_drain;
  flow_hold_t hold_check;
  logic cap_check_valid_q;
  flow_t cap_check_flow_q;
  flow_t check_flow;
  logic count_end_valid;
  flow_t count_end_flow;
  count_t count_end_change_d;
  logic drain_same_end_d;
  count_t count_end_total_d;
  logic count_drain_valid;
  flow_t count_drain_flow;
  count_t count_drain_change;
  logic count_same_flow;
  logic drain_same_in;
  logic drain_same_end;
  count_t count_in_total;
  count_t count_end_total;
  count_t count_in_value;
  count_t count_end_value;
  count_t count_drain_value;
  logic [XOFF_LAG-1:0][NUM_FLOWS-1:0] xoff_history_q;

  // events and reports
  tm_events_t events_d;
  logic [NUM_ING_REPORTS-1:0] report_raise;
  err_report_t [NUM_ING_REPORTS-1:0] report_new;

  // An abort from the buffer closes the packet at intake: its later flits are dropped as if it
  // had been cut. A head already waiting in stage 1 belongs to the next packet, which stays.
  assign head_pending_s1 = (flit_valid_s1 && flit_s1.head) || (skid_valid_s1 && skid_flit_s1.head);
  assign abort_intake = fbuf_ing_abort_valid && intake_state_q == INTAKE_OPEN && !head_pending_s1;
  assign intake_state_now = abort_intake ? INTAKE_DROP : intake_state_q;

  assign packet_open = intake_state_now == INTAKE_OPEN;
  assign packet_drop = intake_state_now == INTAKE_DROP;

  assign xbar_transfer = xbar_valid && xbar_ready;
  assign xbar_head = xbar_flit.head;
  assign xbar_tail = xbar_flit.tail;

  // xoff window of the presented head
  always_comb begin
    xoff_window = xbar_xoff;
    for (int lag = 0; lag < XOFF_LAG; lag++) begin
      xoff_window = xoff_window & xoff_history_q[lag];
    end
  end

  assign xoff_window_flow = xoff_window[xbar_flit.flow];
  assign xbar_held_xoff_en = !xbar_held_q;
  assign head_xoff = xbar_held_q ? xbar_held_xoff_q : xoff_window_flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_held_q <= 1'b0;
    end else begin
      xbar_held_q <= xbar_valid && !xbar_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_held_xoff_q <= 1'b0;
    end else if (xbar_held_xoff_en) begin
      xbar_held_xoff_q <= xoff_window_flow;
    end
  end

  // room left once every accepted flit is written
  assign pending_count_s1 = {1'b0, flit_valid_s1} + {1'b0, flit_stomp_s1} + {1'b0, skid_valid_s1} +
      {1'b0, skid_stomp_s1};

  always_comb begin
    for (int extra = 0; extra < 4; extra++) begin
      buf_room[extra] = {1'b0, fbuf_free_count} >=
          ROOM_W'(MAX_PKT_LEN + extra) + ROOM_W'(pending_count_s1);
    end
  end

  // classify the transferred flit
  assign head_missing_tail = xbar_transfer && xbar_head && (packet_open || packet_drop);
  assign stomp_store = xbar_transfer && xbar_head && packet_open;
  assign head_room = stomp_store ? buf_room[1] : buf_room[0];
  assign head_drop_xoff = xbar_transfer && xbar_head && head_xoff;
  assign head_drop_nospace = xbar_transfer && xbar_head && !head_xoff && !head_room;
  assign head_admit = xbar_transfer && xbar_head && !head_xoff && head_room;
  assign body_store = xbar_transfer && !xbar_head && packet_open;
  assign flit_headless = xbar_transfer && !xbar_head && intake_state_now == INTAKE_IDLE;
  assign flit_store = head_admit || body_store;
  assign flit_flow = xbar_head ? xbar_flit.flow : intake_flow_q;

  // over-length cut
  assign head_at_limit = cfg.max_pkt_len <= len_t'(1);
  assign body_at_limit = (intake_len_q + len_t'(1) >= cfg.max_pkt_len) ||
      (intake_len_q + len_t'(1) >= len_t'(MAX_PKT_LEN));
  assign flit_at_limit = xbar_head ? head_at_limit : body_at_limit;
  assign flit_cut = flit_store && !xbar_tail && flit_at_limit;

  always_comb begin
    intake_state_d = intake_state_now;
    intake_len_d   = intake_len_q;
    if (xbar_transfer && xbar_head) begin
      intake_len_d = len_t'(1);
      if (xbar_tail) begin
        intake_state_d = INTAKE_IDLE;
      end else if (head_admit && !flit_cut) begin
        intake_state_d = INTAKE_OPEN;
      end else begin
        intake_state_d = INTAKE_DROP;
      end
    end else if (xbar_transfer && (packet_open || packet_drop)) begin
      intake_len_d = intake_len_q + len_t'(body_store);
      if (xbar_tail) begin
        intake_state_d = INTAKE_IDLE;
      end else if (flit_cut) begin
        intake_state_d = INTAKE_DROP;
      end
    end
  end

  assign intake_en = xbar_transfer || abort_intake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state_q <= INTAKE_IDLE;
      intake_len_q   <= '0;
    end else if (intake_en) begin
      intake_state_q <= intake_state_d;
      intake_len_q   <= intake_len_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_flow_q <= '0;
    end else if (xbar_transfer && xbar_head) begin
      intake_flow_q <= xbar_flit.flow;
    end
  end

  assign headless_run_d = flit_headless || (headless_run_q && !(xbar_transfer && xbar_head));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headless_run_q <= 1'b0;
    end else begin
      headless_run_q <= headless_run_d;
    end
  end

  // crossbar ready
  // Ready drops while stage 1 owes two writes or more, because the next transfer can bring a head
  // together with the stomp flit of a missing tail and the two slots must hold both.
  assign store_count = {1'b0, flit_store} + {1'b0, stomp_store};
  assign pending_count_d = 3'(flit_valid_d) + 3'(flit_stomp_d) + 3'(skid_valid_d) +
      3'(skid_stomp_d);
  assign packet_after = intake_state_d != INTAKE_IDLE;
  assign xbar_ready_d = pending_count_d < 3'd2 && (packet_after || buf_room[store_count]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_ready <= 1'b0;
    end else begin
      xbar_ready <= xbar_ready_d;
    end
  end

  // stage 1 slots
  // A flit that the buffer cannot take waits in the write slot, and the next transfer goes to the
  // skid slot. A stomp flit owed for a missing tail is a mark on the slot of the flit it precedes.
  assign write_request_s1 = flit_valid_s1 || flit_stomp_s1;
  assign ing_fbuf_write_valid_s1 = write_request_s1 && !fbuf_ing_write_stall_s1;
  assign write_stomp_s1 = ing_fbuf_write_valid_s1 && flit_stomp_s1;
  assign write_flit_s1 = ing_fbuf_write_valid_s1 && !flit_stomp_s1;

  // An abort drops what stage 1 still holds of the aborted packet: body flits and the stomp flit
  // of a missing tail. The abort never comes with a write of that packet's tail or stomp flit.
  assign slot_valid_now = flit_valid_s1 && !(fbuf_ing_abort_valid && !flit_s1.head);
  assign slot_stomp_now = flit_stomp_s1 && !fbuf_ing_abort_valid;
  assign skid_valid_now = skid_valid_s1 && !(fbuf_ing_abort_valid && !skid_flit_s1.head);
  assign skid_stomp_now = skid_stomp_s1 && !fbuf_ing_abort_valid;
  assign slot_request_now = slot_valid_now || slot_stomp_now;
  assign skid_busy_now = skid_valid_now || skid_stomp_now;

  assign slot_free_s1 = !slot_request_now || write_flit_s1 || (write_stomp_s1 && !slot_valid_now);
  assign intake_any = flit_store || stomp_store;
  assign slot_load = slot_free_s1 && (skid_busy_now || intake_any);
  assign skid_load = intake_any && (!slot_free_s1 || skid_busy_now);

  always_comb begin
    if (!slot_free_s1) begin
      flit_valid_d = slot_valid_now;
      flit_stomp_d = slot_stomp_now && !write_stomp_s1;
    end else if (skid_busy_now) begin
      flit_valid_d = skid_valid_now;
      flit_stomp_d = skid_stomp_now;
    end else begin
      flit_valid_d = flit_store;
      flit_stomp_d = stomp_store;
    end
  end

  assign skid_valid_d = (skid_load && flit_store) || (skid_valid_now && !slot_free_s1);
  assign skid_stomp_d = (skid_load && stomp_store) || (skid_stomp_now && !slot_free_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_s1 <= 1'b0;
      flit_stomp_s1 <= 1'b0;
      skid_valid_s1 <= 1'b0;
      skid_stomp_s1 <= 1'b0;
    end else begin
      flit_valid_s1 <= flit_valid_d;
      flit_stomp_s1 <= flit_stomp_d;
      skid_valid_s1 <= skid_valid_d;
      skid_stomp_s1 <= skid_stomp_d;
    end
  end

  always_comb begin
    intake_flit = xbar_flit;
    intake_flit.tail = xbar_tail || flit_cut;
    intake_flit.flow = flit_flow;
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      flit_s1 <= skid_busy_now ? skid_flit_s1 : intake_flit;
      flit_cut_s1 <= skid_busy_now ? skid_cut_s1 : flit_cut;
    end
    if (skid_load) begin
      skid_flit_s1 <= intake_flit;
      skid_cut_s1  <= flit_cut;
    end
  end

  // only one stomp flit is owed at a time
  always_ff @(posedge clk) begin
    if (stomp_store) begin
      stomp_flow_s1 <= intake_flow_q;
    end
  end

  // parity
  always_comb begin
    for (int word = 0; word < NUM_WORDS; word++) begin
      parity_bad_s1[word] = ^{flit_s1.data[word*WORD_W+:WORD_W], flit_s1.parity[word]};
    end
  end

  assign parity_error_s1 = write_flit_s1 && |parity_bad_s1;

  // buffer write
  assign write_tail_s1   = flit_stomp_s1 || flit_s1.tail;

  always_comb begin
    if (flit_stomp_s1) begin
      ing_fbuf_write_s1.data   = '0;
      ing_fbuf_write_s1.flow   = stomp_flow_s1;
      ing_fbuf_write_s1.head   = 1'b0;
      ing_fbuf_write_s1.tail   = 1'b1;
      ing_fbuf_write_s1.poison = 1'b0;
      ing_fbuf_write_s1.stomp  = 1'b1;
    end else begin
      ing_fbuf_write_s1.data   = flit_s1.data;
      ing_fbuf_write_s1.flow   = flit_s1.flow;
      ing_fbuf_write_s1.head   = flit_s1.head;
      ing_fbuf_write_s1.tail   = flit_s1.tail;
      ing_fbuf_write_s1.poison = |parity_bad_s1;
      ing_fbuf_write_s1.stomp  = flit_cut_s1;
    end
  end

  // open packet length
  assign open_len_d = (write_tail_s1 || fbuf_ing_abort_valid) ? '0 : open_len_q + len_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_len_q <= '0;
    end else if (ing_fbuf_write_valid_s1 || fbuf_ing_abort_valid) begin
      open_len_q <= open_len_d;
    end
  end

  // an aborted packet is reported with the flits stored so far, a body flit written now included
  assign ing_guard_open_count = count_t'(open_len_q);
  assign ing_guard_pkt_in_valid_s1 = (ing_fbuf_write_valid_s1 && write_tail_s1) ||
      fbuf_ing_abort_valid;
  assign ing_guard_pkt_in_s1.flow = fbuf_ing_abort_valid ? fbuf_ing_abort_flow :
      ing_fbuf_write_s1.flow;
  assign ing_guard_pkt_in_s1.len = open_len_q + len_t'(ing_fbuf_write_valid_s1);

  // scheduler lookup and arrival
  assign ing_sched_lookup_valid_s1 = write_flit_s1 && flit_s1.head;
  assign ing_sched_lookup_flow_s1 = flit_s1.flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sched_arrival_valid_s2 <= 1'b0;
    end else begin
      ing_sched_arrival_valid_s2 <= ing_sched_lookup_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_sched_lookup_valid_s1) begin
      ing_sched_arrival_s2.flow <= flit_s1.flow;
      ing_sched_arrival_s2.head_addr <= fbuf_ing_write_addr_s1;
      ing_sched_arrival_s2.single <= flit_s1.tail || parity_error_s1;
    end
  end

  // Each count port keeps its flow also as a one-hot select, decoded a cycle ahead, because a
  // 512-way decode in front of the lookup left too little of the cycle for the add, the cap
  // compare and the fan-out into the xoff flops.
  function automatic logic [NUM_FLOWS-1:0] flow_select(input flow_t flow);
    return NUM_FLOWS'(1) << flow;
  endfunction

  // tail counts from the transfer
  // A tail is counted from the classification of its transfer, so a write held back in stage 1
  // does not delay it and the late write stall stays off the count lookup. The stomp flit of a
  // missing tail goes first, and a 1-flit head that comes with it waits one cycle. No transfer
  // can follow in that cycle because the two owe two writes.
  assign tail_accept = flit_store && intake_flit.tail;
  assign tail_count  = '{flow : flit_flow, len: intake_len_d};
  assign stomp_count = '{flow : intake_flow_q, len: intake_len_q + len_t'(1)};

  always_comb begin
    count_in_valid_d = 1'b0;
    count_in_d = count_wait_q;
    count_wait_valid_d = 1'b0;
    if (stomp_store) begin
      count_in_valid_d = 1'b1;
      count_in_d = stomp_count;
      count_wait_valid_d = tail_accept;
    end else if (tail_accept) begin
      count_in_valid_d = 1'b1;
      count_in_d = tail_count;
    end else if (count_wait_valid_q) begin
      count_in_valid_d = 1'b1;
    end
  end

  // The one-hot select does not wait for the admission of the transfer, which comes late from the
  // xoff window. It only matters when a count is loaded: a waiting count allows no transfer, and a
  // presented head with a packet open can only bring a stomp flit.
  always_comb begin
    count_in_select_d = flow_select(flit_flow);
    if (count_wait_valid_q) begin
      count_in_select_d = count_wait_select_q;
    end else if (xbar_head && packet_open) begin
      count_in_select_d = flow_select(intake_flow_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_in_valid_q   <= 1'b0;
      count_wait_valid_q <= 1'b0;
    end else begin
      count_in_valid_q   <= count_in_valid_d;
      count_wait_valid_q <= count_wait_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (count_in_valid_d) begin
      count_in_flow_q <= count_in_d.flow;
      count_in_len_q  <= count_in_d.len;
    end
    count_in_select_q <= count_in_select_d;
    if (count_wait_valid_d) begin
      count_wait_q <= tail_count;
    end
    if (!count_wait_valid_q) begin
      count_wait_select_q <= flow_select(flit_flow);
    end
  end

  // packet end and abort, applied a cycle late
  // The aborted packet's flits still in stage 1 are its non-head flits and an owed stomp flit. If
  // one of them is its tail, the whole packet was counted at the transfer, and the flits that the
  // abort drops come off again. Any write in the cycle of an abort is a body flit of that packet.
  // The buffer ends the packet in the cycle of its abort, but the register takes an abort alone
  // as well. An added stall stomp flit was never stored, so it is not taken off.
  assign count_end_load = fbuf_pkt_end_valid_s3 || fbuf_ing_abort_valid;
  assign abort_tail_s1 = (flit_valid_s1 && !flit_s1.head && flit_s1.tail) || flit_stomp_s1 ||
      (skid_valid_s1 && !skid_flit_s1.head && skid_flit_s1.tail) || skid_stomp_s1;
  assign abort_flits_s1 = 2'(flit_valid_s1 && !flit_s1.head) + 2'(flit_stomp_s1) +
      2'(skid_valid_s1 && !skid_flit_s1.head) + 2'(skid_stomp_s1);

  always_comb begin
    count_end_d.flow   = fbuf_pkt_end_s3.flow;
    count_end_select_d = flow_select(fbuf_pkt_end_s3.flow);
    if (fbuf_ing_abort_valid) begin
      count_end_d.flow   = fbuf_ing_abort_flow;
      count_end_select_d = flow_select(fbuf_ing_abort_flow);
    end
    count_end_d.read = '0;
    if (fbuf_pkt_end_valid_s3) begin
      count_end_d.read = fbuf_pkt_end_s3.len - len_t'(fbuf_pkt_end_s3.added);
    end
    count_end_d.stored  = '0;
    count_end_d.dropped = '0;
    if (fbuf_ing_abort_valid && abort_tail_s1) begin
      count_end_d.dropped = len_t'(abort_flits_s1) - len_t'(ing_fbuf_write_valid_s1);
    end else if (fbuf_ing_abort_valid) begin
      count_end_d.stored = open_len_q + len_t'(ing_fbuf_write_valid_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_end_valid_q <= 1'b0;
    end else begin
      count_end_valid_q <= count_end_load;
    end
  end

  always_ff @(posedge clk) begin
    if (count_end_load) begin
      count_end_flow_q   <= count_end_d.flow;
      count_end_select_q <= count_end_select_d;
    end
  end

  // drain end, a cycle late like the packet end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_drain_valid_q <= 1'b0;
    end else begin
      count_drain_valid_q <= fbuf_drain_end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fbuf_drain_end_valid) begin
      count_drain_q <= fbuf_drain_end;
      count_drain_select_q <= flow_select(fbuf_drain_end.flow);
    end
  end

  // flit counts per flow
  // Updates of one flow in one cycle are merged into the write of the earliest port in the order
  // in, end, drain. Each port's total change is found beside the lookup, so the looked-up count
  // meets a single add. Changes are added modulo the count width, a decrease as its two's
  // complement.
  assign count_end_valid = count_end_valid_q;
  assign count_end_flow = count_end_flow_q;
  assign count_drain_valid = count_drain_valid_q;
  assign count_drain_flow = count_drain_q.flow;
  assign count_drain_change = -count_t'(count_drain_q.len);

  // The end and the drain of the next cycle are merged ahead, from the inputs of their registers.
  // The in port is merged in its own cycle from the registered flows, because its flow and length
  // follow the transfer, which is known late.
  assign count_end_change_d = count_t'(count_end_d.stored) - count_t'(count_end_d.read) -
      count_t'(count_end_d.dropped);
  assign drain_same_end_d = count_end_load && fbuf_drain_end_valid &&
      count_end_d.flow == fbuf_drain_end.flow;
  assign count_end_total_d = count_end_change_d +
      (drain_same_end_d ? -count_t'(fbuf_drain_end.len) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_same_end <= 1'b0;
    end else begin
      drain_same_end <= drain_same_end_d;
    end
  end

  always_ff @(posedge clk) begin
    if (count_end_load) begin
      count_end_total <= count_end_total_d;
    end
  end

  assign count_same_flow = count_in_valid_q && count_end_valid && count_in_flow_q == count_end_flow;
  assign drain_same_in = count_in_valid_q && count_drain_valid &&
      count_in_flow_q == count_drain_flow;

  // the end's total already holds a drain of the same flow
  always_comb begin
    count_in_total = count_t'(count_in_len_q);
    if (count_same_flow) begin
      count_in_total = count_in_total + count_end_total;
    end else if (drain_same_in) begin
      count_in_total = count_in_total + count_drain_change;
    end
  end

  // The new count is compared with the cap as one three-operand sum, so the compare does not wait
  // for the carry of the count's own add.
  function automatic logic reaches_cap(input flow_hold_t hold, input count_t change);
    logic signed [COUNT_W+1:0] margin;
    margin = $signed({2'b00, hold.count}) + $signed({{2{change[COUNT_W-1]}}, change}) -
        $signed({2'b00, hold.cap});
    return !margin[COUNT_W+1];
  endfunction

  always_comb begin
    hold_in = '0;
    hold_end = '0;
    hold_drain = '0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      hold_in = hold_in | (count_in_select_q[flow] ? flow_hold[flow] : '0);
      hold_end = hold_end | (count_end_select_q[flow] ? flow_hold[flow] : '0);
      hold_drain = hold_drain | (count_drain_select_q[flow] ? flow_hold[flow] : '0);
    end
  end

  assign count_in_value = hold_in.count + count_in_total;
  assign count_end_value = hold_end.count + count_end_total;
  assign count_drain_value = hold_drain.count + count_drain_change;

  for (genvar bank = 0; bank < COUNT_BANKS; bank++) begin : g_count_bank
    localparam flow_t BankBase = flow_t'(bank * COUNT_BANK_FLOWS);
    localparam flow_t BankMask = flow_t'(COUNT_BANK_FLOWS - 1);

    count_t count_q[COUNT_BANK_FLOWS];
    count_t cap_q[COUNT_BANK_FLOWS];
    logic in_write;
    logic end_write;
    logic drain_write;
    logic cap_write;

    assign in_write = count_in_valid_q && (count_in_flow_q & ~BankMask) == BankBase;
    assign end_write = count_end_valid && !count_same_flow &&
        (count_end_flow & ~BankMask) == BankBase;
    assign drain_write = count_drain_valid && !drain_same_in && !drain_same_end &&
        (count_drain_flow & ~BankMask) == BankBase;
    assign cap_write = csr_ing_cap_write_valid && (csr_ing_cap_write_flow & ~BankMask) == BankBase;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int index = 0; index < COUNT_BANK_FLOWS; index++) begin
          count_q[index] <= '0;
        end
      end else begin
        if (drain_write) begin
          count_q[count_drain_flow[COUNT_INDEX_W-1:0]] <= count_drain_value;
        end
        if (end_write) begin
          count_q[count_end_flow[COUNT_INDEX_W-1:0]] <= count_end_value;
        end
        if (in_write) begin
          count_q[count_in_flow_q[COUNT_INDEX_W-1:0]] <= count_in_value;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int index = 0; index < COUNT_BANK_FLOWS; index++) begin
          cap_q[index] <= count_t'(FLOW_CAP_RESET);
        end
      end else if (cap_write) begin
        cap_q[csr_ing_cap_write_flow[COUNT_INDEX_W-1:0]] <= csr_ing_cap_write_value;
      end
    end

    for (genvar index = 0; index < COUNT_BANK_FLOWS; index++) begin : g_read
      assign flow_hold[bank*COUNT_BANK_FLOWS+index] = '{cap: cap_q[index], count: count_q[index]};
    end
  end

  // register port, the recheck of a written cap or an APB read
  // A cap is written in the cycle after the APB write decision and checked against the count in
  // the next one. An APB read cannot fall in that cycle because the next access needs its setup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_check_valid_q <= 1'b0;
      cap_check_flow_q  <= '0;
    end else begin
      cap_check_valid_q <= csr_ing_cap_write_valid;
      if (csr_ing_cap_write_valid) begin
        cap_check_flow_q <= csr_ing_cap_write_flow;
      end
    end
  end

  assign check_flow = cap_check_valid_q ? cap_check_flow_q : csr_ing_cap_read_flow;
  assign hold_check = flow_hold[check_flow];
  assign ing_csr_cap_read_value = hold_check.cap;

  // xoff of the updated flows and of a flow whose cap was written
  // A count update of the checked flow in the same cycle wins because it is written last, and it
  // reads the same new cap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_xoff <= '0;
    end else begin
      if (cap_check_valid_q) begin
        xbar_xoff[cap_check_flow_q] <= hold_check.count >= hold_check.cap;
      end
      if (count_drain_valid) begin
        xbar_xoff[count_drain_flow] <= reaches_cap(hold_drain, count_drain_change);
      end
      if (count_end_valid) begin
        xbar_xoff[count_end_flow] <= reaches_cap(hold_end, count_end_total);
      end
      if (count_in_valid_q) begin
        xbar_xoff[count_in_flow_q] <= reaches_cap(hold_in, count_in_total);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff_history_q <= '0;
    end else begin
      xoff_history_q <= {xoff_history_q[XOFF_LAG-2:0], xbar_xoff};
    end
  end

  // events
  always_comb begin
    events_d = '0;
    events_d.flit_in = ing_fbuf_write_valid_s1;
    events_d.pkt_in = ing_fbuf_write_valid_s1 && write_tail_s1;
    events_d.parity_error = parity_error_s1;
    events_d.discard_xoff = head_drop_xoff;
    events_d.discard_nospace = head_drop_nospace;
    events_d.discard_headless = flit_headless;
    events_d.overlength = flit_cut;
    events_d.missing_tail = head_missing_tail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_events <= '0;
    end else begin
      ing_events <= events_d;
    end
  end

  // error reports, one register per type
  always_comb begin
    report_raise[ING_REPORT_PARITY] = parity_error_s1;
    report_raise[ING_REPORT_MISSING_TAIL] = head_missing_tail;
    report_raise[ING_REPORT_OVERLENGTH] = flit_cut;
    report_raise[ING_REPORT_XOFF] = head_drop_xoff;
    report_raise[ING_REPORT_HEADLESS] = flit_headless && !headless_run_q;

    report_new[ING_REPORT_PARITY] = '{
        err_type: ERR_PARITY,
        flow : flit_s1.flow,
        info: 16'(parity_bad_s1)
    };
    report_new[ING_REPORT_MISSING_TAIL] = '{
        err_type: ERR_MISSING_TAIL,
        flow : intake_flow_q,
        info: '0
    };
    report_new[ING_REPORT_OVERLENGTH] = '{err_type: ERR_OVERLENGTH, flow : flit_flow, info: '0};
    report_new[ING_REPORT_XOFF] = '{err_type: ERR_XOFF_DISCARD, flow : xbar_flit.flow, info: '0};
    report_new[ING_REPORT_HEADLESS] = '{err_type: ERR_HEADLESS, flow : xbar_flit.flow, info: '0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_guard_err_valid <= '0;
    end else begin
      ing_guard_err_valid <= report_raise;
    end
  end

  always_ff @(posedge clk) begin
    for (int report = 0; report < NUM_ING_REPORTS; report++) begin
      if (report_raise[report]) begin
        ing_guard_err[report] <= report_new[report];
      end
    end
  end

endmodule
