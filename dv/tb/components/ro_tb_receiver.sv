localparam int AckLoopCycles = 48;
// the port uses an acknowledge up to 5 cycles after it arrives, the rest of the loop is the
// receiver's
localparam int AckDelayDefault = AckLoopCycles - 5;
// the progress check rests while a replay may run and for a few cycles after it
localparam longint ReplayQuietCycles = 8;
localparam longint AckRepeatCycles = 64;

// an acknowledge placed by a test in a chosen cycle, in place of the receiver's own
typedef struct {
  longint cycle;
  bit nak;
  seq_t seq;
  longint index;
  bit taken;
  bit damaged;
} placed_ack_t;

// downstream receiver model
class tb_receiver;
  tb_context ctx;
  tb_scoreboard sb;

  // knobs
  int credit_delay;
  int ack_delay;
  int ack_interval;
  int ack_damage_percent;
  int ack_drop_percent;
  int stall_permille;
  int stall_max;
  bit hold;
  bit ack_block;
  bit ack_damage_all;
  bit ack_repeat;
  int corrupt_permille;
  bit replay_counts_exact;

  // credits
  longint credit_due[$];
  longint stall_until;
  longint flits;
  int outstanding;
  logic [CREDIT_RETURN_W-1:0] next_credit;

  // acknowledges, indices count new flits since reset
  longint expected_index;
  longint acked;
  longint last_ack_taken;
  bit nak_pending;
  bit nak_request;
  longint ack_last;
  longint ack_repeat_last;
  longint ack_queue_due[$];
  bit ack_queue_nak[$];
  longint ack_queue_index[$];
  longint ack_queue_last_due;
  bit ack_ready_nak[$];
  longint ack_ready_index[$];
  placed_ack_t placed_acks[$];

  // the acknowledge driven in the next cycle, and the one on the port now
  bit next_ack_valid;
  link_ack_t next_ack;
  bit next_ack_good;
  bit next_ack_nak;
  longint next_ack_index;
  bit ack_good;
  bit ack_nak;
  longint ack_index;

  // flits damaged on the wire, by index and copy
  longint corrupt_index[$];
  int corrupt_copy[$];
  string corrupt_event[$];
  int corrupt_hits;

  // the link flit of this cycle, and the flits as the port first sent them
  link_flit_t link_flit;
  longint tx_new;
  longint tx_copy_base;
  link_flit_t tx_copy[$];
  int tx_copies_seen[$];
  longint tx_send_cycle[$];
  longint tx_last_index;
  bit tx_seen;
  int tx_new_length;
  bit tx_replay_seen;
  longint tx_first_replay_cycle;
  longint tx_replayed;
  longint replay_quiet_until;

  // the replay copy that the port may send as a stomped tail, and those seen
  longint broken_copy_index = -1;
  int broken_copies_seen;
  bit flit_broken;

  function new(tb_context ctx);
    this.ctx = ctx;
    defaults();
    forget();
  endfunction

  // state lost with a reset of the port
  function void forget();
    credit_due.delete();
    ack_last = -1000;
    flits = 0;
    acked = 0;
    outstanding = 0;
    nak_request = 1'b0;
    stall_until = 0;
    expected_index = 0;
    nak_pending = 1'b0;
    ack_repeat_last = 0;
    corrupt_index.delete();
    corrupt_copy.delete();
    corrupt_event.delete();
    last_ack_taken = 0;
    ack_queue_due.delete();
    ack_queue_nak.delete();
    ack_queue_index.delete();
    ack_queue_last_due = 0;
    ack_ready_nak.delete();
    ack_ready_index.delete();
    tx_new = 0;
    tx_copy_base = 0;
    tx_copy.delete();
    tx_copies_seen.delete();
    tx_send_cycle.delete();
    tx_seen = 1'b0;
    tx_new_length = 0;
    replay_quiet_until = 0;
  endfunction

  // the acknowledge of the port is taken at the rising edge
  function void clock();
    ack_good = next_ack_good;
    ack_index = next_ack_index;
    ack_nak = next_ack_nak;
  endfunction

  // placed acknowledges replace the receiver's own in their cycle
  function void drive_placed_acks();
    while (placed_acks.size() > 0 && placed_acks[0].cycle <= ctx.cycle) begin
      ctx.error($sformatf("acknowledge placed for cycle %0d was not driven", placed_acks[0].cycle));
      void'(placed_acks.pop_front());
    end
    if (placed_acks.size() > 0 && placed_acks[0].cycle == ctx.cycle + 1) drive_placed_ack();
  endfunction

  function void defaults();
    credit_delay = 2;
    ack_delay = AckDelayDefault;
    ack_interval = 4;
    ack_damage_percent = 0;
    ack_drop_percent = 0;
    ack_block = 1'b0;
    ack_damage_all = 1'b0;
    ack_repeat = 1'b1;
    corrupt_permille = 0;
    stall_permille = 0;
    stall_max = 50;
    hold = 1'b0;
`ifdef RO_PROOF_SIZE
    // four replay slots would hold the link to one flit per loop
    ack_delay = 2;
    ack_interval = 1;
`endif
  endfunction

  function void queue_acknowledge(bit nak, longint index);
    // one channel, so a shorter delay set by a test never lets an acknowledge overtake another
    longint due = ctx.cycle + longint'(ack_delay);
    if (due < ack_queue_last_due) due = ack_queue_last_due;
    ack_queue_last_due = due;
    ack_queue_due.push_back(due);
    ack_queue_nak.push_back(nak);
    ack_queue_index.push_back(index);
  endfunction

  function bit corrupt_on_wire(longint index, int copy);
    foreach (corrupt_index[k]) begin
      if (corrupt_index[k] == index && corrupt_copy[k] == copy) begin
        if (corrupt_event[k] != "") sb.mark_event(corrupt_event[k]);
        corrupt_hits++;
        corrupt_index.delete(k);
        corrupt_copy.delete(k);
        corrupt_event.delete(k);
        return 1'b1;
      end
    end
    return corrupt_permille > 0 && int'($urandom_range(999, 0)) < corrupt_permille;
  endfunction

  // a new flit carries the next sequence number, a replayed one repeats an earlier flit
  function longint classify_flit(output bit replayed, output bit broken_copy);
    int ahead = int'(seq_t'(link_flit.seq - seq_t'(tx_new)));
    longint index;
    link_flit_t first;
    replayed = 1'b0;
    broken_copy = 1'b0;
    if (ahead == 0) begin
      if (tx_new + 1 - acked > longint'(REPLAY_DEPTH))
        ctx.error($sformatf(
                  "%0d flits unacknowledged, at most %0d", tx_new + 1 - acked, REPLAY_DEPTH));
      tx_copy.push_back(link_flit);
      tx_copies_seen.push_back(1);
      tx_send_cycle.push_back(ctx.cycle);
      tx_new++;
      return tx_new - 1;
    end
    index = tx_new - longint'(1 << SEQ_W) + longint'(ahead);
    if (ahead < (1 << SEQ_W) - REPLAY_DEPTH || index < tx_copy_base) begin
      ctx.error($sformatf(
                "link seq %0d is neither the next new flit %0d nor a recent one",
                link_flit.seq,
                seq_t'(tx_new)
                ));
      return -1;
    end
    replayed = 1'b1;
    first = tx_copy[index-tx_copy_base];
    tx_copies_seen[index-tx_copy_base]++;
    // an uncorrectable copy leaves as a stomped tail of zero data with the stored flow and head
    if (index == broken_copy_index && link_flit !== first && link_flit.data === '0 &&
        link_flit.tail && link_flit.stomp && link_flit.seq === first.seq &&
        link_flit.flow === first.flow && link_flit.head === first.head) begin
      broken_copy = 1'b1;
      broken_copies_seen++;
      sb.expected_count[CntEccUncorrectable]++;
      $display("%0d copy of seq %0d sent as a stomped tail", ctx.cycle, link_flit.seq);
    end else if (link_flit !== first) begin
      ctx.error($sformatf("replayed flit seq %0d differs from its first transmission", link_flit.seq
                ));
    end
    return index;
  endfunction

  // receiver side checks of one link flit, returns 1 for a flit that the receiver accepts
  function bit receive_flit(output bit replayed);
    bit damaged;
    int behind;
    longint index;
    link_flit = ctx.port.link_flit;

    // every flit slot returns its credit, accepted or not
    outstanding++;
    if (outstanding > LINK_CREDITS)
      ctx.error($sformatf("%0d flits held downstream, only %0d credits", outstanding, LINK_CREDITS
                ));
    credit_due.push_back(ctx.cycle + longint'(credit_delay));
    flits++;

    index = classify_flit(replayed, flit_broken);
    if (index < 0) return 1'b0;

    // after the previous flit: the next one, a replay start, or a jump over acknowledged flits
    if (tx_seen && index != tx_last_index + 1 && index > tx_last_index && index > acked)
      ctx.error(
           $sformatf(
           "seq %0d follows seq %0d over unacknowledged flits", link_flit.seq, seq_t'(tx_last_index)
           ));
    if (tx_seen && index < tx_last_index - longint'(REPLAY_DEPTH))
      ctx.error($sformatf("seq %0d is too far behind seq %0d", link_flit.seq, seq_t'(tx_last_index)
                ));
    tx_seen = 1'b1;
    tx_last_index = index;
    if (replayed) begin
      tx_replayed++;
      replay_quiet_until = ctx.cycle + ReplayQuietCycles;
      if (!tx_replay_seen) tx_first_replay_cycle = ctx.cycle;
      tx_replay_seen = 1'b1;
    end else begin
      note_new_flit();
    end

    damaged = corrupt_on_wire(index, tx_copies_seen[index-tx_copy_base]);
    if (link_flit.crc !== link_crc(link_flit))
      ctx.error($sformatf(
                "link crc %08h, expected %08h (seq %0d)",
                link_flit.crc,
                link_crc(
                    link_flit
                ),
                link_flit.seq
                ));

    // the receiver's rules
    behind = int'(seq_t'(seq_t'(expected_index) - link_flit.seq));
    if (damaged) begin
      replay_quiet_until = ctx.cycle + ReplayQuietCycles;
      if (!nak_pending) queue_acknowledge(1'b1, expected_index);
      nak_pending = 1'b1;
      return 1'b0;
    end
    if (behind == 0) begin
      expected_index++;
      nak_pending = 1'b0;
      queue_acknowledge(1'b0, expected_index - 1);
      return 1'b1;
    end
    replay_quiet_until = ctx.cycle + ReplayQuietCycles;
    if (behind > (1 << SEQ_W) - REPLAY_DEPTH) begin
      if (!nak_pending) queue_acknowledge(1'b1, expected_index);
      nak_pending = 1'b1;
    end else if (behind <= REPLAY_DEPTH) begin
      if (expected_index > 0) queue_acknowledge(1'b0, expected_index - 1);
    end else begin
      ctx.error(
           $sformatf(
           "seq %0d with a good crc while seq %0d is expected", link_flit.seq,
               seq_t'(expected_index)));
    end
    return 1'b0;
  endfunction

  // the port uncounts a packet from its flow when its tail is first read, replays do not count
  function void note_new_flit();
    tx_new_length++;
    if (link_flit.tail) begin
      sb.note_sent(int'(link_flit.flow), tx_new_length);
      tx_new_length = 0;
    end
    while (tx_copy_base < acked - longint'(REPLAY_DEPTH)) begin
      void'(tx_copy.pop_front());
      void'(tx_copies_seen.pop_front());
      void'(tx_send_cycle.pop_front());
      tx_copy_base++;
    end
  endfunction

  // credits and acknowledges driven in this cycle
  function void account_inputs();
    if (!ctx.port.rst_n) return;
    outstanding -= int'(ctx.port.link_credit_return);
    if (ctx.port.link_credit_return != 0) begin
      sb.note_return(int'(ctx.port.link_credit_return));
    end
    // an ACK covers its own flit, a NAK only the flits before it
    if (ctx.port.ack_valid && ack_good && ack_index + (ack_nak ? 0 : 1) > acked) begin
      acked = ack_index + (ack_nak ? 0 : 1);
      last_ack_taken = ctx.cycle;
      sb.note_acked(acked);
    end
  endfunction

  function void step();
    longint next = ctx.cycle + 1;
    int credits = 0;
    next_credit = '0;
    next_ack_valid = 1'b0;
    next_ack = '0;
    next_ack_good = 1'b0;
    next_ack_index = 0;
    next_ack_nak = 1'b0;
    if (!ctx.port.rst_n || ctx.since_reset <= ResetQuietCycles) return;

    // credits
    if (!hold && next >= stall_until) begin
      if (stall_permille > 0 && int'($urandom_range(999, 0)) < stall_permille) begin
        stall_until = next + longint'(random_range(1, stall_max));
      end else begin
        while (credit_due.size() > 0 && credit_due[0] <= next && credits < 3) begin
          void'(credit_due.pop_front());
          credits++;
        end
      end
    end
    next_credit = CREDIT_RETURN_W'(unsigned'(credits));

    // acknowledges in the order they were queued, ACKs that are due merged into one
    if (nak_request && tx_new > acked) begin
      nak_request = 1'b0;
      queue_acknowledge(1'b1, tx_new - 1);
      // an ACK already on its way may cover the flit and make the NAK a stale one
      sb.count_known[CntReplay] = 1'b0;
    end
    // the last ACK is repeated while the port has not taken it, so a lost one costs no timeout
    if (ack_repeat && expected_index > acked && ack_queue_due.size() == 0 &&
        ack_ready_nak.size() == 0 && !nak_pending && next - ack_repeat_last >= AckRepeatCycles
        ) begin
      queue_acknowledge(1'b0, expected_index - 1);
      ack_repeat_last = next;
    end
    while (ack_queue_due.size() > 0 && ack_queue_due[0] <= next) begin
      void'(ack_queue_due.pop_front());
      ack_ready_nak.push_back(ack_queue_nak.pop_front());
      ack_ready_index.push_back(ack_queue_index.pop_front());
    end
    if (ack_ready_nak.size() == 0) return;
    if (ack_ready_nak[0]) begin
      next_ack_nak   = 1'b1;
      next_ack_index = ack_ready_index.pop_front();
      void'(ack_ready_nak.pop_front());
    end else if (next - ack_last >= longint'(ack_interval)) begin
      next_ack_nak = 1'b0;
      while (ack_ready_nak.size() > 0 && !ack_ready_nak[0]) begin
        next_ack_index = ack_ready_index.pop_front();
        void'(ack_ready_nak.pop_front());
      end
    end else begin
      return;
    end
    ack_last = next;
    next_ack.nak = next_ack_nak;
    next_ack.seq = seq_t'(next_ack_index);
    next_ack.check = ack_check(next_ack_nak, next_ack.seq);
    if (ack_block || chance(ack_drop_percent)) begin
      lost_acknowledge(next_ack_nak);
      return;
    end
    next_ack_valid = 1'b1;
    if (ack_damage_all || chance(ack_damage_percent)) begin
      next_ack.check ^= ACK_CHECK_W'(1'b1) << $urandom_range(ACK_CHECK_W - 1, 0);
      sb.expected_count[CntAckDamaged]++;
      lost_acknowledge(next_ack_nak);
    end else begin
      next_ack_good = 1'b1;
      if (next_ack_nak) begin
        sb.expected_count[CntNak]++;
        if (replay_counts_exact) sb.expected_count[CntReplay]++;
      end
    end
  endfunction

  // a lost NAK, or a lost last ACK that is not repeated, leaves the port to its replay timer
  // the ACK repeat comes too late for a replay timeout near its reset value
  function void lost_acknowledge(bit nak);
    if (replay_counts_exact) return;
    sb.count_known[CntReplay] = 1'b0;
    sb.count_known[CntReplayTimeout] = 1'b0;
  endfunction

  function void corrupt(longint index, int copy, string event_name);
    corrupt_index.push_back(index);
    corrupt_copy.push_back(copy);
    corrupt_event.push_back(event_name);
  endfunction

  local function void drive_placed_ack();
    placed_ack_t placed = placed_acks.pop_front();
    next_ack_valid = 1'b1;
    next_ack.nak = placed.nak;
    next_ack.seq = placed.seq;
    next_ack.check = ack_check(placed.nak, placed.seq);
    next_ack_nak = placed.nak;
    next_ack_index = placed.index;
    next_ack_good = placed.taken && !placed.damaged;
    if (placed.damaged) begin
      next_ack.check ^= ACK_CHECK_W'(1);
      sb.expected_count[CntAckDamaged]++;
    end else if (placed.nak) begin
      sb.expected_count[CntNak]++;
    end
  endfunction

  // an ACK (nak 0) or NAK of the flit with the given index, accepted by the port
  function void place_ack(longint at, bit nak, longint index);
    placed_ack_t placed;
    placed.cycle = at;
    placed.nak = nak;
    placed.seq = seq_t'(index);
    placed.index = index;
    placed.taken = 1'b1;
    placed.damaged = 1'b0;
    placed_acks.push_back(placed);
  endfunction

  // a NAK of a number outside o .. n, counted and logged but ignored, or a damaged acknowledge
  function void place_stray_ack(longint at, seq_t seq, bit damaged);
    placed_ack_t placed;
    placed.cycle = at;
    placed.nak = 1'b1;
    placed.seq = seq;
    placed.index = 0;
    placed.taken = 1'b0;
    placed.damaged = damaged;
    placed_acks.push_back(placed);
  endfunction

  function seq_t stray_seq();
    return seq_t'(tx_new + 1 + longint'($urandom_range(REPLAY_DEPTH - 1, 0)));
  endfunction

endclass
