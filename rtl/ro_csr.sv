module ro_csr
  import ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // no access is refused for its protection type
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic       irq,
    output csr_cfg_t   cfg,
    input  tm_events_t events,

    output logic     csr_sched_quantum_write_valid,
    output flow_t    csr_sched_quantum_write_flow,
    output quantum_t csr_sched_quantum_write_value,
    output flow_t    csr_sched_quantum_read_flow,
    input  quantum_t sched_csr_quantum_read_value,
    output logic     csr_ing_cap_write_valid,
    output flow_t    csr_ing_cap_write_flow,
    output count_t   csr_ing_cap_write_value,
    output flow_t    csr_ing_cap_read_flow,
    input  count_t   ing_csr_cap_read_value,
    output logic     csr_sched_release_valid,
    output flow_t    csr_sched_release_flow,
    input  logic     sched_csr_held_valid,
    input  flow_t    sched_csr_held_flow,

    input  logic                                     guard_csr_log_valid,
    input  err_report_t                              guard_csr_log_entry,
    input  logic        [$clog2(ERRLOG_DEPTH+1)-1:0] guard_csr_log_count,
    input  logic                                     guard_csr_log_overflow,
    output logic                                     csr_guard_log_pop,
    output logic                                     csr_guard_log_clear_overflow,
    input  logic                                     guard_csr_fatal_accounting,
    input  logic                                     egr_csr_fatal_link
);

  localparam int LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int NAK_LIMIT_W = $bits(cfg.nak_limit);

  // An acknowledge can reach the port 64 cycles after its flit left, so a shorter nonzero timeout
  // is refused. It would resend flits still being acknowledged and can break a healthy link.
  localparam int REPLAY_TIMEOUT_MIN = 64;

  // register map
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_CTRL = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_MAX_PKT_LEN = 16'h0024;
  localparam logic [15:0] ADDR_STALL_LIMIT = 16'h0028;
  localparam logic [15:0] ADDR_REPLAY_TIMEOUT = 16'h002C;
  localparam logic [15:0] ADDR_SCRUB_INTERVAL = 16'h0030;
  localparam logic [15:0] ADDR_NAK_LIMIT = 16'h0034;
  localparam logic [15:0] ADDR_ERRLOG_ENTRY = 16'h0040;
  localparam logic [15:0] ADDR_ERRLOG_POP = 16'h0044;
  localparam logic [15:0] ADDR_ERRLOG_CTRL = 16'h0048;
  localparam logic [15:0] ADDR_QUARANTINE_FLOW = 16'h0050;
  localparam logic [15:0] ADDR_QUARANTINE_RELEASE = 16'h0054;

  // counter window 0x0100-0x01FC, quantum window 0x1000-0x1FFC, cap window 0x2000-0x2FFC
  localparam logic [7:0] COUNTER_PAGE = 8'h01;
  localparam int COUNTER_SLOT_W = 6;
  localparam logic [3:0] QUANTUM_PAGE = 4'h1;
  localparam logic [3:0] CAP_PAGE = 4'h2;
  localparam int FLOW_SLOT_W = 10;

  localparam logic [31:0] ID_VALUE = 32'h524F_0100;

  // status and error log fields
  localparam int STATUS_FATAL_BIT = 0;
  localparam int STATUS_FATAL_LINK_BIT = 1;
  localparam int STATUS_LOG_COUNT_LSB = 8;
  localparam int STATUS_LOG_OVERFLOW_BIT = 16;
  localparam int ENTRY_TYPE_LSB = 0;
  localparam int ENTRY_FLOW_LSB = 4;
  localparam int ENTRY_INFO_LSB = 16;
  localparam int HELD_VALID_BIT = 31;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_MAX_PKT_LEN,
    SEL_STALL_LIMIT,
    SEL_REPLAY_TIMEOUT,
    SEL_SCRUB_INTERVAL,
    SEL_NAK_LIMIT,
    SEL_ERRLOG_ENTRY,
    SEL_ERRLOG_POP,
    SEL_ERRLOG_CTRL,
    SEL_QUARANTINE_FLOW,
    SEL_QUARANTINE_RELEASE,
    SEL_COUNTER,
    SEL_QUANTUM,
    SEL_CAP
  } reg_sel_e;

  reg_sel_e reg_sel;
  logic [COUNTER_SLOT_W-1:0] counter_slot;
  logic [FLOW_SLOT_W-1:0] flow_slot;
  logic [NUM_COUNTERS-1:0] counter_hit;
  logic setup;
  logic access_wait;
  logic write_error;

  // address decode taken in the setup phase
  reg_sel_e sel_q;
  flow_t access_flow_q;
  logic [NUM_COUNTERS-1:0] counter_hit_q;
  logic write_error_q;
  logic write_en;
  logic read_error;
  logic [31:0] read_value;

  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_d;
  logic [31:0] prdata_q;

  csr_cfg_t cfg_q;
  logic ctrl_en;
  logic max_pkt_len_en;
  logic stall_limit_en;
  logic replay_timeout_en;
  logic scrub_interval_en;
  logic nak_limit_en;

  tm_events_t event_bits;
  logic [COUNTER_W-1:0] counter_q[NUM_COUNTERS];

  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic irq_status_en;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic irq_enable_en;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic irq_q;
  logic fatal_prev_q;
  logic fatal_link_prev_q;
  logic overflow_prev_q;

  logic log_pop_q;
  logic log_clear_overflow_q;
  logic quantum_write_en;
  logic release_en;
  logic release_valid_q;
  flow_t release_flow_q;
  logic quantum_write_valid_q;
  flow_t quantum_write_flow_q;
  quantum_t quantum_write_value_q;

  // address decode
  assign counter_slot = paddr[2+:COUNTER_SLOT_W];
  assign flow_slot = paddr[2+:FLOW_SLOT_W];

  always_comb begin
    reg_sel = SEL_NONE;
    unique case (paddr)
      ADDR_ID:                 reg_sel = SEL_ID;
      ADDR_CTRL:               reg_sel = SEL_CTRL;
      ADDR_STATUS:             reg_sel = SEL_STATUS;
      ADDR_IRQ_STATUS:         reg_sel = SEL_IRQ_STATUS;
      ADDR_IRQ_ENABLE:         reg_sel = SEL_IRQ_ENABLE;
      ADDR_MAX_PKT_LEN:        reg_sel = SEL_MAX_PKT_LEN;
      ADDR_STALL_LIMIT:        reg_sel = SEL_STALL_LIMIT;
      ADDR_REPLAY_TIMEOUT:     reg_sel = SEL_REPLAY_TIMEOUT;
      ADDR_SCRUB_INTERVAL:     reg_sel = SEL_SCRUB_INTERVAL;
      ADDR_NAK_LIMIT:          reg_sel = SEL_NAK_LIMIT;
      ADDR_ERRLOG_ENTRY:       reg_sel = SEL_ERRLOG_ENTRY;
      ADDR_ERRLOG_POP:         reg_sel = SEL_ERRLOG_POP;
      ADDR_ERRLOG_CTRL:        reg_sel = SEL_ERRLOG_CTRL;
      ADDR_QUARANTINE_FLOW:    reg_sel = SEL_QUARANTINE_FLOW;
      ADDR_QUARANTINE_RELEASE: reg_sel = SEL_QUARANTINE_RELEASE;
      default: begin
        if (paddr[15:8] == COUNTER_PAGE && paddr[1:0] == 2'b00 &&
            32'(counter_slot) < NUM_COUNTERS) begin
          reg_sel = SEL_COUNTER;
        end else if (paddr[15:12] == QUANTUM_PAGE && paddr[1:0] == 2'b00 &&
                     32'(flow_slot) < NUM_FLOWS) begin
          reg_sel = SEL_QUANTUM;
        end else if (paddr[15:12] == CAP_PAGE && paddr[1:0] == 2'b00 &&
                     32'(flow_slot) < NUM_FLOWS) begin
          reg_sel = SEL_CAP;
        end
      end
    endcase
  end

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      counter_hit[i] = reg_sel == SEL_COUNTER && counter_slot == COUNTER_SLOT_W'(i);
    end
  end

  // every access is decided in its wait state, so state changes at the edge that ends it
  assign setup = psel && !penable;
  assign access_wait = psel && penable && !pready_q;

  always_comb begin
    write_error = 1'b0;
    unique case (reg_sel)
      SEL_NONE:               write_error = 1'b1;
      SEL_MAX_PKT_LEN:        write_error = pwdata == '0 || pwdata > 32'(MAX_PKT_LEN);
      SEL_STALL_LIMIT, SEL_SCRUB_INTERVAL: begin
        write_error = |pwdata[31:LIMIT_W];
      end
      SEL_REPLAY_TIMEOUT: begin
        write_error = (pwdata != '0)
            && ((pwdata < 32'(REPLAY_TIMEOUT_MIN)) || (|pwdata[31:LIMIT_W]));
      end
      SEL_NAK_LIMIT:          write_error = |pwdata[31:NAK_LIMIT_W];
      SEL_QUARANTINE_RELEASE: write_error = pwdata >= 32'(NUM_FLOWS);
      SEL_QUANTUM: begin
        write_error = pwdata < 32'(QUANTUM_MIN) || pwdata > 32'(QUANTUM_MAX);
      end
      SEL_CAP:                write_error = pwdata > 32'(BUF_FLITS);
      default:                write_error = 1'b0;
    endcase
    // byte writes are refused at every address
    if (pstrb != 4'b1111) write_error = 1'b1;
  end

  // APB holds paddr and pwdata from the setup phase, so the access phase decides from flops.
  // These flops have no reset: a setup phase in the last cycle of the synchronized reset must
  // still be decoded, because its access completes in the first cycle out of reset. They are
  // read only in an access phase, which always follows a setup.
  always_ff @(posedge clk) begin
    if (setup) begin
      sel_q <= reg_sel;
      access_flow_q <= paddr[2+:FLOW_W];
      counter_hit_q <= counter_hit;
      write_error_q <= write_error;
    end
  end

  assign read_error = sel_q == SEL_NONE;
  assign write_en = access_wait && pwrite && !write_error_q;

  // configuration
  assign ctrl_en = write_en && sel_q == SEL_CTRL;
  assign max_pkt_len_en = write_en && sel_q == SEL_MAX_PKT_LEN;
  assign stall_limit_en = write_en && sel_q == SEL_STALL_LIMIT;
  assign replay_timeout_en = write_en && sel_q == SEL_REPLAY_TIMEOUT;
  assign scrub_interval_en = write_en && sel_q == SEL_SCRUB_INTERVAL;
  assign nak_limit_en = write_en && sel_q == SEL_NAK_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.quarantine_hold <= 1'b0;
      cfg_q.max_pkt_len <= len_t'(MAX_PKT_LEN);
      cfg_q.stall_limit <= LIMIT_W'(STALL_LIMIT_RESET);
      cfg_q.replay_timeout <= LIMIT_W'(REPLAY_TIMEOUT_RESET);
      cfg_q.scrub_interval <= LIMIT_W'(SCRUB_INTERVAL_RESET);
      cfg_q.nak_limit <= NAK_LIMIT_W'(NAK_LIMIT_RESET);
    end else begin
      if (ctrl_en) cfg_q.quarantine_hold <= pwdata[0];
      if (max_pkt_len_en) cfg_q.max_pkt_len <= pwdata[LEN_W-1:0];
      if (stall_limit_en) cfg_q.stall_limit <= pwdata[LIMIT_W-1:0];
      if (replay_timeout_en) cfg_q.replay_timeout <= pwdata[LIMIT_W-1:0];
      if (scrub_interval_en) cfg_q.scrub_interval <= pwdata[LIMIT_W-1:0];
      if (nak_limit_en) cfg_q.nak_limit <= pwdata[NAK_LIMIT_W-1:0];
    end
  end

  assign cfg = cfg_q;

  // event counters, slot 0 is the first field of tm_events_t
  assign event_bits = events;

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic counter_clear;
    logic counter_en;
    logic [COUNTER_W-1:0] counter_d;

    assign counter_clear = write_en && counter_hit_q[i];
    assign counter_en = counter_clear || event_bits[NUM_COUNTERS-1-i];
    assign counter_d = counter_clear ? '0 : counter_q[i] + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[i] <= '0;
      end else if (counter_en) begin
        counter_q[i] <= counter_d;
      end
    end
  end

  // interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ECC_CORRECTED] = events.ecc_corrected;
    irq_set[IRQ_ECC_UNCORRECTABLE] = events.ecc_uncorrectable;
    irq_set[IRQ_INGRESS] = events.parity_error || events.overlength ||
        events.missing_tail || events.discard_headless || events.discard_xoff ||
        events.discard_nospace;
    irq_set[IRQ_STALL] = events.stall_timeout;
    irq_set[IRQ_LINK] = events.nak || events.ack_damaged || events.replay_timeout;
    irq_set[IRQ_FATAL] = (guard_csr_fatal_accounting && !fatal_prev_q) ||
        (egr_csr_fatal_link && !fatal_link_prev_q);
    irq_set[IRQ_FLOWTAB] = events.flowtab_parity;
    irq_set[IRQ_ERRLOG_OVERFLOW] = guard_csr_log_overflow && !overflow_prev_q;
  end

  // a source that fires during the clearing write wins over the clear
  assign irq_clear = (write_en && sel_q == SEL_IRQ_STATUS) ? pwdata[NUM_IRQ-1:0] : '0;
  assign irq_status_en = (|irq_set) || (|irq_clear);
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  assign irq_enable_en = write_en && sel_q == SEL_IRQ_ENABLE;
  assign irq_enable_d = pwdata[NUM_IRQ-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      fatal_prev_q <= 1'b0;
      fatal_link_prev_q <= 1'b0;
      overflow_prev_q <= 1'b0;
    end else begin
      if (irq_status_en) irq_status_q <= irq_status_d;
      if (irq_enable_en) irq_enable_q <= irq_enable_d;
      // built from the next status and enable so that irq always matches the two registers
      irq_q <= |((irq_status_en ? irq_status_d : irq_status_q) &
                 (irq_enable_en ? irq_enable_d : irq_enable_q));
      fatal_prev_q <= guard_csr_fatal_accounting;
      fatal_link_prev_q <= egr_csr_fatal_link;
      overflow_prev_q <= guard_csr_log_overflow;
    end
  end

  assign irq = irq_q;

  // read mux
  always_comb begin
    read_value = '0;
    unique case (sel_q)
      SEL_ID:             read_value = ID_VALUE;
      SEL_CTRL:           read_value[0] = cfg_q.quarantine_hold;
      SEL_STATUS: begin
        read_value[STATUS_FATAL_BIT] = guard_csr_fatal_accounting;
        read_value[STATUS_FATAL_LINK_BIT] = egr_csr_fatal_link;
        read_value[STATUS_LOG_COUNT_LSB+:LOG_COUNT_W] = guard_csr_log_count;
        read_value[STATUS_LOG_OVERFLOW_BIT] = guard_csr_log_overflow;
      end
      SEL_IRQ_STATUS:     read_value[NUM_IRQ-1:0] = irq_status_q;
      SEL_IRQ_ENABLE:     read_value[NUM_IRQ-1:0] = irq_enable_q;
      SEL_MAX_PKT_LEN:    read_value[LEN_W-1:0] = cfg_q.max_pkt_len;
      SEL_STALL_LIMIT:    read_value[LIMIT_W-1:0] = cfg_q.stall_limit;
      SEL_REPLAY_TIMEOUT: read_value[LIMIT_W-1:0] = cfg_q.replay_timeout;
      SEL_SCRUB_INTERVAL: read_value[LIMIT_W-1:0] = cfg_q.scrub_interval;
      SEL_NAK_LIMIT:      read_value[NAK_LIMIT_W-1:0] = cfg_q.nak_limit;
      SEL_ERRLOG_ENTRY: begin
        if (guard_csr_log_valid) begin
          read_value[ENTRY_TYPE_LSB+:4] = guard_csr_log_entry.err_type;
          read_value[ENTRY_FLOW_LSB+:FLOW_W] = guard_csr_log_entry.flow;
          read_value[ENTRY_INFO_LSB+:16] = guard_csr_log_entry.info;
        end
      end
      SEL_QUARANTINE_FLOW: begin
        if (sched_csr_held_valid) begin
          read_value[HELD_VALID_BIT] = 1'b1;
          read_value[FLOW_W-1:0] = sched_csr_held_flow;
        end
      end
      SEL_COUNTER: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (counter_hit_q[i]) read_value = counter_q[i];
        end
      end
      SEL_QUANTUM:        read_value[QUANTUM_W-1:0] = sched_csr_quantum_read_value;
      SEL_CAP:            read_value[COUNT_W-1:0] = ing_csr_cap_read_value;
      default:            read_value = '0;
    endcase
  end

  // quanta and caps live in the scheduler and the ingress, read straight from the address bus
  assign csr_sched_quantum_read_flow = paddr[2+:FLOW_W];
  // the cap read shares the ingress port that re-checks xoff, so it is indexed from a register to
  // keep the address port off the xoff path
  assign csr_ing_cap_read_flow = access_flow_q;

  // response, one wait state
  assign prdata_d = (access_wait && !pwrite) ? read_value : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access_wait;
      pslverr_q <= access_wait && (pwrite ? write_error_q : read_error);
      prdata_q  <= prdata_d;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // requests to the guard, the scheduler and the ingress, applied at the edge that completes the
  // transfer
  logic   cap_write_en;
  logic   cap_write_valid_q;
  flow_t  cap_write_flow_q;
  count_t cap_write_value_q;

  assign quantum_write_en = write_en && sel_q == SEL_QUANTUM;
  assign cap_write_en = write_en && sel_q == SEL_CAP;
  assign release_en = write_en && sel_q == SEL_QUARANTINE_RELEASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pop_q <= 1'b0;
      log_clear_overflow_q <= 1'b0;
      quantum_write_valid_q <= 1'b0;
      quantum_write_flow_q <= '0;
      quantum_write_value_q <= '0;
      release_valid_q <= 1'b0;
      release_flow_q <= '0;
      cap_write_valid_q <= 1'b0;
      cap_write_flow_q <= '0;
      cap_write_value_q <= '0;
    end else begin
      log_pop_q <= write_en && sel_q == SEL_ERRLOG_POP && guard_csr_log_valid;
      log_clear_overflow_q <= write_en && sel_q == SEL_ERRLOG_CTRL && pwdata[0];
      quantum_write_valid_q <= quantum_write_en;
      if (quantum_write_en) begin
        quantum_write_flow_q  <= paddr[2+:FLOW_W];
        quantum_write_value_q <= pwdata[QUANTUM_W-1:0];
      end
      release_valid_q <= release_en;
      if (release_en) begin
        release_flow_q <= pwdata[FLOW_W-1:0];
      end
      cap_write_valid_q <= cap_write_en;
      if (cap_write_en) begin
        cap_write_flow_q  <= paddr[2+:FLOW_W];
        cap_write_value_q <= pwdata[COUNT_W-1:0];
      end
    end
  end

  assign csr_guard_log_pop = log_pop_q;
  assign csr_guard_log_clear_overflow = log_clear_overflow_q;
  assign csr_sched_quantum_write_valid = quantum_write_valid_q;
  assign csr_sched_quantum_write_flow = quantum_write_flow_q;
  assign csr_sched_quantum_write_value = quantum_write_value_q;
  assign csr_ing_cap_write_valid = cap_write_valid_q;
  assign csr_ing_cap_write_flow = cap_write_flow_q;
  assign csr_ing_cap_write_value = cap_write_value_q;
  assign csr_sched_release_valid = release_valid_q;
  assign csr_sched_release_flow = release_flow_q;

endmodule
