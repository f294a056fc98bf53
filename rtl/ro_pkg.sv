package ro_pkg;

  // sizes
`ifdef RO_PROOF_SIZE
  localparam int NUM_FLOWS = 4;
  localparam int BANK_DEPTH = 4;
  localparam int NUM_LISTS = 4;
  localparam int MAX_PKT_LEN = 4;
  localparam int QUANTUM_W = 3;
  localparam int RC_W = 5;
  localparam int LINK_CREDITS = 4;
  localparam int REPLAY_DEPTH = 4;
  localparam int SEQ_W = 4;
`else
  localparam int NUM_FLOWS = 512;
  localparam int BANK_DEPTH = 256;
  localparam int NUM_LISTS = 8;
  localparam int MAX_PKT_LEN = 128;
  localparam int QUANTUM_W = 12;
  localparam int RC_W = 16;
  localparam int LINK_CREDITS = 64;
  localparam int REPLAY_DEPTH = 64;
  localparam int SEQ_W = 8;
`endif

  localparam int NUM_BANKS = 4;
  localparam int BUF_FLITS = NUM_BANKS * BANK_DEPTH;
  localparam int DATA_W = 256;
  localparam int WORD_W = 64;
  localparam int NUM_WORDS = DATA_W / WORD_W;
  localparam int ECC_W = 8;
  localparam int CRC_W = 32;
  localparam int ACK_CHECK_W = 8;
  localparam int XOFF_LAG = 2;
  localparam int CREDIT_RETURN_W = 2;
  localparam int ERRLOG_DEPTH = 16;
  localparam int COUNTER_W = 32;
  localparam int LIMIT_W = 16;

  // derived widths
  localparam int FLOW_W = $clog2(NUM_FLOWS);
  localparam int ADDR_W = $clog2(BUF_FLITS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int LEN_W = $clog2(MAX_PKT_LEN + 1);
  localparam int CREDIT_W = QUANTUM_W + 1;
  localparam int COUNT_W = $clog2(BUF_FLITS + 1);
  localparam int LINK_CREDIT_W = $clog2(LINK_CREDITS + 1);
  localparam int WINDOW_W = $clog2(REPLAY_DEPTH + 1);

  // quantum range, inequality (7) with q lists and packets up to L flits
  localparam int QUANTUM_MIN = (MAX_PKT_LEN + NUM_LISTS - 2) / (NUM_LISTS - 1);
  localparam int QUANTUM_MAX = (1 << QUANTUM_W) - 1;
  localparam int QUANTUM_RESET = MAX_PKT_LEN;

  // register reset values
  localparam int FLOW_CAP_RESET = BUF_FLITS;
  localparam int STALL_LIMIT_RESET = 4096;
  localparam int REPLAY_TIMEOUT_RESET = 96;
  localparam int SCRUB_INTERVAL_RESET = 64;
  localparam int NAK_LIMIT_RESET = 8;

  typedef logic [FLOW_W-1:0] flow_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [RC_W-1:0] round_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    FLOW_IDLE = 2'd0,
    FLOW_QUEUED = 2'd1,
    FLOW_IN_SERVICE = 2'd2,
    FLOW_QUARANTINED = 2'd3
  } flow_state_e;

  // crossbar flit, parity bit k is even parity over data[64k+63:64k]
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [NUM_WORDS-1:0] parity;
    logic head;
    logic tail;
    flow_t flow;
  } xbar_flit_t;

  // link flit
  typedef struct packed {
    logic [DATA_W-1:0] data;
    flow_t flow;
    logic head;
    logic tail;
    logic stomp;
    seq_t seq;
    logic [CRC_W-1:0] crc;
  } link_flit_t;

  // acknowledge from the link partner
  typedef struct packed {
    logic nak;
    seq_t seq;
    logic [ACK_CHECK_W-1:0] check;
  } link_ack_t;

  // ingress to buffer write
  typedef struct packed {
    logic [DATA_W-1:0] data;
    flow_t flow;
    logic head;
    logic tail;
    logic poison;
    logic stomp;
  } buf_write_t;

  // buffer to egress
  typedef struct packed {
    logic [DATA_W-1:0] data;
    flow_t flow;
    logic head;
    logic tail;
    logic stomp;
  } buf_flit_t;

  // ingress to scheduler, one per head flit stored
  typedef struct packed {
    flow_t flow;
    addr_t head_addr;
    logic single;
  } arrival_t;

  // scheduler to buffer, packet queue append
  typedef struct packed {
    flow_t flow;
    addr_t head_addr;
    logic single;
  } pq_append_t;

  // buffer read engine, packet granted by a pop
  typedef struct packed {
    flow_t flow;
    addr_t head_addr;
    logic single;
  } grant_t;

  // packet-queue lookups for the lists: third flow of the first occupied list, released flow and
  // flow in service
  localparam int PQ_LOOKUPS = 3;
  localparam int LOOKUP_AHEAD = 0;
  localparam int LOOKUP_RELEASE = 1;
  localparam int LOOKUP_SERVICE = 2;

  // packet queue of one flow before this cycle's append and pop, the head forwarded from the
  // append when the queue is empty
  typedef struct packed {
    addr_t head_addr;
    logic single;
    logic empty;
    logic one;
  } queue_head_t;

  // C and phi of a flow, carried beside it in the lists and into the charge. A set held flag
  // means that C is the flow table's held charge write, taken in the next cycle.
  typedef struct packed {
    credit_t  credit;
    logic     credit_held;
    logic     credit_bad;
    quantum_t phi;
    logic     phi_bad;
  } flow_words_t;

  // buffer to scheduler, ingress and guard, issued in the cycle the packet's end is decided
  typedef struct packed {
    flow_t flow;
    len_t len;
    logic stomp;
    logic ecc_error;
    logic added;
  } pkt_end_t;

  // ingress to ingress-side bookkeeping, issued with the tail write
  typedef struct packed {
    flow_t flow;
    len_t len;
  } pkt_in_t;

  // flits a flow holds in the buffer and its cap, kept side by side at intake
  typedef struct packed {
    count_t cap;
    count_t count;
  } flow_hold_t;

  // scheduler table entry
  typedef struct packed {
    credit_t credit;
    quantum_t quantum;
    round_t ec;
  } flow_entry_t;

  // configuration from the registers
  typedef struct packed {
    len_t max_pkt_len;
    logic [LIMIT_W-1:0] stall_limit;
    logic [LIMIT_W-1:0] replay_timeout;
    logic [LIMIT_W-1:0] scrub_interval;
    logic [7:0] nak_limit;
    logic quarantine_hold;
  } csr_cfg_t;

  // counted events, each unit drives its own fields and zeros elsewhere
  typedef struct packed {
    logic flit_in;
    logic pkt_in;
    logic flit_sent;
    logic pkt_sent;
    logic stomp_sent;
    logic discard_xoff;
    logic discard_headless;
    logic discard_quarantine;
    logic discard_nospace;
    logic parity_error;
    logic overlength;
    logic missing_tail;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic flowtab_parity;
    logic stall_timeout;
    logic replay;
    logic nak;
    logic ack_damaged;
    logic replay_timeout;
  } tm_events_t;

  localparam int NUM_COUNTERS = $bits(tm_events_t);

  // error log
  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_PARITY = 4'd1,
    ERR_OVERLENGTH = 4'd2,
    ERR_MISSING_TAIL = 4'd3,
    ERR_HEADLESS = 4'd4,
    ERR_ECC_CORRECTED = 4'd5,
    ERR_ECC_UNCORRECTABLE = 4'd6,
    ERR_FLOWTAB_PARITY = 4'd8,
    ERR_STALL = 4'd9,
    ERR_ACK_DAMAGED = 4'd10,
    ERR_NAK = 4'd11,
    ERR_REPLAY_TIMEOUT = 4'd12,
    ERR_NAK_LIMIT = 4'd13,
    ERR_ACCOUNTING = 4'd14,
    ERR_XOFF_DISCARD = 4'd15
  } err_type_e;

  typedef struct packed {
    err_type_e err_type;
    flow_t flow;
    logic [15:0] info;
  } err_report_t;

  // Report registers of the intake and the buffer, in the guard's rank order. Parity ranks first
  // because its report is raised at the buffer write, for an older flit than the transfer reports
  // of the same cycle.
  localparam int NUM_ING_REPORTS = 5;
  localparam int ING_REPORT_PARITY = 0;
  localparam int ING_REPORT_MISSING_TAIL = 1;
  localparam int ING_REPORT_OVERLENGTH = 2;
  localparam int ING_REPORT_XOFF = 3;
  localparam int ING_REPORT_HEADLESS = 4;
  localparam int NUM_FBUF_REPORTS = 2;
  localparam int FBUF_REPORT_UNCORRECTABLE = 0;
  localparam int FBUF_REPORT_CORRECTED = 1;

  // interrupt status bits
  localparam int IRQ_ECC_CORRECTED = 0;
  localparam int IRQ_ECC_UNCORRECTABLE = 1;
  localparam int IRQ_INGRESS = 2;
  localparam int IRQ_STALL = 3;
  localparam int IRQ_LINK = 4;
  localparam int IRQ_FATAL = 5;
  localparam int IRQ_FLOWTAB = 6;
  localparam int IRQ_ERRLOG_OVERFLOW = 7;
  localparam int NUM_IRQ = 8;

endpackage
