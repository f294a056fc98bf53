/* verilator lint_off DECLFILENAME */
// the package holds the model's classes together with it
/* verilator lint_off UNUSEDSIGNAL */
// every check takes the whole port sample and reads only its own fields
package ro_ref_pkg;
  import ro_pkg::*;
  import ro_sample_pkg::*;

  localparam int TAIL_READ_LEAD = 3;
  localparam int ARRIVAL_LEAD = 2;
  localparam int SELECT_TO_LINK = 4;
  localparam int CUT_THROUGH_MIN = 5;
  localparam int IDLE_LATENCY = 6;
  localparam int CREDIT_LOOP = 5;
  localparam int READY_READ_LAG = 2;
  localparam int READY_JUDGE_LAG = 5;
  localparam int RESET_HOLD = 2;
  localparam int QUIET_CYCLES = 8;
  localparam int EVENT_WINDOW = 8;
  localparam int MAX_BRANCHES = 64;
  localparam int MAX_PRINTED_ERRORS = 200;
  localparam int REPLAY_START_LIMIT = 6;
  localparam int ACK_TAKE_LAG = 2;
  localparam int TIMER_SLACK = 4;
  localparam int RESTART_REACH = 4;
  localparam int REPLAY_GAP = 16;
  localparam int HELD_WRITE_SLACK = 2;
  localparam int TAIL_CASES = 3;
  localparam int TAIL_CASE_BEFORE = 0;
  localparam int TAIL_CASE_SAME = 1;
  localparam int TAIL_CASE_AFTER = 2;
  // a replayed flit may be read just before the acknowledge of its copy is taken
  localparam int COPY_RELEASE_LAG = 10;
  // the timer restarts no earlier than this many cycles before the last replayed flit leaves
  localparam int REPLAY_READ_LEAD = 4;
  // a flit transferred this close to the read that ends its packet may or may not be stored
  localparam int ABORT_DOUBT = 3;
  localparam int STALL_SLACK = 8;
  // one rest drains at a time and one more waits, each up to MAX_PKT_LEN - 1 flits
  localparam int DRAIN_LATEST = 2 * MAX_PKT_LEN + 4;
  localparam int CRC_MSG_W = DATA_W + FLOW_W + 3 + SEQ_W;
  localparam int ACK_MSG_W = 1 + SEQ_W;
  localparam logic [31:0] ID_VALUE = 32'h524F_0100;
  localparam int NEVER = -(1 << 30);

  // counter indices
  localparam int CNT_FLIT_IN = 0;
  localparam int CNT_PKT_IN = 1;
  localparam int CNT_FLIT_SENT = 2;
  localparam int CNT_PKT_SENT = 3;
  localparam int CNT_STOMP_SENT = 4;
  localparam int CNT_DISCARD_XOFF = 5;
  localparam int CNT_DISCARD_HEADLESS = 6;
  localparam int CNT_DISCARD_NOSPACE = 8;
  localparam int CNT_PARITY_ERROR = 9;
  localparam int CNT_OVERLENGTH = 10;
  localparam int CNT_MISSING_TAIL = 11;
  localparam int CNT_ECC_CORRECTED = 12;
  localparam int CNT_ECC_UNCORRECTABLE = 13;
  localparam int CNT_FLOWTAB_PARITY = 14;
  localparam int CNT_STALL_TIMEOUT = 15;
  localparam int CNT_REPLAY = 16;
  localparam int CNT_NAK = 17;
  localparam int CNT_ACK_DAMAGED = 18;
  localparam int CNT_REPLAY_TIMEOUT = 19;

  function automatic string counter_name(int index);
    string names[NUM_COUNTERS] = '{
        "flit_in",
        "pkt_in",
        "flit_sent",
        "pkt_sent",
        "stomp_sent",
        "discard_xoff",
        "discard_headless",
        "discard_quarantine",
        "discard_nospace",
        "parity_error",
        "overlength",
        "missing_tail",
        "ecc_corrected",
        "ecc_uncorrectable",
        "flowtab_parity",
        "stall_timeout",
        "replay",
        "nak",
        "ack_damaged",
        "replay_timeout"
    };
    return names[index];
  endfunction

  // register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_MAX_PKT_LEN = 16'h0024;
  localparam logic [15:0] REG_STALL_LIMIT = 16'h0028;
  localparam logic [15:0] REG_REPLAY_TIMEOUT = 16'h002C;
  localparam logic [15:0] REG_SCRUB_INTERVAL = 16'h0030;
  localparam logic [15:0] REG_NAK_LIMIT = 16'h0034;
  localparam logic [15:0] REG_ERRLOG_ENTRY = 16'h0040;
  localparam logic [15:0] REG_ERRLOG_POP = 16'h0044;
  localparam logic [15:0] REG_ERRLOG_CTRL = 16'h0048;
  localparam logic [15:0] REG_QUARANTINE_FLOW = 16'h0050;
  localparam logic [15:0] REG_QUARANTINE_RELEASE = 16'h0054;
  localparam int COUNTER_BASE = 'h0100;
  localparam int QUANTUM_BASE = 'h1000;
  localparam int CAP_BASE = 'h2000;
  // a cap written with pready in cycle w is used from w + 2
  localparam int CAP_LAG = 2;
  localparam logic [3:0] FULL_STROBE = 4'b1111;

  // irq bits that follow from port events alone
  localparam logic [NUM_IRQ-1:0] IRQ_PREDICTED = NUM_IRQ'(
      (1 << IRQ_ECC_UNCORRECTABLE) | (1 << IRQ_INGRESS) | (1 << IRQ_STALL) | (1 << IRQ_LINK) |
      (1 << IRQ_FATAL));

  // how the scheduler takes the end of a packet
  typedef enum int {
    END_CHARGE,
    END_FRESH,
    END_FRESH_LATE,
    END_FRESH_NOW_OR_NEXT
  } end_kind_e;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit head;
    bit tail;
    bit stomp;
    bit added;
    bit parity_error;
    bit cut;
    bit ends;
    int xfer_cycle;
  } ref_flit_t;

  typedef struct {
    int early;
    int late;
    int flits;
  } free_event_t;

  typedef struct {
    int cycle;
    int flow;
  } release_t;

  typedef struct {
    int cycle;
    logic [31:0] value;
  } held_read_t;

  typedef struct {
    int cycle;
    int value;
  } quantum_write_t;

  typedef struct {
    int cycle;
    int flow;
    int stored;
    int unstored;
  } count_event_t;

  typedef struct {
    int cycle;
    logic [NUM_FLOWS-1:0] xoff;
  } xoff_record_t;

  typedef struct {
    int cycle;
    int credits;
    int acks;
  } return_record_t;

  function automatic logic [CRC_W-1:0] link_crc(link_flit_t flit);
    logic [CRC_MSG_W-1:0] message;
    logic [CRC_W-1:0] crc;
    logic feedback;
    message = {flit.data, flit.flow, flit.head, flit.tail, flit.stomp, flit.seq};
    crc = '1;
    for (int b = CRC_MSG_W - 1; b >= 0; b--) begin
      feedback = crc[31] ^ message[b];
      crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h1EDC_6F41 : 32'h0);
    end
    return crc;
  endfunction

  function automatic logic [ACK_CHECK_W-1:0] ack_check(logic nak, seq_t seq);
    logic [ACK_MSG_W-1:0] message;
    logic [ACK_CHECK_W-1:0] crc;
    logic feedback;
    message = {nak, seq};
    crc = '0;
    for (int b = ACK_MSG_W - 1; b >= 0; b--) begin
      feedback = crc[7] ^ message[b];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  class ro_ref_packet;
    int id;
    int flow;
    int head_cycle;
    int earliest_arrival;
    int arrival_cycle;
    bit placed;
    bit admitted;
    int link_head_cycle;
    bit complete;
    bit started;
    bit timed;
    bit uncertain;
    int sent;
    int link_end;
    bit added_end;
    int last_link_cycle;
    int tail_case;
    int window;
    bit window_tested;
    int phi_repair;
    // the packet that this head ended while its own room check was pending
    ro_ref_packet closes;
    bit low_after_head;
    bit space_discarded;
    ref_flit_t flits[$];

    function new(int packet_id, int packet_flow, int transfer_cycle, int lead);
      id = packet_id;
      flow = packet_flow;
      head_cycle = transfer_cycle;
      earliest_arrival = transfer_cycle + lead;
      arrival_cycle = earliest_arrival;
      this.placed = 0;
      this.admitted = 0;
      this.link_head_cycle = -1;
      this.complete = 0;
      this.started = 0;
      this.timed = 0;
      this.uncertain = 0;
      this.sent = 0;
      this.link_end = -1;
      this.added_end = 0;
      this.last_link_cycle = NEVER;
      this.tail_case = -1;
      this.window = 0;
      this.window_tested = 0;
      this.phi_repair = 0;
      this.closes = null;
      this.low_after_head = 0;
      this.space_discarded = 0;
    endfunction

    function int latest_arrival();
      return arrival_cycle + window;
    endfunction

    function string placement();
      string text = $sformatf("head at %0d, arrival at %0d", head_cycle, arrival_cycle);
      if (window != 0) text = {text, $sformatf(" to %0d", latest_arrival())};
      return tail_case < 0 ? text : {text, $sformatf(", tail case %0d", tail_case)};
    endfunction

    // flits expected on the link, up to a poisoned flit
    function int link_flits();
      return link_end >= 0 ? link_end + 1 : flits.size();
    endfunction

    function string describe();
      return $sformatf(
          "packet %0d (flow %0d, head at %0d, %0d flits%s)",
          id,
          flow,
          head_cycle,
          flits.size(),
          complete ? "" : ", open"
      );
    endfunction
  endclass

  // what the port knew of its intake in one cycle, judged once the reads and room checks are known
  class ro_ref_ready_record;
    int cycle;
    bit ready;
    int stored;
    bit open;
    int low_run;
    bit after_transfer;
    bit repair;
    ro_ref_packet repaired;
    ro_ref_packet pending[$];
    int pending_flits[$];
  endclass

  // One EBRR state. Several are kept side by side while an order-free quantum write, a
  // double-bit end or an arrival in a window after a tail leaves more than one outcome open, and
  // the link stream decides between them.
  class ro_ref_sched;
    int round;
    int credit[NUM_FLOWS];
    int phi[NUM_FLOWS];
    int eligible[NUM_FLOWS];
    bit stale[NUM_FLOWS];
    flow_state_e state[NUM_FLOWS];
    ro_ref_packet backlog[NUM_FLOWS][$];
    int lists[NUM_LISTS][$];
    ro_ref_packet active;
    ro_ref_packet selected[$];
    int select_cycle[$];
    bit hold_round;
    string origin;

    // quarantine
    int held_since[int];
    int release_due[int];
    int last_release;
    ro_ref_packet late_end[int];
    bit skip_end;
    bit activated;
    bit requeued;
    int requeued_flow;
    int releases;
    int release_requeue_meets;
    int release_arrival_meets;
    int release_postponed;

    // arrivals that a window after a tail still holds back, oldest first
    ro_ref_packet due[$];
    ro_ref_packet arriving;

    // arrival cycle in the window, and the decisive arrivals, by packet
    int late[int];
    bit decisive[int];
    int last_requeue[NUM_LISTS];

    function new();
      hold_round = 1;
      origin = "base";
      clear();
    endfunction

    function void clear();
      round = 0;
      for (int f = 0; f < NUM_FLOWS; f++) begin
        credit[f] = 0;
        phi[f] = QUANTUM_RESET;
        eligible[f] = 0;
        stale[f] = 1;
        state[f] = FLOW_IDLE;
        backlog[f].delete();
      end
      for (int k = 0; k < NUM_LISTS; k++) lists[k].delete();
      active = null;
      selected.delete();
      select_cycle.delete();
      held_since.delete();
      release_due.delete();
      late_end.delete();
      skip_end = 0;
      last_release = NEVER;
      activated = 0;
      requeued = 0;
      requeued_flow = 0;
      releases = 0;
      release_requeue_meets = 0;
      release_arrival_meets = 0;
      release_postponed = 0;
      due.delete();
      arriving = null;
      late.delete();
      decisive.delete();
      foreach (last_requeue[k]) last_requeue[k] = NEVER;
    endfunction

    function ro_ref_sched copy();
      ro_ref_sched other = new();
      other.round = round;
      other.credit = credit;
      other.phi = phi;
      other.eligible = eligible;
      other.stale = stale;
      other.state = state;
      for (int f = 0; f < NUM_FLOWS; f++) other.backlog[f] = backlog[f];
      for (int k = 0; k < NUM_LISTS; k++) other.lists[k] = lists[k];
      other.active = active;
      other.selected = selected;
      other.select_cycle = select_cycle;
      other.hold_round = hold_round;
      other.origin = origin;
      other.held_since = held_since;
      other.release_due = release_due;
      other.last_release = last_release;
      other.late_end = late_end;
      other.due = due;
      other.late = late;
      other.decisive = decisive;
      other.last_requeue = last_requeue;
      other.releases = releases;
      other.release_requeue_meets = release_requeue_meets;
      other.release_arrival_meets = release_arrival_meets;
      other.release_postponed = release_postponed;
      return other;
    endfunction

    function bit same_as(ro_ref_sched other);
      if (round != other.round || active != other.active) return 0;
      if (selected.size() != other.selected.size() || due.size() != other.due.size()) return 0;
      foreach (selected[k]) if (selected[k] != other.selected[k]) return 0;
      foreach (due[k]) if (due[k] != other.due[k]) return 0;
      if (late_end.num() != 0 || other.late_end.num() != 0) return 0;
      if (held_since != other.held_since || release_due != other.release_due) return 0;
      for (int k = 0; k < NUM_LISTS; k++) begin
        if (lists[k].size() != other.lists[k].size()) return 0;
        for (int n = 0; n < lists[k].size(); n++) if (lists[k][n] != other.lists[k][n]) return 0;
      end
      for (int f = 0; f < NUM_FLOWS; f++) begin
        if (state[f] != other.state[f] || stale[f] != other.stale[f]) return 0;
        if (backlog[f].size() != other.backlog[f].size()) return 0;
        if (state[f] == FLOW_IDLE && backlog[f].size() == 0 && stale[f]) continue;
        if (credit[f] != other.credit[f] || phi[f] != other.phi[f]) return 0;
        if (eligible[f] != other.eligible[f]) return 0;
      end
      return 1;
    endfunction

    function int list_of(int flow);
      return int'(eligible[flow] % NUM_LISTS);
    endfunction

    function bit is_fresh(int flow);
      return stale[flow] || (round > eligible[flow]);
    endfunction

    // step 1
    function void arrive(ro_ref_packet packet, int quantum);
      int f = packet.flow;
      backlog[f].push_back(packet);
      if (state[f] != FLOW_IDLE) return;
      activated = 1;
      phi[f] = quantum;
      if (is_fresh(f)) begin
        credit[f]   = quantum;
        eligible[f] = round;
      end else if (credit[f] > quantum) begin
        credit[f] = quantum;
      end
      stale[f] = 0;
      lists[list_of(f)].push_back(f);
      state[f] = FLOW_QUEUED;
    endfunction

    // step 2
    function void charge(int flits);
      int f = active.flow;
      int rounds;
      credit[f] -= flits;
      if (credit[f] <= 0) begin
        rounds = 1 + (-credit[f]) / phi[f];
        eligible[f] = round + rounds;
        credit[f] += rounds * phi[f];
      end else begin
        eligible[f] = round;
      end
      stale[f] = 0;
      if (backlog[f].size() != 0) begin
        lists[list_of(f)].push_back(f);
        state[f] = FLOW_QUEUED;
        requeued = 1;
        requeued_flow = f;
      end else begin
        state[f] = FLOW_IDLE;
      end
      active = null;
    endfunction

    // end after a double-bit error: a fresh quantum instead of the charge, or the hold
    function void refresh(bit hold, int cycle);
      int f = active.flow;
      credit[f] = phi[f];
      eligible[f] = round;
      stale[f] = 0;
      if (hold) begin
        state[f] = FLOW_QUARANTINED;
        held_since[f] = cycle;
      end else if (backlog[f].size() != 0) begin
        lists[list_of(f)].push_back(f);
        state[f] = FLOW_QUEUED;
        requeued = 1;
        requeued_flow = f;
      end else begin
        state[f] = FLOW_IDLE;
      end
      active = null;
    endfunction

    function void request_release(int flow, int cycle);
      if (state[flow] == FLOW_QUARANTINED && !release_due.exists(flow))
        release_due[flow] = cycle + 2;
    endfunction

    // One release every two cycles, lowest flow first, while a list port is free. It runs after
    // the charge, so a flow that the charge put into the same list is still last there and the
    // released flow goes in ahead of it.
    function void apply_release(int cycle);
      int f;
      int list;
      if (release_due.num() == 0 || cycle < last_release + 2) return;
      void'(release_due.first(f));
      if (release_due[f] > cycle) return;
      if (activated && requeued) begin
        release_postponed++;
        return;
      end
      release_due.delete(f);
      held_since.delete(f);
      last_release = cycle;
      if (state[f] != FLOW_QUARANTINED) return;
      if (backlog[f].size() != 0) begin
        credit[f] = phi[f];
        eligible[f] = round;
        stale[f] = 0;
        list = list_of(f);
        releases++;
        if (activated && list_of(arriving.flow) == list) release_arrival_meets++;
        if (requeued && list_of(requeued_flow) == list) begin
          lists[list].insert(lists[list].size() - 1, f);
          release_requeue_meets++;
        end else begin
          lists[list].push_back(f);
        end
        state[f] = FLOW_QUEUED;
      end else begin
        state[f] = FLOW_IDLE;
        stale[f] = 1;
        credit[f] = 0;
        eligible[f] = 0;
      end
    endfunction

    // QUARANTINE_FLOW as read in the given cycle
    function logic [31:0] held_value(int cycle, int released[int]);
      foreach (held_since[f]) begin
        if (held_since[f] + 2 > cycle) continue;
        if (released.exists(f) && released[f] < cycle && released[f] >= held_since[f]) continue;
        return {1'b1, 31'(f)};
      end
      return '0;
    endfunction

    // step 3
    function void new_round();
      if (lists[round%NUM_LISTS].size() != 0) return;
      if (hold_round && active != null) return;
      for (int d = 1; d < NUM_LISTS; d++) begin
        if (lists[(round+d)%NUM_LISTS].size() != 0) begin
          round += d;
          return;
        end
      end
    endfunction

    // step 4
    function ro_ref_packet select(int cycle);
      int f;
      int current = int'(round % NUM_LISTS);
      if (active != null || lists[current].size() == 0) return null;
      f = lists[current].pop_front();
      active = backlog[f].pop_front();
      state[f] = FLOW_IN_SERVICE;
      selected.push_back(active);
      select_cycle.push_back(cycle);
      return active;
    endfunction

    // resynchronization after a mismatch
    function void unselect(ro_ref_packet packet);
      int f = packet.flow;
      foreach (selected[k]) begin
        if (selected[k] == packet) begin
          selected.delete(k);
          select_cycle.delete(k);
          break;
        end
      end
      backlog[f].push_front(packet);
      state[f] = FLOW_QUEUED;
      lists[list_of(f)].push_front(f);
      if (active == packet) active = null;
    endfunction

    function void force_select(ro_ref_packet packet);
      int f = packet.flow;
      for (int k = 0; k < backlog[f].size(); k++) begin
        if (backlog[f][k] == packet) begin
          backlog[f].delete(k);
          break;
        end
      end
      if (state[f] == FLOW_QUEUED) begin
        for (int k = 0; k < lists[list_of(f)].size(); k++) begin
          if (lists[list_of(f)][k] == f) begin
            lists[list_of(f)].delete(k);
            break;
          end
        end
      end
      state[f] = FLOW_IN_SERVICE;
      active   = packet;
    endfunction

    function int queued_flows();
      int total = 0;
      for (int k = 0; k < NUM_LISTS; k++) total += lists[k].size();
      return total;
    endfunction

    function string show_lists();
      string text = "";
      for (int d = 0; d < NUM_LISTS; d++) begin
        int k = int'((round + d) % NUM_LISTS);
        text = {text, $sformatf(" L%0d[", k)};
        for (int n = 0; n < lists[k].size(); n++) begin
          if (n == 6) begin
            text = {text, $sformatf(" +%0d", lists[k].size() - 6)};
            break;
          end
          text = {text, $sformatf("%s%0d", n == 0 ? "" : " ", lists[k][n])};
        end
        text = {text, "]"};
      end
      return text;
    endfunction

    function string show_flow(int flow);
      return $sformatf(
          "flow %0d %s C=%0d phi=%0d EC=%0d stale=%0d backlog=%0d",
          flow,
          state[flow].name(),
          credit[flow],
          phi[flow],
          eligible[flow],
          stale[flow],
          backlog[flow].size()
      );
    endfunction
  endclass

  class ro_ref_model;
    int verbose;
    int now;
    int errors;
    int warnings;

    // reset
    bit in_reset;
    int reset_hold;
    int resets;
    int reset_cycle;
    int repair_cycle;
    ro_ref_packet repair_closed;
    ro_ref_ready_record ready_records[$];
    int ready_low_run;
    bit low_after_transfer;
    int last_transfer;

    // crossbar
    bit previous_valid;
    bit previous_transfer;
    int present_cycle;
    bit present_xoff;
    xoff_record_t xoff_history[$];
    ro_ref_packet open_packet;
    bit discard_rest;
    bit headless_run;
    int packet_flits;
    int next_id;

    // packets
    ro_ref_packet waiting[NUM_FLOWS][$];
    ro_ref_packet arrivals[int];
    ro_ref_packet placing[$];
    int held_writes;
    int delayed_heads;
    bit delayed_flows[int];
    int last_tail;
    ro_ref_packet last_tail_packet;
    int tail_case_heads[TAIL_CASES];
    int tail_case_decisive[TAIL_CASES];
    int tail_transfer;
    ro_ref_packet recent_heads[$];
    ro_ref_packet window_heads[$];
    bit window_after_head;
    ro_ref_packet window_packets[int];
    int window_total;
    int window_widest;
    int late_counts[int];
    int branch_peak;
    ro_ref_packet pending_nospace[$];
    int nospace_used[$];
    int stored_total;
    int link_total;
    int link_history[int];
    int unsent_by_cycle[int];
    int outstanding_packets;
    int accepted_packets;
    int sent_packets;
    int lost_packets;
    int discarded_packets;
    int uncertain_admissions;
    int room_checks;
    int room_discards;
    int room_decisive;
    int dropped_repairs;
    int ready_lows;
    int ready_lows_held;
    int space_discard_flows[$];
    int space_discard_heads[$];
    bit space_discard_doubts[$];

    // early ends
    bit fault_injection;
    bit replay_faults;
    ro_ref_packet damaged_packet;
    int damaged_index;
    string damaged_text;
    ro_ref_packet last_damaged;
    int last_damaged_index;
    free_event_t free_events[$];
    int freed_settled;
    int xoff_doubt[int];
    int last_ready_low;
    int starve_run;
    int starve_reported;
    int poison_ends;
    int ecc_ends;
    int stall_ends;

    // scheduler
    ro_ref_sched branches[$];
    int sched_next;
    ro_ref_packet charges[int];
    int charge_flits[int];
    end_kind_e charge_kind[int];
    bit hold_round;
    int branch_splits;

    // link, flits counted by index of their first transmission since reset
    ro_ref_packet link_packet;
    int seq_offset;
    int credits;
    int sent_total;
    int acked_total;
    return_record_t returns[$];
    link_flit_t copies[int];
    int acked_history[int];
    int last_index;
    bit last_replayed;
    int last_link_cycle;
    int credit_run;

    // go-back-N replay
    bit nak_waiting;
    int nak_target;
    int nak_cycle;
    int nak_deadline;
    int nak_lapse_until;
    int restart_target;
    int restart_until;
    int unsure_target;
    int unsure_cycle;
    int unsure_until;
    int last_accept_cycle;
    int last_all_acked_cycle;
    int last_replay_flit;
    int last_replay_activity;
    int timer_before_accept;
    int timer_reported;
    int gap_reported;
    int repeat_from;
    int repeat_run;
    bit link_broken;
    int broken_cycle;
    bit link_maybe_broken;
    int maybe_broken_until;
    logic [15:0] timeout_previous;
    int timeout_write_cycle;
    int replayed_total;
    int damaged_copies;
    int nak_replays;
    int timer_replays;

    // registers
    bit ctrl_hold;
    logic [NUM_IRQ-1:0] irq_enable;
    int max_pkt_len;
    logic [15:0] stall_limit;
    logic [15:0] replay_timeout;
    logic [15:0] scrub_interval;
    logic [7:0] nak_limit;
    int quantum_reg[NUM_FLOWS];
    int quantum_base[NUM_FLOWS];
    quantum_write_t quantum_writes[NUM_FLOWS][$];
    int cap_reg[NUM_FLOWS];
    int cap_base[NUM_FLOWS];
    quantum_write_t cap_writes[NUM_FLOWS][$];
    bit cap_flows[int];
    bit credit_faults[int];
    bit phi_faults[int];
    int buffer_faults;
    // fresh ends requeued alone ahead of another occupied list, by its distance from RC
    int far_ends[NUM_LISTS];
    string far_end_text;
    int irq_write_cycle;
    quantum_write_t hold_writes[$];
    release_t release_writes[$];
    int released_at[int];
    held_read_t held_reads[$];
    int held_checks;

    // counters and interrupt status
    int counter_low[NUM_COUNTERS];
    int counter_high[NUM_COUNTERS];
    int counter_clear[NUM_COUNTERS];
    int counter_recent[NUM_COUNTERS][$];
    bit irq_low[NUM_IRQ];
    bit irq_high[NUM_IRQ];
    int irq_clear[NUM_IRQ];
    int irq_recent[NUM_IRQ][$];
    int last_activity;
    int counter_compares;
    int counter_skips;

    // xoff bookkeeping
    int flow_stored[NUM_FLOWS];
    int flow_unstored[NUM_FLOWS];
    int flow_busy[int];
    count_event_t count_events[$];

    // measurements
    int latency_worst;
    int latency_samples;
    int util_cycles;
    int util_busy;
    bit util_counted;
    bit grfb_restricted;
    bit grfb_allowed[int];
    int grfb_list[$];
    bit grfb_tracked[int];
    int traffic_phi[int];
    int flow_sent[int];
    int flow_backlog[int];
    real grfb_low[int];
    real grfb_best[int];

    function new();
      verbose = 0;
      now = 0;
      foreach (far_ends[d]) far_ends[d] = 0;
      far_end_text = "";
      repair_cycle = -10;
      ready_low_run = 0;
      low_after_transfer = 0;
      last_transfer = NEVER;
      errors = 0;
      warnings = 0;
      resets = 0;
      hold_round = 1;
      previous_valid = 0;
      previous_transfer = 0;
      present_cycle = NEVER;
      present_xoff = 0;
      next_id = 0;
      accepted_packets = 0;
      sent_packets = 0;
      lost_packets = 0;
      discarded_packets = 0;
      uncertain_admissions = 0;
      room_checks = 0;
      room_discards = 0;
      room_decisive = 0;
      dropped_repairs = 0;
      ready_lows = 0;
      ready_lows_held = 0;
      repair_closed = null;
      held_writes = 0;
      delayed_heads = 0;
      last_tail = NEVER;
      last_tail_packet = null;
      foreach (tail_case_heads[k]) begin
        tail_case_heads[k] = 0;
        tail_case_decisive[k] = 0;
      end
      tail_transfer = NEVER;
      window_total = 0;
      window_widest = 0;
      branch_peak = 1;
      branch_splits = 0;
      latency_worst = -1;
      latency_samples = 0;
      util_cycles = 0;
      util_busy = 0;
      grfb_restricted = 0;
      replayed_total = 0;
      damaged_copies = 0;
      nak_replays = 0;
      timer_replays = 0;
      counter_compares = 0;
      counter_skips = 0;
      fault_injection = 0;
      replay_faults = 0;
      poison_ends = 0;
      ecc_ends = 0;
      stall_ends = 0;
      held_checks = 0;
      reset_cycle = NEVER;
      in_reset = 0;
      reset_hold = 0;
      clear_state();
    endfunction

    function void set_verbose(int level);
      verbose = level;
    endfunction

    // The default holds RC while a packet is in service, as Figure 3 of the paper does.
    // Clearing it applies the new-round step in every cycle.
    function void set_round_hold(bit hold);
      hold_round = hold;
      foreach (branches[b]) branches[b].hold_round = hold;
    endfunction

    // Faults in the replay copies that the model cannot see turn copies into stomped tails.
    function void set_replay_faults(bit enable);
      replay_faults = enable;
      note(1, $sformatf("replay copy faults %s", enable ? "on" : "off"));
    endfunction

    // Buffer faults that the model cannot see may end packets early. With this mode an end
    // that no intake rule explains is taken as a double-bit end if it follows that rule.
    function void set_fault_injection(bit enable);
      fault_injection = enable;
      note(1, $sformatf("fault injection %s", enable ? "on" : "off"));
    endfunction

    function int unsigned error_count();
      return errors;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ro_ref_model ERROR cycle %0d: %s", now, text);
      if (errors == MAX_PRINTED_ERRORS) $display("ro_ref_model: further errors are counted only");
    endfunction

    function void note(int level, string text);
      if (verbose >= level) $display("ro_ref_model cycle %0d: %s", now, text);
    endfunction

    function void clear_state();
      ro_ref_sched first;
      open_packet  = null;
      discard_rest = 0;
      headless_run = 0;
      packet_flits = 0;
      for (int f = 0; f < NUM_FLOWS; f++) begin
        waiting[f].delete();
        flow_stored[f]   = 0;
        flow_unstored[f] = 0;
        quantum_reg[f]   = QUANTUM_RESET;
        quantum_base[f]  = QUANTUM_RESET;
        quantum_writes[f].delete();
        cap_reg[f] = BUF_FLITS;
        cap_base[f] = BUF_FLITS;
        cap_writes[f].delete();
      end
      cap_flows.delete();
      arrivals.delete();
      placing.delete();
      recent_heads.delete();
      window_heads.delete();
      window_after_head = 0;
      window_packets.delete();
      pending_nospace.delete();
      nospace_used.delete();
      stored_total = 0;
      link_total   = 0;
      link_history.delete();
      unsent_by_cycle.delete();
      outstanding_packets = 0;
      branches.delete();
      first = new();
      first.hold_round = hold_round;
      branches.push_back(first);
      sched_next = now + 1;
      charges.delete();
      charge_flits.delete();
      charge_kind.delete();
      damaged_packet = null;
      last_damaged   = null;
      free_events.delete();
      freed_settled = 0;
      ready_records.delete();
      space_discard_flows.delete();
      space_discard_heads.delete();
      space_discard_doubts.delete();
      xoff_doubt.delete();
      last_ready_low = NEVER;
      starve_run = 0;
      starve_reported = NEVER;
      hold_writes.delete();
      release_writes.delete();
      released_at.delete();
      held_reads.delete();
      link_packet = null;
      seq_offset = 0;
      credits = LINK_CREDITS;
      sent_total = 0;
      acked_total = 0;
      returns.delete();
      copies.delete();
      acked_history.delete();
      last_index = -1;
      last_replayed = 0;
      last_link_cycle = now;
      credit_run = 0;
      nak_waiting = 0;
      nak_target = 0;
      nak_cycle = NEVER;
      nak_deadline = NEVER;
      nak_lapse_until = NEVER;
      restart_target = -1;
      restart_until = NEVER;
      unsure_target = -1;
      unsure_cycle = NEVER;
      unsure_until = NEVER;
      last_accept_cycle = now;
      last_all_acked_cycle = now;
      last_replay_flit = NEVER;
      last_replay_activity = NEVER;
      timer_before_accept = NEVER;
      timer_reported = NEVER;
      gap_reported = NEVER;
      repeat_from = -1;
      repeat_run = 0;
      link_broken = 0;
      broken_cycle = NEVER;
      link_maybe_broken = 0;
      maybe_broken_until = NEVER;
      timeout_write_cycle = NEVER;
      ctrl_hold = 0;
      irq_enable = '0;
      max_pkt_len = MAX_PKT_LEN;
      stall_limit = 16'(STALL_LIMIT_RESET);
      replay_timeout = 16'(REPLAY_TIMEOUT_RESET);
      timeout_previous = replay_timeout;
      scrub_interval = 16'(SCRUB_INTERVAL_RESET);
      nak_limit = 8'(NAK_LIMIT_RESET);
      irq_write_cycle = NEVER;
      buffer_faults = 0;
      phi_faults.delete();
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_low[i]   = 0;
        counter_high[i]  = 0;
        counter_clear[i] = NEVER;
        counter_recent[i].delete();
      end
      for (int i = 0; i < NUM_IRQ; i++) begin
        irq_low[i]   = 0;
        irq_high[i]  = 0;
        irq_clear[i] = NEVER;
        irq_recent[i].delete();
      end
      last_activity = now;
      flow_busy.delete();
      count_events.delete();
      foreach (flow_backlog[f]) flow_backlog[f] = 0;
    endfunction

    // per-cycle entry
    function void sample (longint unsigned cycle, tm_sample_t s);
      now = int'(cycle);
      track_presentation(s);

      if (!s.rst_n) begin
        if (!in_reset) begin
          resets++;
          note(1, "reset");
          drop_for_reset();
        end
        in_reset = 1;
        reset_hold = RESET_HOLD;
        reset_cycle = now;
        check_quiet_outputs(s, "in reset");
        return;
      end
      in_reset = 0;
      if (reset_hold > 0) begin
        reset_hold--;
        check_quiet_outputs(s, "after reset");
        sched_next = now + 1;
        return;
      end

      util_counted = utilization_cycle();
      if (s.xbar_valid && !s.xbar_ready) last_ready_low = now;
      check_ready(s);
      place_arrivals(s);
      if (s.apb_done) observe_apb(s);
      if (s.xbar_valid && s.xbar_ready) take_flit(s.xbar_flit);
      check_link(s);
      link_history[now] = link_total;
      observe_returns(s);
      follow_replay();
      follow_stall();
      decide_nospace();
      judge_ready();
      start_backlog();
      while (sched_next <= now - TAIL_READ_LEAD) begin
        schedule(sched_next);
        sched_next++;
      end
      check_xoff(now - TAIL_READ_LEAD);
      if (util_counted) begin
        util_cycles++;
        if (s.link_valid) util_busy++;
      end
      if (s.xbar_valid && s.xbar_ready || s.link_valid) last_activity = now;
      check_irq(s);
      prune();
    endfunction

    function void drop_for_reset();
      int lost = 0;
      for (int f = 0; f < NUM_FLOWS; f++) lost += waiting[f].size();
      lost += pending_nospace.size();
      lost_packets += lost;
      if (lost != 0) note(1, $sformatf("reset drops %0d accepted packets", lost));
      clear_state();
    endfunction

    function void check_quiet_outputs(tm_sample_t s, string when);
      if (s.xbar_ready) fail($sformatf("xbar_ready high %s", when));
      if (s.link_valid) fail($sformatf("link_valid high %s", when));
      if (s.xbar_xoff != '0) fail($sformatf("xbar_xoff not zero %s", when));
      if (s.irq) fail($sformatf("irq high %s", when));
      if (s.apb_done) fail($sformatf("APB access completed %s", when));
    endfunction

    // crossbar
    function void track_presentation(tm_sample_t s);
      xoff_record_t record;
      record.cycle = now;
      record.xoff  = s.xbar_xoff;
      xoff_history.push_back(record);
      while (xoff_history.size() > 8) void'(xoff_history.pop_front());
      if (s.xbar_valid && (!previous_valid || previous_transfer)) begin
        present_cycle = now;
        present_xoff  = s.xbar_flit.head && xoff_held(int'(s.xbar_flit.flow), now);
      end
      previous_valid = s.xbar_valid;
      previous_transfer = s.xbar_valid && s.xbar_ready;
    endfunction

    function bit xoff_held(int flow, int cycle);
      int seen = 0;
      foreach (xoff_history[k]) begin
        if (xoff_history[k].cycle >= cycle - XOFF_LAG && xoff_history[k].cycle <= cycle) begin
          if (!xoff_history[k].xoff[flow]) return 0;
          seen++;
        end
      end
      return seen == XOFF_LAG + 1;
    endfunction

    function bit parity_bad(xbar_flit_t flit);
      for (int w = 0; w < NUM_WORDS; w++) begin
        if ((^flit.data[w*WORD_W+:WORD_W]) ^ flit.parity[w]) return 1;
      end
      return 0;
    endfunction

    function void take_flit(xbar_flit_t flit);
      int flow = int'(flit.flow);
      ref_flit_t stored;
      bit added_tail = 0;
      bit added_stomp = 0;
      ro_ref_packet closed = null;

      stored.data = flit.data;
      stored.head = flit.head;
      stored.tail = flit.tail;
      stored.stomp = 0;
      stored.added = 0;
      stored.parity_error = 0;
      stored.cut = 0;
      stored.ends = 0;
      stored.xfer_cycle = now;
      last_transfer = now;
      if (flit.tail) tail_transfer = now;

      if (flit.head) begin
        headless_run = 0;

        // missing tail
        if (open_packet != null) begin
          ref_flit_t closing;
          closing.data = '0;
          closing.head = 0;
          closing.tail = 1;
          closing.stomp = 1;
          closing.added = 1;
          closing.parity_error = 0;
          closing.cut = 0;
          closing.ends = 0;
          closing.xfer_cycle = now;
          note(1, $sformatf("missing tail closes %s", open_packet.describe()));
          count_event(CNT_MISSING_TAIL, now);
          closed = open_packet;
          store_flit(open_packet, closing);
          added_tail    = 1;
          added_stomp   = 1;
          repair_cycle  = now;
          repair_closed = closed;
        end else if (discard_rest) begin
          note(1, "head ends the discard of the previous packet, missing tail may be counted");
          counter_high[CNT_MISSING_TAIL]++;
          added_tail = 1;
        end
        discard_rest = 0;
        packet_flits = 1;

        // xoff discard
        if (present_xoff && present_cycle != NEVER) begin
          note(1, $sformatf(
               "head of flow %0d discarded by xoff (presented at %0d)", flow, present_cycle));
          count_event(CNT_DISCARD_XOFF, now);
          discarded_packets++;
          discard_rest = !flit.tail;
          return;
        end

        open_packet = new(next_id++, flow, now, ARRIVAL_LEAD + added_stomp);
        if (closed != null && closed.uncertain) open_packet.closes = closed;
        placing.push_back(open_packet);
        recent_heads.push_back(open_packet);
        if (added_tail) begin
          open_packet.uncertain = 1;
          pending_nospace.push_back(open_packet);
          nospace_used.push_back(stored_total);
        end else begin
          accept(open_packet);
        end
      end else if (discard_rest) begin
        packet_flits++;
        if (flit.tail) discard_rest = 0;
        return;
      end else if (open_packet == null) begin
        count_event(CNT_DISCARD_HEADLESS, now);
        if (!headless_run) note(1, "head-less flits discarded");
        headless_run = 1;
        return;
      end else begin
        packet_flits++;
      end

      // parity and over-length
      if (parity_bad(flit)) begin
        stored.stomp = 1;
        stored.parity_error = 1;
        stored.ends = open_packet.link_end < 0;
        note(1, $sformatf("parity error on flit %0d of %s", packet_flits, open_packet.describe()));
      end
      if (!flit.tail && packet_flits >= max_pkt_len) begin
        stored.tail  = 1;
        stored.stomp = 1;
        stored.cut   = 1;
        note(1, $sformatf("over-length cut at flit %0d of %s", packet_flits, open_packet.describe()
             ));
        discard_rest = 1;
      end
      if (flit.tail) begin
        last_tail = now;
        last_tail_packet = open_packet;
      end
      store_flit(open_packet, stored);
    endfunction

    function bit flow_held(int flow);
      foreach (branches[b]) if (branches[b].held_since.exists(flow)) return 1;
      return 0;
    endfunction

    function void accept(ro_ref_packet packet);
      accepted_packets++;
      outstanding_packets++;
      waiting[packet.flow].push_back(packet);
      packet.admitted = 1;
      if (packet.placed) arrivals[packet.arrival_cycle] = packet;
      // a held flow stays out of scheduling, so its packets have no idle-port latency
      if (outstanding_packets == 1 && credit_view(
              packet.head_cycle
          ) > 0 && window_view(
              packet.head_cycle
          ) > 0 && !flow_held(packet.flow))
        packet.timed = 1;
      if (!traffic_phi.exists(packet.flow)) begin
        traffic_phi[packet.flow] = quantum_reg[packet.flow];
        flow_sent[packet.flow] = 0;
        flow_backlog[packet.flow] = 0;
        if (!grfb_restricted || grfb_allowed.exists(packet.flow)) grfb_add(packet.flow);
      end
      note(2, $sformatf("accepted %s", packet.describe()));
    endfunction

    function void store_flit(ro_ref_packet packet, ref_flit_t flit);
      packet.flits.push_back(flit);
      if (flit.ends) begin
        packet.link_end = packet.flits.size() - 1;
        poison_ends++;
      end
      if (flit.tail) begin
        packet.complete = 1;
        if (packet == open_packet) open_packet = null;
      end
      if (!packet.uncertain) book_flit(packet, flit);
    endfunction

    function void book_flit(ro_ref_packet packet, ref_flit_t flit);
      stored_total++;
      count_event(CNT_FLIT_IN, flit.xfer_cycle);
      if (flit.parity_error) count_event(CNT_PARITY_ERROR, flit.xfer_cycle);
      if (flit.cut) count_event(CNT_OVERLENGTH, flit.xfer_cycle);
      if (unsent_by_cycle.exists(flit.xfer_cycle)) unsent_by_cycle[flit.xfer_cycle]++;
      else unsent_by_cycle[flit.xfer_cycle] = 1;
      if (flit.tail) begin
        count_event(CNT_PKT_IN, flit.xfer_cycle);
        count_store(packet.flow, packet.flits.size(), flit.xfer_cycle);
      end
    endfunction

    // A head reaches the scheduler 2 cycles after its transfer, or 3 when it ends an open packet
    // with an added stomp flit, and one cycle later for every cycle with a held write before
    // that. xbar_ready low while a packet is open shows a held write, except in the cycle after
    // a missing tail, where the added flit is written. A run of lows after a tail leaves a window
    // of later cycles, which the scheduler splits on.
    function void place_arrivals(tm_sample_t s);
      bit repairing = stomp_write_cycle(now);
      bit held = !s.xbar_ready && open_packet != null && !repairing;
      bit low_after_tail = !s.xbar_ready && open_packet == null && last_tail == now - 1 &&
          !repairing;
      bit tail_now = s.xbar_valid && s.xbar_ready && s.xbar_flit.tail && !s.xbar_flit.head;
      ro_ref_packet kept[$];
      if (held) held_writes++;
      if (repairing && !s.xbar_ready && open_packet != null && open_packet.closes != null)
        open_packet.low_after_head = 1;

      // heads that may not be at the scheduler when a tail was transferred last cycle
      while (recent_heads.size() != 0 && recent_heads[0].placed &&
             recent_heads[0].latest_arrival() < now - 1)
      void'(recent_heads.pop_front());
      if (tail_transfer == now - 1) begin
        window_heads.delete();
        window_after_head = 0;
        foreach (recent_heads[k])
        if (!recent_heads[k].placed || recent_heads[k].latest_arrival() >= now)
          window_heads.push_back(recent_heads[k]);
      end

      // Each low in the run after that tail may hide a held write of those heads, so each can
      // arrive one cycle later per low, up to BANK_DEPTH in all. The run takes the lows with no
      // packet open and, after the head of a packet of two or more flits, the lows while that
      // packet is open, because xbar_ready shows a held write only once a second write is owed.
      if (window_heads.size() != 0) begin
        bit low = !s.xbar_ready && !repairing;
        bit next_head = s.xbar_valid && s.xbar_ready && s.xbar_flit.head && !s.xbar_flit.tail;
        if (!window_after_head && open_packet == null && next_head) begin
          window_after_head = 1;
        end else if (low && (open_packet != null) == window_after_head) begin
          foreach (window_heads[k]) begin
            ro_ref_packet packet = window_heads[k];
            if (packet.window < BANK_DEPTH) packet.window++;
            if (packet.window == 1) window_total++;
            if (packet.window > window_widest) window_widest = packet.window;
            window_packets[packet.id] = packet;
          end
        end else begin
          window_heads.delete();
        end
      end

      // a packet of one or two flits has not yet arrived when its tail was transferred last cycle
      if (low_after_tail && last_tail_packet != null && last_tail_packet.arrival_cycle >= now)
        mark_tail_case(last_tail_packet, TAIL_CASE_SAME);

      // the tail's own write held in the cycle after its transfer, behind a head sent right after
      if (held && last_tail == now - 2 && last_tail_packet != null) begin
        foreach (placing[k]) begin
          if (placing[k].head_cycle != now - 1) continue;
          mark_tail_case(last_tail_packet, TAIL_CASE_AFTER);
          mark_tail_case(placing[k], TAIL_CASE_AFTER);
        end
      end

      foreach (placing[k]) begin
        ro_ref_packet packet = placing[k];
        if (held) begin
          packet.arrival_cycle++;
          kept.push_back(packet);
          continue;
        end
        if (now < packet.arrival_cycle - 1) begin
          kept.push_back(packet);
          continue;
        end
        packet.placed = 1;
        if (packet.arrival_cycle > packet.earliest_arrival && tail_now && packet == open_packet)
          mark_tail_case(packet, TAIL_CASE_BEFORE);
        if (packet.arrival_cycle > packet.earliest_arrival) begin
          delayed_heads++;
          delayed_flows[packet.flow] = 1;
          note(1, $sformatf(
               "%s reaches the scheduler at %0d behind held writes", packet.describe(),
               packet.arrival_cycle));
        end
        if (packet.admitted) arrivals[packet.arrival_cycle] = packet;
      end
      placing = kept;
    endfunction

    function void mark_tail_case(ro_ref_packet packet, int kind);
      if (packet.tail_case >= 0) return;
      packet.tail_case = kind;
      tail_case_heads[kind]++;
      note(1, $sformatf("%s placed next to a tail with xbar_ready low (case %0d)",
                        packet.describe(), kind));
    endfunction

    // The cycle after a missing tail writes the added stomp flit, unless the packet that the
    // head ended was itself discarded for space. That is known only from the room check, so
    // until then the cycle is taken as a stomp write and the head is corrected later.
    function bit stomp_write_cycle(int cycle);
      return cycle == repair_cycle + 1 && (repair_closed == null || !repair_closed.space_discarded);
    endfunction

    // intake state of this cycle, judged by judge_ready once the reads up to it are on the link
    function void check_ready(tm_sample_t s);
      ro_ref_ready_record record;
      ready_low_run = s.xbar_ready ? 0 : ready_low_run + 1;
      if (ready_low_run == 1) low_after_transfer = last_transfer == now - 1;
      if (now < reset_cycle + RESET_HOLD + 4) return;
      record = new();
      record.cycle = now;
      record.ready = s.xbar_ready;
      record.stored = stored_total;
      record.open = open_packet != null || discard_rest;
      record.low_run = ready_low_run;
      record.after_transfer = low_after_transfer;
      record.repair = now == repair_cycle + 1;
      record.repaired = repair_closed;
      foreach (pending_nospace[k]) begin
        record.pending.push_back(pending_nospace[k]);
        record.pending_flits.push_back(pending_nospace[k].flits.size());
      end
      ready_records.push_back(record);
    endfunction

    // xbar_ready in cycle c counts the entries read up to c-2 and every flit transferred up to
    // c-1. Two owed writes keep it low: the stomp flit in the cycle after a missing tail, or a
    // held write of at most BANK_DEPTH cycles while the read bank holds every free entry.
    function void judge_ready();
      while (ready_records.size() != 0 && ready_records[0].cycle <= now - READY_JUDGE_LAG) begin
        ro_ref_ready_record record = ready_records.pop_front();
        int c = record.cycle;
        int used = record.stored - reads_until(c - READY_READ_LAG);
        int free;
        bit held_fits;
        foreach (record.pending[k]) if (record.pending[k].admitted) used += record.pending_flits[k];
        free = BUF_FLITS - used;
        if (record.ready) continue;
        ready_lows++;
        if (record.repair && (record.repaired == null || !record.repaired.space_discarded)) continue;
        held_fits = free <= BANK_DEPTH + HELD_WRITE_SLACK &&
            record.low_run <= BANK_DEPTH + HELD_WRITE_SLACK;
        if (free >= MAX_PKT_LEN || record.open) ready_lows_held++;

        // an open packet owes fewer than two writes unless one is held
        if (record.open && !held_fits)
          fail($sformatf(
               "xbar_ready low in cycle %0d for %0d cycles while a packet is open, %0d entries free",
               c,
               record.low_run,
               free
               ));
        else if (!record.open && free >= MAX_PKT_LEN && !(record.after_transfer && held_fits))
          fail($sformatf("xbar_ready low in cycle %0d with %0d free entries", c, free));
      end
    endfunction

    // A head that follows a missing tail, or the dropped rest of a packet, needs room for a
    // whole packet. The check counts the entries read up to the cycle before the head. A
    // drained rest may be freed at any cycle of its range, so a head that its earliest free
    // would admit and its latest would not is flagged and either count of discard_nospace is
    // accepted. The packet itself follows the latest free.
    function void decide_nospace();
      while (pending_nospace.size() != 0 && pending_nospace[0].head_cycle <= now - 4) begin
        ro_ref_packet packet = pending_nospace.pop_front();
        int used = nospace_used.pop_front();
        int t = packet.head_cycle;
        int free = BUF_FLITS - int'(used - reads_until(t - 1));
        int free_high = BUF_FLITS - int'(used - reads_until(t - 1, 1));
        bit doubtful = free < MAX_PKT_LEN && free_high >= MAX_PKT_LEN;

        // a check that the reads of one cycle either way would decide differently
        room_checks++;
        if ((BUF_FLITS - int'(used - reads_until(t - 2)) < MAX_PKT_LEN) != (free < MAX_PKT_LEN) ||
            (BUF_FLITS - int'(used - reads_until(t)) < MAX_PKT_LEN) != (free < MAX_PKT_LEN))
          room_decisive++;

        if (doubtful) begin
          uncertain_admissions++;
          warnings++;
          note(1, $sformatf(
               "head of flow %0d at %0d finds %0d to %0d free entries",
               packet.flow,
               t,
               free,
               free_high
               ));
          counter_high[CNT_DISCARD_NOSPACE]++;
        end

        if (free < MAX_PKT_LEN) begin
          note(1, $sformatf(
               "head of flow %0d at %0d discarded for space (%0d free)", packet.flow, t, free));
          if (!doubtful) count_event(CNT_DISCARD_NOSPACE, t);
          else irq_event(IRQ_INGRESS, t);
          discarded_packets++;
          room_discards++;
          packet.space_discarded = 1;
          space_discard_flows.push_back(packet.flow);
          space_discard_heads.push_back(t);
          space_discard_doubts.push_back(doubtful);
          foreach (pending_nospace[k])
          if (pending_nospace[k].closes == packet) drop_repair(pending_nospace[k]);
          if (open_packet == packet) begin
            open_packet  = null;
            discard_rest = 1;
          end
          continue;
        end

        // the heads still waiting came after this packet's flits, so those take room from them
        packet.uncertain = 0;
        foreach (packet.flits[k]) book_flit(packet, packet.flits[k]);
        foreach (nospace_used[k]) nospace_used[k] += packet.flits.size();
        accept(packet);
        if (!flow_backlog.exists(packet.flow)) flow_backlog[packet.flow] = 0;
        flow_backlog[packet.flow]++;
        if (flow_backlog[packet.flow] == 1) grfb_start(packet.flow);
      end
    endfunction

    // The packet that this head ended was discarded for space, so no stomp flit was written.
    // The head reaches the scheduler 2 cycles after its transfer, and a low xbar_ready in the
    // cycle after it was a held write.
    function void drop_repair(ro_ref_packet packet);
      int at;
      dropped_repairs++;
      note(1, $sformatf("%s ended a packet discarded for space, no stomp flit", packet.describe()));
      packet.earliest_arrival--;
      if (now > packet.head_cycle && !packet.low_after_head) packet.arrival_cycle--;
      if (packet.placed || packet.arrival_cycle > now + 1) return;
      at = -1;
      foreach (placing[k]) if (placing[k] == packet) at = k;
      if (at >= 0) placing.delete(at);
      packet.placed = 1;
    endfunction

    // entries freed up to a cycle: link reads, and drained rests taken at their latest or
    // earliest free
    function int reads_until(int cycle, bit early = 0);
      int link_cycle = cycle + TAIL_READ_LEAD;
      int oldest;
      int reads;
      if (link_cycle >= now) reads = link_total;
      else if (link_history.exists(link_cycle)) reads = link_history[link_cycle];
      else if (link_history.num() == 0) reads = link_total;
      else begin
        void'(link_history.first(oldest));
        reads = link_history[oldest];
      end
      reads += freed_settled;
      foreach (free_events[k])
      if ((early ? free_events[k].early : free_events[k].late) <= cycle)
        reads += free_events[k].flits;
      return reads;
    endfunction

    // link
    function void check_link(tm_sample_t s);
      link_flit_t flit = s.link_flit;
      bit replayed;
      int index;

      if (!s.link_valid) begin
        if (flit != '0) fail($sformatf("link fields not zero while link_valid is low: %h", flit));
        return;
      end

      // every flit, new or replayed, takes a credit and counts
      if (credits <= 0) fail("flit sent with no link credit");
      credits--;
      count_event(CNT_FLIT_SENT, now);
      if (flit.tail) count_event(CNT_PKT_SENT, now);
      if (flit.tail && flit.stomp) count_event(CNT_STOMP_SENT, now);
      if (link_broken && now > broken_cycle + REPLAY_START_LIMIT)
        fail($sformatf(
             "seq %0d on the link after the NAK limit ended the link at %0d", flit.seq, broken_cycle
             ));
      if (link_maybe_broken && now > maybe_broken_until) begin
        link_maybe_broken = 0;
        note(1, "the link is still up, the replay timer did not reach the NAK limit");
      end

      index = link_index(flit.seq, replayed);
      check_order(index, flit.seq);
      if (replayed) check_copy(flit, index);
      last_index = index;
      last_replayed = replayed;
      last_link_cycle = now;
      if (!replayed) check_new_flit(flit);
    endfunction

    // A new flit carries the next sequence number. Any other number must be one of the last
    // REPLAY_DEPTH new flits, which 2^SEQ_W >= 2 x REPLAY_DEPTH keeps unambiguous.
    function int link_index(seq_t seq, output bit replayed);
      int behind = int'(seq_t'(seq_of(sent_total) - seq));
      replayed = 0;
      if (behind == 0) return sent_total;
      if (behind <= REPLAY_DEPTH && copies.exists(sent_total - behind)) begin
        replayed = 1;
        return sent_total - behind;
      end
      fail($sformatf(
           "seq %0d is neither the next new flit (%0d) nor one of the last %0d",
           seq,
           seq_of(
               sent_total
           ),
           REPLAY_DEPTH
           ));
      seq_offset = int'(seq_t'(seq - seq_t'(sent_total)));
      return sent_total;
    endfunction

    function seq_t seq_of(int index);
      return seq_t'(index + seq_offset);
    endfunction

    // the next flit, a replay start up to REPLAY_DEPTH back, or a step over acknowledged flits
    function void check_order(int index, seq_t seq);
      if (last_index < 0 || index == last_index + 1) return;
      if (index <= last_index && last_index - index <= REPLAY_DEPTH) return;
      if (index > last_index + 1 && acked_total >= index) return;
      fail($sformatf(
           "seq %0d follows seq %0d, %0d acknowledged so far", seq, seq_of(last_index), acked_total
           ));
    endfunction

    function void check_copy(link_flit_t flit, int index);
      link_flit_t first = copies[index];
      bit start = index <= last_index;
      bit explained = 0;
      int from;

      // content
      replayed_total++;
      if (flit != first) begin
        // an uncorrectable copy leaves as a stomped tail of zero data, its flow and head as read
        if (replay_faults && flit.data == '0 && flit.tail && flit.stomp && flit.seq == first.seq &&
            flit.crc == link_crc(flit)) begin
          damaged_copies++;
          count_event(CNT_ECC_UNCORRECTABLE, now);
          note(1, $sformatf(
               "copy of seq %0d sent as a stomped tail%s",
               flit.seq,
               flit.flow != first.flow || flit.head != first.head ? ", its flow or head damaged" : ""
               ));
        end else begin
          fail($sformatf(
               "copy of seq %0d differs from its first transmission: %h, expected %h",
               flit.seq,
               flit,
               first
               ));
        end
      end
      if (index < acked_at(now - COPY_RELEASE_LAG))
        fail($sformatf(
             "copy of seq %0d resent, acknowledged before cycle %0d",
             flit.seq,
             now - COPY_RELEASE_LAG
             ));

      // the NAK that this flit answers, or the one whose restart it is
      from = nak_target > acked_total ? nak_target : acked_total;
      if (nak_waiting && index >= nak_target && index <= from) begin
        nak_waiting = 0;
        restart_target = nak_target;
        restart_until = now + RESTART_REACH;
        explained = 1;
        note(2, $sformatf("replay from seq %0d, NAK at %0d", flit.seq, nak_cycle));
      end else if (start && now <= restart_until && index == restart_target) begin
        restart_until = NEVER;
        explained = 1;
      end else if (start && now <= nak_lapse_until && index >= nak_target && index <= acked_total)
      begin
        nak_lapse_until = NEVER;
        explained = 1;
        note(1, $sformatf("replay from seq %0d cut short by an acknowledge", flit.seq));
      end

      // otherwise a NAK of n that the port took as a replay, or the timer
      if (start && !explained) begin
        if (now <= unsure_until && index == unsure_target) begin
          counter_high[CNT_REPLAY]--;
          count_event(CNT_REPLAY, unsure_cycle);
          nak_replays++;
          unsure_until = NEVER;
          if (repeat_step(index))
            fail($sformatf("replay from seq %0d beyond NAK_LIMIT %0d", flit.seq, nak_limit));
          note(1, $sformatf("replay from seq %0d after a NAK of the next new flit", flit.seq));
        end else if (timer_explains(index)) begin
          count_event(CNT_REPLAY, now - REPLAY_START_LIMIT);
          count_event(CNT_REPLAY_TIMEOUT, now - REPLAY_START_LIMIT);
          timer_replays++;
          if (repeat_step(index))
            fail($sformatf(
                 "timer replay from seq %0d is replay %0d in a row, NAK_LIMIT %0d",
                 flit.seq,
                 repeat_run,
                 nak_limit
                 ));
          note(1, $sformatf("timer replay from seq %0d", flit.seq));
        end else if (link_broken) begin
          fail($sformatf(
               "replay from seq %0d after the NAK limit ended the link at %0d",
               flit.seq,
               broken_cycle
               ));
        end else begin
          fail($sformatf(
               "replay from seq %0d without an accepted NAK or a timer expiry%s",
               flit.seq,
               timer_earliest() == -NEVER ? "" : $sformatf(
                   " (timer expires at %0d or later)", timer_earliest()
               )
               ));
        end
      end
      last_replay_flit = now;
      last_replay_activity = now;
    endfunction

    function int acked_at(int cycle);
      int oldest;
      if (acked_history.exists(cycle)) return acked_history[cycle];
      if (acked_history.num() == 0) return acked_total;
      void'(acked_history.first(oldest));
      if (cycle < oldest) return acked_history[oldest];
      return acked_total;
    endfunction

    function void check_new_flit(link_flit_t flit);
      ref_flit_t expected;
      int flow = int'(flit.flow);
      bit early;

      if (sent_total - acked_total >= REPLAY_DEPTH)
        fail($sformatf("flit sent with %0d flits unacknowledged", sent_total - acked_total));
      if (flit.crc != link_crc(flit))
        fail($sformatf("crc %h, expected %h (seq %0d)", flit.crc, link_crc(flit), flit.seq));
      copies[sent_total] = flit;
      if (copies.exists(sent_total - 2 * REPLAY_DEPTH))
        copies.delete(sent_total - 2 * REPLAY_DEPTH);
      sent_total++;
      link_total++;
      grfb_flit(flow);
      note(2, $sformatf(
           "link flow %0d head %0d tail %0d stomp %0d seq %0d",
           flow,
           flit.head,
           flit.tail,
           flit.stomp,
           flit.seq
           ));

      // packet framing
      if (flit.head) begin
        settle_damaged_flit(0);
        if (link_packet != null) begin
          fail($sformatf("head of flow %0d before the tail of %s", flow, link_packet.describe()));
          end_link_packet(link_packet, 0, END_CHARGE);
        end
        link_packet = match_head(flow);
        if (link_packet == null) return;
      end else if (link_packet == null) begin
        fail($sformatf("flit of flow %0d outside a packet", flow));
        return;
      end
      if (flow != link_packet.flow)
        fail($sformatf("flow %0d on flit %0d of %s", flow, link_packet.sent, link_packet.describe()
             ));

      // the watchdog's added flit
      if (link_packet.sent >= link_packet.link_flits() || !same_content(
              flit, link_packet.flits[link_packet.sent]
          )) begin
        if (stall_flit(link_packet, flit)) begin
          settle_damaged_flit(0);
          take_stall_end(link_packet);
          return;
        end
      end

      // flit content
      if (link_packet.sent >= link_packet.link_flits()) begin
        fail($sformatf(
             "flit %0d of %s sent before it arrived or beyond its end",
             link_packet.sent,
             link_packet.describe()
             ));
        link_packet.sent++;
        link_packet.last_link_cycle = now;
        if (flit.tail) end_link_packet(link_packet, 1, END_CHARGE);
        return;
      end
      expected = link_packet.flits[link_packet.sent];
      early = flit.tail && flit.stomp && !(link_tail(expected) && expected.stomp);
      settle_damaged_flit(early);
      if (early) begin
        take_double_bit_end(link_packet, flit, expected);
        return;
      end
      if (flit.head != expected.head || flit.tail != link_tail(
              expected
          ) || flit.stomp != expected.stomp) begin
        if (fault_injection && flit.stomp && !flit.tail && !expected.stomp) begin
          damaged_packet = link_packet;
          damaged_index = link_packet.sent;
          damaged_text =
              $sformatf("flit %0d of %s carries stomp", link_packet.sent, link_packet.describe());
        end else begin
          fail($sformatf(
               "flit %0d of %s: head/tail/stomp %0d%0d%0d, expected %0d%0d%0d",
               link_packet.sent,
               link_packet.describe(),
               flit.head,
               flit.tail,
               flit.stomp,
               expected.head,
               link_tail(
                   expected
               ),
               expected.stomp
               ));
        end
      end
      if (flit.data != expected.data) begin
        string text = $sformatf(
            "flit %0d of %s: data %h, expected %h",
            link_packet.sent,
            link_packet.describe(),
            flit.data,
            expected.data
        );
        // a double-bit flit may leave damaged when the packet ends with the flit behind it
        if (fault_injection && !link_tail(expected)) begin
          damaged_packet = link_packet;
          damaged_index  = link_packet.sent;
          damaged_text   = text;
        end else if (fault_injection && flit.stomp) begin
          note(1, $sformatf("damaged last flit accepted: %s", text));
        end else begin
          fail(text);
        end
      end
      if (!expected.added && now < expected.xfer_cycle + CUT_THROUGH_MIN)
        fail($sformatf(
             "flit %0d of %s left at %0d, transferred at %0d",
             link_packet.sent,
             link_packet.describe(),
             now,
             expected.xfer_cycle
             ));
      forget_unsent(expected.xfer_cycle);
      link_packet.sent++;
      link_packet.last_link_cycle = now;
      if (flit.tail) end_link_packet(link_packet, 1, END_CHARGE);
    endfunction

    function bit link_tail(ref_flit_t flit);
      return flit.tail || flit.ends;
    endfunction

    function bit same_content(link_flit_t flit, ref_flit_t expected);
      return flit.data == expected.data && flit.head == expected.head &&
          flit.tail == link_tail(expected) && flit.stomp == expected.stomp;
    endfunction

    function void forget_unsent(int cycle);
      if (!unsent_by_cycle.exists(cycle)) return;
      unsent_by_cycle[cycle]--;
      if (unsent_by_cycle[cycle] <= 0) unsent_by_cycle.delete(cycle);
    endfunction

    // A damaged flit is accepted only when its packet ends with the next flit.
    function void settle_damaged_flit(bit ends_here);
      last_damaged = null;
      if (damaged_packet == null) return;
      if (ends_here && damaged_packet == link_packet && damaged_index == link_packet.sent - 1) begin
        last_damaged = damaged_packet;
        last_damaged_index = damaged_index;
      end else begin
        fail(damaged_text);
      end
      damaged_packet = null;
    endfunction

    // A flit of zero data with tail and stomp in place of a flit that had not arrived.
    function bit stall_flit(ro_ref_packet packet, link_flit_t flit);
      bit missing;
      if (flit.head || !flit.tail || !flit.stomp || flit.data != '0) return 0;
      missing = packet.sent >= packet.flits.size() ||
          packet.flits[packet.sent].xfer_cycle > now - CUT_THROUGH_MIN - 1;
      if (!missing || packet.link_end >= 0 && packet.sent > packet.link_end) return 0;
      if (stall_limit == 0) begin
        fail($sformatf("stall stomp on %s with the watchdog off", packet.describe()));
      end else if (now - packet.last_link_cycle < int'(stall_limit)) begin
        fail($sformatf(
             "stall stomp on %s %0d cycles after its previous flit, STALL_LIMIT %0d",
             packet.describe(),
             now - packet.last_link_cycle,
             stall_limit
             ));
      end
      return 1;
    endfunction

    function void take_stall_end(ro_ref_packet packet);
      free_event_t unread;
      stall_ends++;
      note(1, $sformatf(
           "stall stomp ends %s after %0d flits, %0d cycles after its previous flit",
           packet.describe(),
           packet.sent,
           now - packet.last_link_cycle
           ));
      count_event(CNT_STALL_TIMEOUT, now - TAIL_READ_LEAD);
      // the added flit takes a read slot but frees no entry
      unread.early = now - TAIL_READ_LEAD;
      unread.late  = now - TAIL_READ_LEAD;
      unread.flits = -1;
      free_events.push_back(unread);
      packet.added_end = 1;
      packet.sent++;
      packet.last_link_cycle = now;
      end_link_packet(packet, 1, END_CHARGE);
    endfunction

    // An early end that no intake rule explains: a double-bit error on flit k ends the packet
    // with flit k or with flit k+1. A damaged flit before this one, or this flit's own damaged
    // data, tells which.
    function void take_double_bit_end(ro_ref_packet packet, link_flit_t flit, ref_flit_t expected);
      int last = packet.sent;
      bit self_damaged = flit.data != expected.data;
      bit before_damaged = last_damaged == packet && last_damaged_index == last - 1;
      end_kind_e kind;

      if (!fault_injection) begin
        fail($sformatf(
             "flit %0d of %s ends it with tail and stomp, no intake rule explains it",
             last,
             packet.describe()
             ));
      end
      if (link_tail(expected)) kind = END_CHARGE;
      else if (self_damaged || last == 0) kind = END_FRESH_LATE;
      else if (before_damaged) kind = END_FRESH;
      else kind = END_FRESH_NOW_OR_NEXT;
      ecc_ends++;
      count_event(CNT_ECC_UNCORRECTABLE, now - TAIL_READ_LEAD);
      note(1, $sformatf(
           "double-bit end of %s at flit %0d of %0d (%s)",
           packet.describe(),
           last,
           packet.link_flits(),
           kind.name()
           ));
      forget_unsent(expected.xfer_cycle);
      packet.link_end = last;
      packet.sent++;
      packet.last_link_cycle = now;
      end_link_packet(packet, 1, kind);
    endfunction

    // The flits of an ended packet that did not leave are freed. A packet still open at intake
    // keeps the flits stored before the read of its end, and its later flits are discarded.
    function void release_rest(ro_ref_packet packet, int read_cycle);
      int real_sent = packet.sent - packet.added_end;
      int kept = 0;
      bit tail_booked = 0;
      bit tail_kept = 0;
      free_event_t drained;

      for (int k = real_sent; k < packet.flits.size(); k++) begin
        ref_flit_t flit = packet.flits[k];
        bit sure = flit.xfer_cycle <= read_cycle - ABORT_DOUBT && last_ready_low < flit.xfer_cycle;
        bit gone = flit.xfer_cycle > read_cycle + 1;
        if (flit.tail) tail_booked = 1;
        if (sure) begin
          kept++;
          if (flit.tail) tail_kept = 1;
          forget_unsent(flit.xfer_cycle);
        end else begin
          unbook_flit(flit, gone);
          if (!gone) kept++;
        end
      end
      xoff_doubt[packet.flow] = read_cycle + DRAIN_LATEST + 4;

      // the intake count takes the stored flits at once when the packet was still open
      if (!tail_booked) begin
        count_store(packet.flow, real_sent + kept, read_cycle);
        packet.complete = 1;
        if (open_packet == packet) begin
          open_packet  = null;
          discard_rest = 1;
          note(1, $sformatf("the rest of %s is discarded at intake", packet.describe()));
        end
      end else if (!tail_kept) begin
        count_store(packet.flow, real_sent + kept - packet.flits.size(), read_cycle);
      end
      if (kept == 0) return;
      drained.early = read_cycle;
      drained.late  = read_cycle + DRAIN_LATEST;
      drained.flits = kept;
      free_events.push_back(drained);
      count_unstore(packet.flow, kept, now);
      note(1, $sformatf("%0d flits of %s freed without being sent", kept, packet.describe()));
    endfunction

    function void unbook_flit(ref_flit_t flit, bit gone);
      uncount(CNT_FLIT_IN, gone);
      if (flit.parity_error) uncount(CNT_PARITY_ERROR, gone);
      if (flit.cut) uncount(CNT_OVERLENGTH, gone);
      if (flit.tail) uncount(CNT_PKT_IN, gone);
      if (gone) stored_total--;
      forget_unsent(flit.xfer_cycle);
    endfunction

    function void uncount(int index, bit gone);
      if (counter_low[index] > 0) counter_low[index]--;
      if (gone && counter_high[index] > counter_low[index]) counter_high[index]--;
    endfunction

    // Match a link head against every open scheduler state and keep those that agree.
    function ro_ref_packet match_head(int flow);
      ro_ref_sched kept[$];
      ro_ref_packet packet;
      int selected_at;
      ro_ref_sched first = branches[0];

      foreach (branches[b]) begin
        if (branches[b].selected.size() != 0 && branches[b].selected[0].flow == flow)
          kept.push_back(branches[b]);
      end

      if (kept.size() != 0) begin
        if (kept.size() != branches.size())
          note(1, $sformatf(
               "link head of flow %0d keeps %0d of %0d scheduler states",
               flow,
               kept.size(),
               branches.size()
               ));
        note_late_tested(kept);
        branches = kept;
        packet = branches[0].selected[0];
        selected_at = branches[0].select_cycle[0];
        foreach (branches[b]) begin
          void'(branches[b].selected.pop_front());
          void'(branches[b].select_cycle.pop_front());
        end
        if (now < selected_at + SELECT_TO_LINK)
          fail($sformatf(
               "head of %s on the link %0d cycles after its selection",
               packet.describe(),
               now - selected_at
               ));
      end else begin
        if (first.selected.size() != 0)
          fail($sformatf(
               "scheduling: seen flow %0d, expected flow %0d (selected at %0d, %s); RC=%0d lists:%s; %s; %s",
               flow,
               first.selected[0].flow,
               first.select_cycle[0],
               first.selected[0].placement(),
               first.round,
               first.show_lists(),
               first.show_flow(
                   first.selected[0].flow
               ),
               first.show_flow(
                   flow
               )
               ));
        else
          fail($sformatf(
               "scheduling: seen flow %0d, expected no packet; RC=%0d lists:%s; %s",
               flow,
               first.round,
               first.show_lists(),
               first.show_flow(
                   flow
               )
               ));
        branches.delete();
        branches.push_back(first);
        packet = resync(first, flow);
      end
      if (packet == null) return null;
      packet.started = 1;
      packet.link_head_cycle = now;
      settle_arrival(packet);
      if (packet.timed && last_replay_activity >= packet.head_cycle - TAIL_READ_LEAD) begin
        packet.timed = 0;
        note(1, $sformatf("%s waited for a replay, latency not checked", packet.describe()));
      end
      if (packet.timed) begin
        int latency = int'(now - packet.head_cycle);
        latency_samples++;
        if (latency > latency_worst) latency_worst = latency;
        if (latency != IDLE_LATENCY)
          fail($sformatf(
               "head of %s at an idle port on the link after %0d cycles", packet.describe(), latency
               ));
        note(2, $sformatf("idle-port latency %0d", latency));
      end
      return packet;
    endfunction

    function ro_ref_packet resync(ro_ref_sched sched, int flow);
      ro_ref_packet packet;
      while (sched.selected.size() != 0) sched.unselect(sched.selected[0]);
      if (waiting[flow].size() == 0) begin
        fail($sformatf("no accepted packet of flow %0d is waiting", flow));
        return null;
      end
      for (int k = 0; k < waiting[flow].size(); k++) begin
        if (!waiting[flow][k].started) begin
          packet = waiting[flow][k];
          break;
        end
      end
      if (packet == null) return null;
      sched.force_select(packet);
      return packet;
    endfunction

    function void end_link_packet(ro_ref_packet packet, bit seen_tail, end_kind_e kind);
      int read_cycle = now - TAIL_READ_LEAD;
      int real_sent = packet.sent - packet.added_end;
      bit early = packet.added_end || packet.link_end >= 0;
      if (seen_tail && !early && packet.sent != packet.flits.size())
        fail($sformatf("tail after %0d flits of %s", packet.sent, packet.describe()));
      // the scheduler sees a double-bit end two cycles after the read of the damaged flit
      if (kind inside {END_FRESH, END_FRESH_NOW_OR_NEXT}) read_cycle += 1;
      else if (kind == END_FRESH_LATE) read_cycle += 2;
      if (read_cycle < sched_next) read_cycle = sched_next;
      charges[read_cycle] = packet;
      charge_flits[read_cycle] = packet.sent;
      charge_kind[read_cycle] = kind;
      count_unstore(packet.flow, real_sent, now);
      for (int k = 0; k < waiting[packet.flow].size(); k++) begin
        if (waiting[packet.flow][k] == packet) begin
          waiting[packet.flow].delete(k);
          break;
        end
      end
      if (early && (real_sent < packet.flits.size() || !packet.complete)) begin
        release_rest(packet, now - TAIL_READ_LEAD);
      end else begin
        for (int k = real_sent; k < packet.flits.size(); k++)
        forget_unsent(packet.flits[k].xfer_cycle);
      end
      outstanding_packets--;
      sent_packets++;
      if (flow_backlog.exists(packet.flow) && flow_backlog[packet.flow] > 0) begin
        flow_backlog[packet.flow]--;
        if (flow_backlog[packet.flow] == 0) grfb_stop(packet.flow);
      end
      note(1, $sformatf(
           "sent %s, %0d flits, link head at %0d",
           packet.describe(),
           packet.sent,
           packet.link_head_cycle
           ));
      link_packet = null;
    endfunction

    // credit returns and acknowledges
    function void observe_returns(tm_sample_t s);
      return_record_t record;
      record.cycle = now;
      record.credits = int'(s.link_credit_return);
      record.acks = 0;
      credits += int'(s.link_credit_return);
      if (credits > LINK_CREDITS) fail($sformatf("credit returns bring the count to %0d", credits));
      if (s.ack_valid) begin
        if (s.ack.check != ack_check(s.ack.nak, s.ack.seq)) begin
          last_activity = now;
          count_event(CNT_ACK_DAMAGED, now);
          note(1, "damaged acknowledge");
        end else if (s.ack.nak) begin
          last_activity = now;
          count_event(CNT_NAK, now);
          note(1, $sformatf("NAK of seq %0d", s.ack.seq));
          for (int k = acked_total; k <= sent_total; k++) begin
            if (seq_of(k) == s.ack.seq) begin
              record.acks = int'(k - acked_total);
              take_nak(k);
              break;
            end
          end
        end else begin
          for (int k = acked_total; k < sent_total; k++) begin
            if (seq_of(k) == s.ack.seq) begin
              record.acks = int'(k + 1 - acked_total);
              take_acknowledge(k + 1);
              repeat_run = 0;
              break;
            end
          end
        end
      end
      returns.push_back(record);
      while (returns.size() > CREDIT_LOOP + 2) void'(returns.pop_front());
    endfunction

    function void take_acknowledge(int upto);
      timer_before_accept = timer_earliest();
      acked_total = upto;
      last_accept_cycle = now;
    endfunction

    // A NAK of the next new flit as the link shows it may still start a replay when new flits
    // are already read, so that replay is allowed for a few cycles and counted as possible.
    function void take_nak(int index);
      take_acknowledge(index);
      if (index == sent_total) begin
        unsure_target = index;
        unsure_cycle  = now;
        unsure_until  = now + REPLAY_START_LIMIT + 2;
        counter_high[CNT_REPLAY]++;
        nak_waiting = 0;
        return;
      end
      last_replay_activity = now;
      if (repeat_step(index)) begin
        counter_high[CNT_REPLAY]++;
        nak_waiting = 0;
        if (!link_broken) begin
          link_broken  = 1;
          broken_cycle = now;
          irq_event(IRQ_FATAL, now);
          note(1, $sformatf(
               "NAK of seq %0d is replay %0d in a row, over NAK_LIMIT %0d: the link ends",
               seq_of(
                   index
               ),
               repeat_run,
               nak_limit
               ));
        end
        return;
      end
      count_event(CNT_REPLAY, now);
      nak_replays++;
      nak_waiting  = 1;
      nak_target   = index;
      nak_cycle    = now;
      nak_deadline = now + REPLAY_START_LIMIT;
    endfunction

    // returns 1 when this replay is one more than NAK_LIMIT in a row from one sequence number
    function bit repeat_step(int from);
      if (repeat_run > 0 && from == repeat_from) begin
        repeat_run++;
      end else begin
        repeat_from = from;
        repeat_run  = 1;
      end
      return repeat_run > int'(nak_limit);
    endfunction

    // replay timer bounds, with 0 standing for a timer that is off
    function int timeout_low();
      int value = int'(replay_timeout);
      int other = int'(timeout_previous);
      if (now - timeout_write_cycle > value + other + REPLAY_GAP) return value;
      if (value == 0) return other;
      if (other == 0 || value < other) return value;
      return other;
    endfunction

    function int timeout_high();
      int value = int'(replay_timeout);
      int other = int'(timeout_previous);
      if (now - timeout_write_cycle > value + other + REPLAY_GAP) return value;
      if (value == 0 || other == 0) return 0;
      return value > other ? value : other;
    endfunction

    // The timer restarts in a cycle with an accepted acknowledge, with nothing unacknowledged
    // on the link, or with a replay running. Acknowledges are taken no earlier than they
    // arrive, so these cycles bound the earliest expiry.
    function int timer_earliest();
      int base = last_accept_cycle;
      int timeout = timeout_low();
      if (timeout == 0 || nak_waiting || link_broken) return -NEVER;
      if (last_all_acked_cycle > base) base = last_all_acked_cycle;
      if (last_replay_flit - REPLAY_READ_LEAD > base) base = last_replay_flit - REPLAY_READ_LEAD;
      if (reset_cycle + RESET_HOLD > base) base = reset_cycle + RESET_HOLD;
      return base + timeout;
    endfunction

    function int timer_latest();
      int base = last_accept_cycle + ACK_TAKE_LAG;
      int timeout = timeout_high();
      if (timeout == 0) return -NEVER;
      if (last_all_acked_cycle + ACK_TAKE_LAG > base) base = last_all_acked_cycle + ACK_TAKE_LAG;
      if (last_replay_flit > base) base = last_replay_flit;
      return base + timeout;
    endfunction

    // A timer replay starts from o. It may also have expired just before a NAK was taken, whose
    // restart lets up to two of its flits leave first.
    function bit timer_explains(int index);
      bit in_time = now >= timer_earliest();
      if (!in_time && timer_before_accept <= last_accept_cycle + 1 &&
          now <= last_accept_cycle + REPLAY_START_LIMIT + 2)
        in_time = 1;
      return in_time && index >= acked_at(now - COPY_RELEASE_LAG) && index <= acked_total;
    endfunction

    function bit timer_may_have_fired();
      return sent_total > acked_total && now >= timer_earliest();
    endfunction

    // end-of-cycle checks of the replay rules
    function void follow_replay();
      int latest;
      acked_history[now] = acked_total;
      if (acked_history.num() > 2 * COPY_RELEASE_LAG) begin
        int oldest;
        void'(acked_history.first(oldest));
        acked_history.delete(oldest);
      end
      if (sent_total == acked_total) last_all_acked_cycle = now;
      credit_run = credit_view(now) > 0 ? credit_run + 1 : 0;

      // a NAK answered by the first replayed flit within REPLAY_START_LIMIT cycles with credits
      // an acknowledge of every flit ends the replay, but copies already read still leave
      if (nak_waiting) begin
        if (acked_total >= sent_total) begin
          nak_waiting = 0;
          nak_lapse_until = now + REPLAY_START_LIMIT;
        end else if (credit_view(now) <= 0) begin
          nak_deadline++;
        end else if (now >= nak_deadline) begin
          fail($sformatf(
               "NAK of seq %0d taken at %0d, no replay from it by cycle %0d",
               seq_of(
                   nak_target
               ),
               nak_cycle,
               now
               ));
          nak_waiting = 0;
        end
      end
      if (link_broken || sent_total == acked_total) return;

      // a timer replay that would pass NAK_LIMIT ends the link instead, silently
      latest = timer_latest();
      if (!link_maybe_broken && !nak_waiting && now >= timer_earliest() &&
          (nak_limit == 0 || repeat_run >= int'(nak_limit) && repeat_from == acked_total)) begin
        link_maybe_broken  = 1;
        maybe_broken_until = latest + REPLAY_START_LIMIT + TIMER_SLACK;
        note(1, $sformatf("the replay timer may end the link from now to %0d", latest));
      end

      // the timer must expire and its replay leave while credits last
      if (!link_maybe_broken && !nak_waiting && latest != -NEVER &&
          now > latest + REPLAY_START_LIMIT + TIMER_SLACK && credit_run > CREDIT_LOOP + 1 &&
          timer_reported != latest) begin
        timer_reported = latest;
        fail($sformatf(
             "no replay from seq %0d, the timer should have expired by cycle %0d",
             seq_of(
                 acked_total
             ),
             latest
             ));
      end

      // a running replay pauses only for credits
      if (last_replayed && !nak_waiting && !link_maybe_broken && last_index + 1 < sent_total &&
          now - last_link_cycle > REPLAY_GAP && credit_run > REPLAY_GAP &&
          gap_reported != last_link_cycle) begin
        gap_reported = last_link_cycle;
        fail($sformatf(
             "replay stopped after seq %0d at %0d with credits, %0d flits not resent",
             seq_of(
                 last_index
             ),
             last_link_cycle,
             sent_total - last_index - 1
             ));
      end
    endfunction

    // The watchdog must fire once the packet on the link has waited for its next flit with a
    // credit, a window slot and no replay for STALL_LIMIT cycles and some slack.
    function void follow_stall();
      ro_ref_packet packet = link_packet;
      bit waiting_flit;
      if (packet == null || stall_limit == 0 || link_broken || link_maybe_broken || nak_waiting ||
          last_replay_activity > now - REPLAY_GAP || packet.added_end) begin
        starve_run = 0;
        return;
      end
      waiting_flit = packet.sent >= packet.flits.size() ||
          packet.flits[packet.sent].xfer_cycle > now - CUT_THROUGH_MIN;
      if (packet.link_end >= 0 && packet.sent > packet.link_end) waiting_flit = 0;
      if (!waiting_flit || credit_view(now) <= 0 || window_view(now) <= 0) begin
        starve_run = 0;
        return;
      end
      starve_run++;
      if (starve_run > int'(stall_limit) + STALL_SLACK && starve_reported != packet.id) begin
        starve_reported = packet.id;
        fail($sformatf(
             "%s waits %0d cycles for flit %0d with credits, STALL_LIMIT %0d, no stall stomp",
             packet.describe(),
             starve_run,
             packet.sent,
             stall_limit
             ));
      end
    endfunction

    // the watchdog may have fired for a packet whose added flit is not on the link yet
    function bit stall_may_fire();
      return link_packet != null && stall_limit != 0 && !link_packet.added_end &&
          now - link_packet.last_link_cycle >= int'(stall_limit) - STALL_SLACK;
    endfunction

    // credits that a flit leaving in the given cycle can count on
    function int credit_view(int cycle);
      int late = 0;
      foreach (returns[k]) if (returns[k].cycle > cycle - CREDIT_LOOP) late += returns[k].credits;
      return credits - late;
    endfunction

    function int window_view(int cycle);
      int late = 0;
      foreach (returns[k]) if (returns[k].cycle > cycle - CREDIT_LOOP) late += returns[k].acks;
      return REPLAY_DEPTH - int'(sent_total - acked_total) - late;
    endfunction

    // scheduler
    function void start_backlog();
      ro_ref_packet packet;
      if (!arrivals.exists(now)) return;
      packet = arrivals[now];
      if (!flow_backlog.exists(packet.flow)) flow_backlog[packet.flow] = 0;
      flow_backlog[packet.flow]++;
      if (flow_backlog[packet.flow] == 1) grfb_start(packet.flow);
    endfunction

    function void quantum_options(int flow, int cycle, output int seen, output int other);
      while (quantum_writes[flow].size() != 0 && quantum_writes[flow][0].cycle <= cycle - 2)
      quantum_base[flow] = quantum_writes[flow].pop_front().value;
      seen  = quantum_base[flow];
      other = seen;
      for (int k = 0; k < quantum_writes[flow].size(); k++)
      if (quantum_writes[flow][k].cycle <= cycle) other = quantum_writes[flow][k].value;
    endfunction

    // A damaged credit word is found when the flow is next selected and replaced by phi, while EC
    // and the list stay. The flow is idle when the word is damaged, so giving it a credit above any
    // quantum at its activation has the same effect: a fresh activation overwrites it, and any
    // other caps it at phi.
    function void note_credit_fault(int flow);
      credit_faults[flow] = 1;
    endfunction

    function void take_credit_fault(int flow);
      credit_faults.delete(flow);
      foreach (branches[b]) begin
        if (branches[b].state[flow] != FLOW_IDLE) continue;
        if (!branches[b].is_fresh(flow)) note(1, $sformatf("damaged credit of flow %0d read", flow));
        branches[b].credit[flow] = int'(QUANTUM_MAX) + 1;
      end
    endfunction

    // The phi word of a queued flow is damaged after its activation wrote it, so its next selection
    // finds it. That packet ends in FlowInit from the configured quantum instead of its charge.
    function void note_phi_fault(int flow);
      phi_faults[flow] = 1;
    endfunction

    function int far_end_count(int distance);
      return far_ends[distance];
    endfunction

    // The charge that a fresh end replaces would have sent the flow k lists ahead. The end is
    // counted when that list is not before the first other occupied list, so that only the
    // forced k = 0 puts the flow ahead.
    function void judge_far_end(ro_ref_sched sched, ro_ref_packet ending, int credit, int phi,
                                bit was_empty, ro_ref_packet choice, int cycle);
      int f = ending.flow;
      int distance = 0;
      int rounds = 0;
      if (!was_empty || choice == null || choice.flow != f || sched.arriving != null) return;
      if (sched.lists[sched.round%NUM_LISTS].size() != 0) return;
      for (int d = NUM_LISTS - 1; d > 0; d--)
      if (sched.lists[(sched.round+d)%NUM_LISTS].size() != 0) distance = d;
      if (distance == 0) return;
      if (credit - ending.sent <= 0) rounds = 1 + (ending.sent - credit) / phi;
      if (rounds < distance) return;
      far_ends[distance]++;
      far_end_text = $sformatf(
          "flow %0d at %0d: %0d flits, C %0d, charge would give k %0d, next list RC+%0d",
          f,
          cycle,
          ending.sent,
          credit,
          rounds,
          distance
      );
      note(1, {"fresh end ahead of a far list, ", far_end_text});
    endfunction

    function void schedule(int cycle);
      ro_ref_packet packet = null;
      ro_ref_packet charged = null;
      ro_ref_sched added[$];
      int seen_quantum;
      int other_quantum;
      end_kind_e kind = END_CHARGE;
      bit hold = hold_at(cycle);
      bit windowed = 0;
      int count;
      int repaired[$];

      if (arrivals.exists(cycle)) begin
        packet = arrivals[cycle];
        arrivals.delete(cycle);
        if (packet.started) packet = null;
      end
      if (charges.exists(cycle)) begin
        charged = charges[cycle];
        kind = charge_kind[cycle];
        charges.delete(cycle);
        charge_kind.delete(cycle);
      end

      if (packet != null && credit_faults.exists(packet.flow)) take_credit_fault(packet.flow);

      // arrival, held back by one more cycle in a second state while its window lasts
      foreach (branches[b]) begin
        branches[b].activated = 0;
        branches[b].requeued  = 0;
        branches[b].arriving  = null;
      end
      count = branches.size();
      for (int b = 0; b < count; b++) begin
        ro_ref_sched sched = branches[b];
        ro_ref_packet next;
        if (packet != null) sched.due.push_back(packet);
        while (sched.due.size() != 0 && sched.due[0].started) void'(sched.due.pop_front());
        if (sched.due.size() == 0) continue;
        next = sched.due[0];
        if (next.window != 0) windowed = 1;
        if (cycle < next.latest_arrival()) begin
          ro_ref_sched later = sched.copy();
          later.origin = $sformatf("flow %0d after %0d", next.flow, cycle);
          branches.push_back(later);
          branch_splits++;
        end
        sched.arriving = sched.due.pop_front();
        if (next.window != 0) sched.late[next.id] = cycle - next.arrival_cycle;
        if (sched.due.size() != 0 && cycle >= sched.due[0].latest_arrival())
          fail($sformatf("%s and %s both due at the scheduler at %0d", next.describe(),
                         sched.due[0].describe(), cycle));
      end

      foreach (branches[b]) begin
        ro_ref_sched sched = branches[b];
        ro_ref_packet arriving = sched.arriving;

        // a second state when an order-free quantum write differs
        if (arriving != null) begin
          quantum_options(arriving.flow, cycle, seen_quantum, other_quantum);
          if (other_quantum != seen_quantum && sched.state[arriving.flow] == FLOW_IDLE) begin
            ro_ref_sched twin = sched.copy();
            twin.origin =
                $sformatf("quantum %0d of flow %0d at %0d", other_quantum, arriving.flow, cycle);
            twin.arriving = arriving;
            twin.arrive(arriving, other_quantum);
            added.push_back(twin);
            branch_splits++;
          end
          sched.arrive(arriving, seen_quantum);
        end

        // an end that the link leaves open between two outcomes
        if (charged != null && kind == END_FRESH_NOW_OR_NEXT) begin
          ro_ref_sched twin = sched.copy();
          twin.origin = $sformatf("double-bit end of flow %0d at %0d", charged.flow, cycle + 1);
          twin.arriving = arriving;
          twin.activated = sched.activated;
          twin.late_end[cycle+1] = charged;
          twin.skip_end = 1;
          added.push_back(twin);
          branch_splits++;
        end
      end
      foreach (added[b]) branches.push_back(added[b]);

      foreach (branches[b]) begin
        ro_ref_sched sched = branches[b];
        ro_ref_packet choice;
        ro_ref_packet ending = charged;
        int credit_before = 0;
        int phi_before = 0;
        bit current_was_empty = 0;
        bit refreshed = 0;
        int joined = (sched.arriving != null && sched.activated) ?
            sched.list_of(sched.arriving.flow) : -1;
        bit fresh = kind inside {END_FRESH, END_FRESH_LATE, END_FRESH_NOW_OR_NEXT};

        if (sched.skip_end) begin
          ending = null;
          sched.skip_end = 0;
        end
        if (sched.late_end.exists(cycle)) begin
          ending = sched.late_end[cycle];
          sched.late_end.delete(cycle);
          fresh = 1;
        end

        // charge or fresh quantum
        if (ending != null) begin
          credit_before = sched.credit[ending.flow];
          phi_before = sched.phi[ending.flow];
          current_was_empty = sched.lists[sched.round%NUM_LISTS].size() == 0;
          refreshed = fresh && !hold || ending.phi_repair != 0;
          if (sched.active != ending) begin
            if (b == 0)
              fail($sformatf(
                   "end of %s at %0d, but the scheduler has %s in service",
                   ending.describe(),
                   cycle,
                   sched.active == null ? "nothing" : sched.active.describe()
                   ));
            if (sched.active != null) sched.unselect(sched.active);
            sched.force_select(ending);
          end
          if (ending.phi_repair != 0) sched.phi[ending.flow] = ending.phi_repair;
          if (fresh) sched.refresh(hold, cycle);
          else if (ending.phi_repair != 0) sched.refresh(0, cycle);
          else sched.charge(ending.sent);
          if (b == 0 && verbose >= 2)
            note(2, $sformatf(
                 "%s at %0d: %s",
                 fresh ? "fresh quantum" : "charge",
                 cycle,
                 sched.show_flow(
                     ending.flow
                 )
                 ));
        end

        // quarantine release
        foreach (release_writes[k])
        if (release_writes[k].cycle == cycle) sched.request_release(release_writes[k].flow, cycle);
        sched.apply_release(cycle);

        // new round and selection
        sched.new_round();
        choice = sched.select(cycle);
        judge_arrival(sched, sched.arriving, charged, joined, choice, cycle);
        if (choice != null && phi_faults.exists(choice.flow) && choice.phi_repair == 0) begin
          quantum_options(choice.flow, cycle, seen_quantum, other_quantum);
          choice.phi_repair = seen_quantum;
          repaired.push_back(choice.flow);
        end
        if (b == 0 && ending != null && refreshed)
          judge_far_end(sched, ending, credit_before, phi_before, current_was_empty, choice, cycle);
        if (choice != null && b == 0)
          note(2, $sformatf(
               "select at %0d: %s, RC=%0d lists:%s",
               cycle,
               choice.describe(),
               sched.round,
               sched.show_lists()
               ));
      end
      if (charged != null) charge_flits.delete(cycle);
      foreach (repaired[k]) phi_faults.delete(repaired[k]);
      while (release_writes.size() != 0 && release_writes[0].cycle <= cycle)
      void'(release_writes.pop_front());
      check_held_reads(cycle);

      if (branches.size() > 1 && (windowed || cycle % 64 == 0)) merge_branches();
      if (branches.size() > branch_peak) branch_peak = branches.size();
      if (branches.size() > MAX_BRANCHES) begin
        fail($sformatf("%0d scheduler states open at %0d, more than %0d", branches.size(), cycle,
                       MAX_BRANCHES));
        branches = branches[0:MAX_BRANCHES-1];
      end
    endfunction

    // An arrival is decisive when one cycle either way would change the order: it is selected in
    // its own cycle ahead of a waiting flow, or it joins a list in the cycle of a requeue into that
    // list or the cycle after one.
    function void judge_arrival(ro_ref_sched sched, ro_ref_packet packet, ro_ref_packet charged,
                                int joined, ro_ref_packet choice, int cycle);
      bit decisive = 0;
      int requeue_list = -1;
      if (charged != null && sched.requeued) requeue_list = sched.list_of(charged.flow);
      if (packet != null && packet.tail_case >= 0) begin
        if (choice == packet && sched.queued_flows() != 0) decisive = 1;
        if (joined >= 0 && (joined == requeue_list || sched.last_requeue[joined] == cycle - 1))
          decisive = 1;
        if (decisive) sched.decisive[packet.id] = 1;
      end
      if (requeue_list >= 0) sched.last_requeue[requeue_list] = cycle;
    endfunction

    function bit hold_at(int cycle);
      bit value = 0;
      foreach (hold_writes[k]) if (hold_writes[k].cycle < cycle) value = hold_writes[k].value[0];
      return value;
    endfunction

    // QUARANTINE_FLOW reads are judged once the scheduler has reached their cycle
    function void check_held_reads(int cycle);
      while (held_reads.size() != 0 && held_reads[0].cycle <= cycle) begin
        held_read_t read = held_reads.pop_front();
        bit matched = 0;
        logic [31:0] expected = branches[0].held_value(read.cycle, released_at);
        foreach (branches[b])
        if (branches[b].held_value(read.cycle, released_at) == read.value) matched = 1;
        held_checks++;
        if (!matched)
          fail($sformatf(
               "QUARANTINE_FLOW read at %0d: %h, expected %h", read.cycle, read.value, expected));
      end
    endfunction

    // a window's arrival cycle is tested when the link drops a state that placed it elsewhere
    function void note_late_tested(ro_ref_sched kept[$]);
      int placed[int];
      foreach (branches[b]) begin
        bit dropped = 1;
        foreach (kept[k]) if (kept[k] == branches[b]) dropped = 0;
        if (!dropped) continue;
        placed = branches[b].late;
        foreach (placed[id]) begin
          bit other = 1;
          foreach (kept[k]) if (kept[k].late.exists(id) && kept[k].late[id] == placed[id]) other = 0;
          if (other && window_packets.exists(id)) window_packets[id].window_tested = 1;
        end
      end
    endfunction

    // decisive arrivals and tested windows are counted once the head is on the link
    function void settle_arrival(ro_ref_packet packet);
      bit decisive = 1;
      foreach (branches[b]) if (!branches[b].decisive.exists(packet.id)) decisive = 0;
      if (packet.tail_case >= 0 && decisive) tail_case_decisive[packet.tail_case]++;
      if (packet.window_tested && branches[0].late.exists(packet.id)) begin
        int late = branches[0].late[packet.id];
        if (late_counts.exists(late)) late_counts[late]++;
        else late_counts[late] = 1;
        note(1, $sformatf("%s reached the scheduler %0d cycles after the rule, window %0d",
                          packet.describe(), late, packet.window));
      end
      foreach (branches[b]) begin
        branches[b].decisive.delete(packet.id);
        branches[b].late.delete(packet.id);
      end
      window_packets.delete(packet.id);
    endfunction

    function void merge_branches();
      ro_ref_sched kept[$];
      foreach (branches[b]) begin
        bit duplicate = 0;
        foreach (kept[k]) if (kept[k].same_as(branches[b])) duplicate = 1;
        if (!duplicate) kept.push_back(branches[b]);
      end
      branches = kept;
    endfunction

    // per-flow flit counts for xbar_xoff
    function void count_store(int flow, int flits, int cycle);
      count_event_t record;
      record.cycle = cycle;
      record.flow = flow;
      record.stored = flits;
      record.unstored = 0;
      flow_stored[flow] += flits;
      flow_busy[flow] = 1;
      count_events.push_back(record);
    endfunction

    function void count_unstore(int flow, int flits, int cycle);
      count_event_t record;
      record.cycle = cycle;
      record.flow = flow;
      record.stored = 0;
      record.unstored = flits;
      flow_unstored[flow] += flits;
      count_events.push_back(record);
    endfunction

    // A tail stored at t counts from t+3 at the latest and a tail sent at u stops counting
    // at u at the latest, read at u-3 at the earliest. Both bounds are checked for cycle c
    // once cycle c+3 has been seen.
    function void check_xoff(int cycle);
      logic [NUM_FLOWS-1:0] vector;
      bit found = 0;
      int most;
      int least;
      int flows[$];

      if (cycle <= reset_cycle + RESET_HOLD + TAIL_READ_LEAD) return;
      foreach (xoff_history[k]) begin
        if (xoff_history[k].cycle == cycle) begin
          vector = xoff_history[k].xoff;
          found  = 1;
        end
      end
      if (!found) return;

      foreach (flow_busy[f]) flows.push_back(f);
      foreach (cap_flows[f]) if (!flow_busy.exists(f)) flows.push_back(f);
      if (vector != '0)
        for (int f = 0; f < NUM_FLOWS; f++)
        if (vector[f] && !flow_busy.exists(f) && !cap_flows.exists(f)) flows.push_back(f);

      foreach (flows[k]) begin
        int f = flows[k];
        int cap = cap_at(f, cycle);
        int stored_early = flow_stored[f];
        int stored_late = flow_stored[f];
        int unstored_late = flow_unstored[f];
        if (xoff_doubt.exists(f) && cycle <= xoff_doubt[f]) continue;
        foreach (count_events[e]) begin
          if (count_events[e].flow != f) continue;
          if (count_events[e].cycle > cycle - 1) stored_early -= count_events[e].stored;
          if (count_events[e].cycle > cycle - 3) stored_late -= count_events[e].stored;
          if (count_events[e].cycle > cycle) unstored_late -= count_events[e].unstored;
        end
        most  = int'(stored_early - unstored_late);
        least = int'(stored_late - flow_unstored[f]);
        if (least >= cap && !vector[f])
          fail($sformatf(
               "xbar_xoff[%0d] low in cycle %0d with at least %0d flits held, cap %0d",
               f,
               cycle,
               least,
               cap
               ));
        if (most < cap && vector[f])
          fail($sformatf(
               "xbar_xoff[%0d] high in cycle %0d with at most %0d flits held, cap %0d",
               f,
               cycle,
               most,
               cap
               ));
      end
    endfunction

    // cap of a flow as xbar_xoff uses it in a cycle, asked for in rising cycle order
    function int cap_at(int flow, int cycle);
      while (cap_writes[flow].size() != 0 && cap_writes[flow][0].cycle + CAP_LAG <= cycle)
      cap_base[flow] = cap_writes[flow].pop_front().value;
      return cap_base[flow];
    endfunction

    function void write_cap(int flow, logic [31:0] value, output bit range_error);
      quantum_write_t record;
      range_error = value > BUF_FLITS;
      if (range_error) return;
      cap_reg[flow] = int'(value);
      record.cycle = now;
      record.value = int'(value);
      cap_writes[flow].push_back(record);
      cap_flows[flow] = 1'b1;
      note(1, $sformatf("cap of flow %0d set to %0d", flow, value));
    endfunction

    // a write with a byte strobe low is refused wherever it goes
    function void check_strobe_refusal(tm_sample_t s);
      if (!s.apb_slverr)
        fail($sformatf(
             "APB write %h to %h with pstrb %b: no pslverr", s.apb_wdata, s.apb_addr, s.apb_strb));
    endfunction

    // A double-bit word is reported by the scrub once until it is written again and once more
    // by the read that ends its packet, so every placed fault adds at most two counts.
    function void note_double_fault();
      buffer_faults++;
    endfunction

    // Utilization counts the cycles in which a stored flit has waited at least the idle-port
    // latency and a credit and a replay slot are certain to be visible to the port (returns
    // and acknowledges 5 or more cycles old). The measure is link_valid over those cycles.
    function bit utilization_cycle();
      int oldest;
      if (unsent_by_cycle.num() == 0) return 0;
      void'(unsent_by_cycle.first(oldest));
      if (oldest > now - IDLE_LATENCY) return 0;
      return credit_view(now) > 0 && window_view(now) > 0;
    endfunction

    // registers
    function bit counter_predicted(int index);
      if (index inside {CNT_REPLAY, CNT_REPLAY_TIMEOUT} && (link_broken || link_maybe_broken))
        return 0;
      return !(index inside {CNT_ECC_CORRECTED, CNT_FLOWTAB_PARITY});
    endfunction

    // a timer expiry shows on the link only once its replay has a credit
    function bit irq_may(int bit_index);
      if (bit_index == IRQ_LINK && (timer_may_have_fired() || link_broken || link_maybe_broken))
        return 1;
      if (bit_index == IRQ_FATAL && link_maybe_broken) return 1;
      if (bit_index == IRQ_STALL && stall_may_fire()) return 1;
      if (bit_index == IRQ_ECC_UNCORRECTABLE && fault_injection) return 1;
      return irq_high[bit_index];
    endfunction

    function void count_event(int index, int cycle);
      counter_recent[index].push_back(cycle);
      if (cycle <= counter_clear[index] + EVENT_WINDOW) begin
        counter_high[index]++;
      end else begin
        counter_low[index]++;
        counter_high[index]++;
      end
      case (index)
        CNT_PARITY_ERROR, CNT_OVERLENGTH, CNT_MISSING_TAIL, CNT_DISCARD_HEADLESS,
        CNT_DISCARD_XOFF, CNT_DISCARD_NOSPACE:
        irq_event(IRQ_INGRESS, cycle);
        CNT_NAK, CNT_ACK_DAMAGED, CNT_REPLAY_TIMEOUT: irq_event(IRQ_LINK, cycle);
        CNT_STALL_TIMEOUT: irq_event(IRQ_STALL, cycle);
        CNT_ECC_UNCORRECTABLE: irq_event(IRQ_ECC_UNCORRECTABLE, cycle);
        default: ;
      endcase
    endfunction

    function void irq_event(int bit_index, int cycle);
      irq_recent[bit_index].push_back(cycle);
      irq_high[bit_index] = 1;
      if (cycle > irq_clear[bit_index] + EVENT_WINDOW) irq_low[bit_index] = 1;
    endfunction

    function bit quiet();
      return now - last_activity > QUIET_CYCLES;
    endfunction

    function void observe_apb(tm_sample_t s);
      int offset = int'(s.apb_addr);
      logic [31:0] value = s.apb_wdata;
      bit mapped = 1;
      bit known = 1;
      bit range_error = 0;
      logic [31:0] expected = '0;
      bit compare = 1;

      if (offset[1:0] != 2'b00) begin
        if (!s.apb_slverr) fail($sformatf("APB access to unaligned %h without pslverr", offset));
        if (!s.apb_write && s.apb_rdata != '0)
          fail($sformatf("APB read of unaligned %h returns %h", offset, s.apb_rdata));
        return;
      end

      if (s.apb_write && s.apb_strb != FULL_STROBE) begin
        check_strobe_refusal(s);
        return;
      end

      if (s.apb_write) begin
        if (offset == int'(REG_IRQ_STATUS) || offset == int'(REG_IRQ_ENABLE)) irq_write_cycle = now;
        if (offset >= QUANTUM_BASE && offset < QUANTUM_BASE + 4 * NUM_FLOWS) begin
          int flow = (offset - QUANTUM_BASE) / 4;
          quantum_write_t record;
          range_error = value < QUANTUM_MIN || value > QUANTUM_MAX;
          if (!range_error) begin
            quantum_reg[flow] = int'(value);
            record.cycle = now;
            record.value = int'(value);
            quantum_writes[flow].push_back(record);
            note(1, $sformatf("quantum of flow %0d set to %0d", flow, value));
          end
        end else if (offset >= COUNTER_BASE && offset < COUNTER_BASE + 4 * NUM_COUNTERS) begin
          clear_counter((offset - COUNTER_BASE) / 4);
        end else if (offset >= CAP_BASE && offset < CAP_BASE + 4 * NUM_FLOWS) begin
          write_cap((offset - CAP_BASE) / 4, value, range_error);
        end else begin
          case (offset[15:0])
            REG_ID, REG_STATUS, REG_ERRLOG_ENTRY, REG_ERRLOG_POP: ;
            REG_ERRLOG_CTRL: ;
            REG_CTRL: begin
              quantum_write_t record;
              ctrl_hold = value[0];
              record.cycle = now;
              record.value = int'(value[0]);
              hold_writes.push_back(record);
              known = value[31:1] == '0;
            end
            REG_QUARANTINE_FLOW: ;
            REG_QUARANTINE_RELEASE: begin
              range_error = value >= NUM_FLOWS;
              if (!range_error) begin
                release_t record;
                record.cycle = now;
                record.flow  = int'(value);
                release_writes.push_back(record);
                released_at[int'(value)] = now;
                note(1, $sformatf("release of flow %0d written", value));
              end
            end
            REG_IRQ_STATUS: begin
              for (int i = 0; i < NUM_IRQ; i++) if (value[i]) clear_irq(i);
              known = value[31:NUM_IRQ] == '0;
            end
            REG_IRQ_ENABLE: begin
              irq_enable = value[NUM_IRQ-1:0];
              known = value[31:NUM_IRQ] == '0;
            end
            REG_MAX_PKT_LEN: begin
              range_error = value < 1 || value > MAX_PKT_LEN;
              if (!range_error) max_pkt_len = int'(value);
            end
            REG_STALL_LIMIT: begin
              stall_limit = value[15:0];
              known = value[31:16] == '0;
            end
            REG_REPLAY_TIMEOUT: begin
              range_error = value > 32'hFFFF || (value != 0 && value < 64);
              if (!range_error) begin
                timeout_previous = replay_timeout;
                timeout_write_cycle = now;
                replay_timeout = value[15:0];
              end
            end
            REG_SCRUB_INTERVAL: begin
              scrub_interval = value[15:0];
              known = value[31:16] == '0;
            end
            REG_NAK_LIMIT: begin
              nak_limit = value[7:0];
              known = value[31:8] == '0;
            end
            default: mapped = 0;
          endcase
        end
        if (known && s.apb_slverr != (!mapped || range_error))
          fail($sformatf(
               "APB write %h to %h: pslverr %0d, expected %0d",
               value,
               offset,
               s.apb_slverr,
               !mapped || range_error
               ));
        return;
      end

      // reads
      if (offset >= QUANTUM_BASE && offset < QUANTUM_BASE + 4 * NUM_FLOWS) begin
        expected = 32'(quantum_reg[(offset-QUANTUM_BASE)/4]);
      end else if (offset >= COUNTER_BASE && offset < COUNTER_BASE + 4 * NUM_COUNTERS) begin
        check_counter((offset - COUNTER_BASE) / 4, s.apb_rdata);
        compare = 0;
      end else if (offset >= CAP_BASE && offset < CAP_BASE + 4 * NUM_FLOWS) begin
        expected = 32'(cap_reg[(offset-CAP_BASE)/4]);
      end else begin
        case (offset[15:0])
          REG_ID: expected = ID_VALUE;
          REG_CTRL: expected = 32'(ctrl_hold);
          REG_STATUS: begin
            if (s.apb_rdata[0]) fail("STATUS.FATAL_ACCOUNTING is set");
            if (s.apb_rdata[1] && !link_broken && !link_maybe_broken)
              fail("STATUS.FATAL_LINK is set with the link up");
            if (!s.apb_rdata[1] && link_broken && now > broken_cycle + REPLAY_START_LIMIT)
              fail($sformatf(
                   "STATUS.FATAL_LINK is clear, the NAK limit ended the link at %0d", broken_cycle
                   ));
            compare = 0;
          end
          REG_IRQ_STATUS: begin
            check_irq_status(s.apb_rdata);
            compare = 0;
          end
          REG_IRQ_ENABLE: expected = 32'(irq_enable);
          REG_MAX_PKT_LEN: expected = 32'(max_pkt_len);
          REG_STALL_LIMIT: expected = 32'(stall_limit);
          REG_REPLAY_TIMEOUT: expected = 32'(replay_timeout);
          REG_SCRUB_INTERVAL: expected = 32'(scrub_interval);
          REG_NAK_LIMIT: expected = 32'(nak_limit);
          REG_ERRLOG_ENTRY: compare = 0;
          REG_QUARANTINE_FLOW: begin
            held_read_t record;
            record.cycle = now;
            record.value = s.apb_rdata;
            held_reads.push_back(record);
            compare = 0;
          end
          REG_QUARANTINE_RELEASE: expected = '0;
          REG_ERRLOG_POP, REG_ERRLOG_CTRL: expected = '0;
          default: mapped = 0;
        endcase
      end
      if (s.apb_slverr != !mapped)
        fail($sformatf("APB read of %h: pslverr %0d, expected %0d", offset, s.apb_slverr, !mapped));
      if (compare && s.apb_rdata != expected)
        fail($sformatf("APB read of %h: %h, expected %h", offset, s.apb_rdata, expected));
    endfunction

    function void clear_counter(int index);
      int recent = 0;
      for (int k = 0; k < counter_recent[index].size(); k++)
      if (counter_recent[index][k] >= now - EVENT_WINDOW) recent++;
      counter_low[index]   = 0;
      counter_high[index]  = recent;
      counter_clear[index] = now;
    endfunction

    function void clear_irq(int bit_index);
      bit recent = 0;
      for (int k = 0; k < irq_recent[bit_index].size(); k++)
      if (irq_recent[bit_index][k] >= now - EVENT_WINDOW) recent = 1;
      irq_low[bit_index]   = 0;
      irq_high[bit_index]  = recent;
      irq_clear[bit_index] = now;
    endfunction

    function void check_counter(int index, logic [31:0] value);
      logic [31:0] low = 32'(counter_low[index]);
      logic [31:0] span = 32'(counter_high[index] - counter_low[index]);
      if (index inside {CNT_REPLAY, CNT_REPLAY_TIMEOUT} && timer_may_have_fired()) span++;
      if (index == CNT_STALL_TIMEOUT && stall_may_fire()) span++;
      // faults that end no packet, a damaged poisoned flit for one, are still counted
      if (index == CNT_ECC_UNCORRECTABLE && fault_injection) span = 32'hFFFF_FFFF - low;
      if (index == CNT_ECC_UNCORRECTABLE && fault_injection && buffer_faults != 0)
        span = 32'(2 * buffer_faults);
      if (!counter_predicted(index)) begin
        note(1, $sformatf("counter %s reads %0d, not predicted", counter_name(index), value));
        return;
      end
      if (!quiet()) begin
        counter_skips++;
        note(1, $sformatf(
             "counter %s reads %0d while traffic flows, not compared", counter_name(index), value));
        return;
      end
      counter_compares++;
      if (value - low > span)
        fail($sformatf(
             "counter %s reads %0d, expected %0d%s",
             counter_name(
                 index
             ),
             value,
             low,
             span == 0 ? "" : $sformatf(
                 " to %0d", low + span
             )
             ));
    endfunction

    function void check_irq_status(logic [31:0] value);
      if (!quiet()) begin
        note(1, "IRQ_STATUS read while traffic flows, not compared");
        return;
      end
      for (int i = 0; i < NUM_IRQ; i++) begin
        if (!IRQ_PREDICTED[i]) continue;
        if (value[i] < irq_low[i] || value[i] > irq_may(i))
          fail($sformatf("IRQ_STATUS bit %0d reads %0d, expected %0d", i, value[i], irq_low[i]));
      end
    endfunction

    function void check_irq(tm_sample_t s);
      bit must = 0;
      bit may = 0;
      if (!quiet() || now - irq_write_cycle <= 2) return;
      for (int i = 0; i < NUM_IRQ; i++) begin
        if (!irq_enable[i]) continue;
        if (!IRQ_PREDICTED[i]) return;
        if (irq_low[i]) must = 1;
        if (irq_may(i)) may = 1;
      end
      if (must && !s.irq) fail("irq low with an enabled IRQ_STATUS bit set");
      if (!may && s.irq) fail("irq high with no enabled IRQ_STATUS bit set");
    endfunction

    function void prune();
      for (int i = 0; i < NUM_COUNTERS; i++)
      while (counter_recent[i].size() != 0 && counter_recent[i][0] < now - EVENT_WINDOW - 4)
      void'(counter_recent[i].pop_front());
      for (int i = 0; i < NUM_IRQ; i++)
      while (irq_recent[i].size() != 0 && irq_recent[i][0] < now - EVENT_WINDOW - 4)
      void'(irq_recent[i].pop_front());
      while (count_events.size() != 0 && count_events[0].cycle < now - 16) begin
        int f = count_events[0].flow;
        void'(count_events.pop_front());
        if (flow_stored[f] == flow_unstored[f]) flow_busy.delete(f);
      end
      while (free_events.size() != 0 && free_events[0].late < now - 16)
      freed_settled += free_events.pop_front().flits;
      if (link_history.num() > 16) begin
        int oldest;
        void'(link_history.first(oldest));
        link_history.delete(oldest);
      end
    endfunction

    // GRFB by Definition 2, kept per pair as running minimum and maximum of the normalized
    // service difference N_i/phi_i - N_j/phi_j while j is backlogged. F is applied on read.
    function int pair_key(int i, int j);
      return int'(i) * NUM_FLOWS + j;
    endfunction

    function void set_grfb_flows(int flows[$]);
      grfb_restricted = 1;
      grfb_allowed.delete();
      foreach (flows[k]) grfb_allowed[flows[k]] = 1;
      foreach (grfb_list[k])
      if (!grfb_allowed.exists(grfb_list[k])) grfb_tracked.delete(grfb_list[k]);
      for (int k = grfb_list.size() - 1; k >= 0; k--)
      if (!grfb_allowed.exists(grfb_list[k])) grfb_list.delete(k);
      foreach (flows[k])
      if (traffic_phi.exists(flows[k]) && !grfb_tracked.exists(flows[k])) grfb_add(flows[k]);
    endfunction

    function void grfb_add(int flow);
      grfb_tracked[flow] = 1;
      foreach (grfb_list[k]) begin
        int j = grfb_list[k];
        if (flow_backlog.exists(j) && flow_backlog[j] > 0)
          grfb_low[pair_key(flow, j)] = grfb_norm(flow) - grfb_norm(j);
      end
      grfb_list.push_back(flow);
    endfunction

    function real grfb_norm(int flow);
      return real'(flow_sent[flow]) / real'(traffic_phi[flow]);
    endfunction

    function void grfb_start(int j);
      if (!grfb_tracked.exists(j)) return;
      foreach (grfb_list[k]) begin
        int i = grfb_list[k];
        if (i != j) grfb_low[pair_key(i, j)] = grfb_norm(i) - grfb_norm(j);
      end
    endfunction

    function void grfb_stop(int j);
      if (flow_backlog.exists(j)) flow_backlog[j] = 0;
    endfunction

    function void grfb_flit(int x);
      real gap;
      if (!traffic_phi.exists(x)) return;
      flow_sent[x]++;
      if (!grfb_tracked.exists(x)) return;
      foreach (grfb_list[k]) begin
        int other = grfb_list[k];
        int key;
        if (other == x) continue;

        // x as the flow that gains
        if (flow_backlog.exists(other) && flow_backlog[other] > 0) begin
          key = pair_key(x, other);
          gap = grfb_norm(x) - grfb_norm(other) - grfb_low[key];
          if (!grfb_best.exists(key) || gap > grfb_best[key]) grfb_best[key] = gap;
        end

        // x as the backlogged flow
        if (flow_backlog.exists(x) && flow_backlog[x] > 0) begin
          key = pair_key(other, x);
          gap = grfb_norm(other) - grfb_norm(x);
          if (gap < grfb_low[key]) grfb_low[key] = gap;
        end
      end
    endfunction

    function real frame();
      real total = 0.0;
      foreach (traffic_phi[f]) total += real'(traffic_phi[f]);
      return total;
    endfunction

    function real grfb_max(int i, int j);
      int key = pair_key(i, j);
      if (!grfb_best.exists(key)) return 0.0;
      return grfb_best[key] * frame();
    endfunction

    function real grfb_max_all();
      real best = 0.0;
      foreach (grfb_best[key]) if (grfb_best[key] > best) best = grfb_best[key];
      return best * frame();
    endfunction

    function int heads_behind_held_writes();
      return delayed_heads;
    endfunction

    function int flows_behind_held_writes();
      return delayed_flows.num();
    endfunction

    // heads placed next to a tail transfer with xbar_ready low, and those among them whose arrival
    // one cycle either way would change the order
    function int heads_at_tail_case(int kind);
      return tail_case_heads[kind];
    endfunction

    function int room_checks_made();
      return room_checks;
    endfunction

    function int room_check_discards();
      return room_discards;
    endfunction

    function int dropped_repair_heads();
      return dropped_repairs;
    endfunction

    // discards for space in the order decided, for the testbench
    function bit next_space_discard(output int flow, output int head_cycle, output bit doubtful);
      if (space_discard_flows.size() == 0) return 0;
      flow = space_discard_flows.pop_front();
      head_cycle = space_discard_heads.pop_front();
      doubtful = space_discard_doubts.pop_front();
      return 1;
    endfunction

    function int decisive_room_checks();
      return room_decisive;
    endfunction

    function int decisive_at_tail_case(int kind);
      return tail_case_decisive[kind];
    endfunction

    // releases applied in the cycle of a requeue or an activation into the released flow's list,
    // the fewest over the open states
    function int releases_with_requeue();
      int fewest = branches[0].release_requeue_meets;
      foreach (branches[b])
        if (branches[b].release_requeue_meets < fewest) fewest = branches[b].release_requeue_meets;
      return fewest;
    endfunction

    function int releases_with_activation();
      int fewest = branches[0].release_arrival_meets;
      foreach (branches[b])
        if (branches[b].release_arrival_meets < fewest) fewest = branches[b].release_arrival_meets;
      return fewest;
    endfunction

    // cycles in which a due release waited because an activation and a requeue took both ports
    function int releases_postponed();
      int fewest = branches[0].release_postponed;
      foreach (branches[b])
        if (branches[b].release_postponed < fewest) fewest = branches[b].release_postponed;
      return fewest;
    endfunction

    function string show_late_tested();
      string text = "";
      foreach (late_counts[late]) text = {text, $sformatf(" %0d at +%0d", late_counts[late], late)};
      return late_counts.num() == 0 ? " none" : text;
    endfunction

    function int latency_max();
      return latency_worst;
    endfunction

    function real utilization();
      if (util_cycles == 0) return 1.0;
      return real'(util_busy) / real'(util_cycles);
    endfunction

    function void final_report();
      int left = 0;
      bit held = link_broken || link_maybe_broken;
      for (int f = 0; f < NUM_FLOWS; f++) begin
        for (int k = 0; k < waiting[f].size(); k++) begin
          left++;
          if (left <= 10 && !held)
            fail($sformatf(
                 "%s never left on the link (%0d flits sent)",
                 waiting[f][k].describe(),
                 waiting[f][k].sent
                 ));
        end
      end
      if (left > 10 && !held) fail($sformatf("%0d accepted packets in all never left", left));
      if (left != 0 && held)
        note(0, $sformatf("%0d accepted packets held by a link that the NAK limit ended", left));
      if (open_packet != null)
        note(0, $sformatf("crossbar packet still open: %s", open_packet.describe()));
      $display("ro_ref_model: %0d packets accepted, %0d sent, %0d discarded, %0d lost to reset",
               accepted_packets, sent_packets, discarded_packets, lost_packets);
      $display(
          "ro_ref_model: %0d flits sent, %0d resets, %0d scheduler splits, %0d states open, %0d at most",
          link_total, resets, branch_splits, branches.size(), branch_peak);
      $display(
          "ro_ref_model: %0d flits replayed, %0d as stomped tails, %0d NAK replays, %0d timer replays",
          replayed_total, damaged_copies, nak_replays, timer_replays);
      $display("ro_ref_model: idle-port latency max %0d over %0d samples", latency_worst,
               latency_samples);
      $display("ro_ref_model: utilization %0.4f over %0d cycles", utilization(), util_cycles);
      $display("ro_ref_model: GRFB max %0.1f flits over %0d flows, F = %0.0f", grfb_max_all(),
               grfb_list.size(), frame());
      $display("ro_ref_model: %0d counter reads compared, %0d skipped, %0d warnings",
               counter_compares, counter_skips, warnings);
      $display("ro_ref_model: %0d cycles with a held write, %0d heads delayed by them", held_writes,
               delayed_heads);
      $display("ro_ref_model: %0d room checks after an open or dropped packet, %0d discards, %0d decisive",
               room_checks, room_discards, room_decisive);
      $display("ro_ref_model: %0d heads ended a packet discarded for space", dropped_repairs);
      $display("ro_ref_model: %0d cycles with xbar_ready low, %0d of them taken as held writes",
               ready_lows, ready_lows_held);
      $display(
          "ro_ref_model: heads next to a tail, before/same/after: %0d/%0d/%0d, %0d/%0d/%0d decisive",
          tail_case_heads[TAIL_CASE_BEFORE], tail_case_heads[TAIL_CASE_SAME],
          tail_case_heads[TAIL_CASE_AFTER], tail_case_decisive[TAIL_CASE_BEFORE],
          tail_case_decisive[TAIL_CASE_SAME], tail_case_decisive[TAIL_CASE_AFTER]);
      $display("ro_ref_model: %0d heads with a window after a tail, widest %0d, tested by the link:%s",
               window_total, window_widest, show_late_tested());
      $display(
          "ro_ref_model: early ends: %0d poisoned, %0d double-bit, %0d stall; %0d QUARANTINE_FLOW reads",
          poison_ends, ecc_ends, stall_ends, held_checks);
      $display("ro_ref_model: %0d releases, %0d with a requeue and %0d with an activation into their list",
               branches[0].releases, releases_with_requeue(), releases_with_activation());
      $display("ro_ref_model: %0d cycles in which a due release waited for a list port",
               releases_postponed());
      $display("ro_ref_model: %0d errors", errors);
    endfunction
  endclass

endpackage
