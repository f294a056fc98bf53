localparam int PickWindow = 64;

// crossbar model
class tb_xbar;
  tb_context ctx;
  tb_scoreboard sb;

  // knobs
  bit obey_xoff = 1'b1;
  bit pick_emptiest;
  int gap_percent;

  // packets queued by the tests, and the one being sent
  tb_packet pending[$];
  int flow_pending[NUM_FLOWS];
  tb_packet current;
  int position;
  int serial;
  longint transfers;
  longint head_transfer_cycle;

  // the source stops before flit pause_index of packet pause_serial
  int pause_serial = -1;
  int pause_index;

  // xbar_xoff of the last cycles, index 0 the current one
  logic [NUM_FLOWS-1:0] xoff_history[HistoryDepth+1];

  // presentation in the next cycle
  bit next_valid;
  xbar_flit_t next_flit;

  function new(tb_context ctx);
    this.ctx = ctx;
    foreach (xoff_history[k]) xoff_history[k] = '0;
    next_flit = '0;
  endfunction

  function bit quiet();
    return pending.size() == 0 && current == null;
  endfunction

  // the packets queued and not yet started are dropped, as by a reset of the source
  function void flush();
    pending.delete();
    for (int f = 0; f < NUM_FLOWS; f++) flow_pending[f] = 0;
  endfunction

  function void note_xoff(logic [NUM_FLOWS-1:0] xoff);
    for (int k = HistoryDepth; k > 0; k--) xoff_history[k] = xoff_history[k-1];
    xoff_history[0] = xoff;
  endfunction

  function tb_packet new_packet(int flow, int length);
    tb_packet packet = new();
    packet.flow   = flow;
    packet.serial = serial++;
    for (int i = 0; i < length; i++) packet.data.push_back(random_data());
    return packet;
  endfunction

  function void queue_packet(tb_packet packet);
    pending.push_back(packet);
    if (packet.has_head) flow_pending[packet.flow]++;
  endfunction

  function void send(int flow, int length);
    queue_packet(new_packet(flow, length));
  endfunction

  // crossbar flit of a packet
  function xbar_flit_t make_flit(tb_packet packet, int index);
    xbar_flit_t flit;
    flit.data   = packet.data[index];
    flit.head   = packet.has_head && index == 0;
    flit.tail   = packet.has_tail && index == packet.data.size() - 1;
    flit.flow   = flit.head ? flow_t'(packet.flow) : flow_t'($urandom);
    flit.parity = even_parity(flit.data);
    if (index == packet.bad_parity_flit) begin
      packet.bad_parity_lane = NUM_WORDS'(1'b1) << $urandom_range(NUM_WORDS - 1, 0);
      flit.parity ^= packet.bad_parity_lane;
    end
    if (packet.bad_parity_lanes.exists(index)) flit.parity ^= packet.bad_parity_lanes[index];
    return flit;
  endfunction

  // the first packet that may go, or the one of the flow holding the fewest flits
  function tb_packet pick_packet();
    bit seen[int];
    int chosen = NoPacket;
    longint fewest = 0;
    tb_packet packet;
    for (int i = 0; i < pending.size() && i < PickWindow; i++) begin
      packet = pending[i];
      if (!packet.has_head) begin
        if (i == 0) chosen = 0;
        break;
      end
      if (seen.exists(packet.flow)) continue;
      seen[packet.flow] = 1'b1;
      if (obey_xoff && xoff_history[XOFF_LAG-1][packet.flow]) continue;
      if (chosen == NoPacket || sb.held_flits(packet.flow) < fewest) begin
        chosen = i;
        fewest = sb.held_flits(packet.flow);
      end
      if (!pick_emptiest) break;
    end
    if (chosen == NoPacket) return null;
    packet = pending[chosen];
    pending.delete(chosen);
    if (packet.has_head) flow_pending[packet.flow]--;
    return packet;
  endfunction

  function void step();
    bit transfer = ctx.port.rst_n && ctx.port.xbar_valid && ctx.port.xbar_ready;

    // discard rule of a head first presented in this cycle
    if (ctx.port.xbar_valid && current != null && position == 0 && current.first_cycle == ctx.cycle
        && current.has_head) begin
      bit all_high = 1'b1;
      for (int k = 0; k <= XOFF_LAG; k++) all_high &= xoff_history[k][current.flow];
      current.predicted_discard = all_high;
      if (all_high && current.picked_obeying)
        ctx.error($sformatf(
                  "crossbar presented a head of flow %0d against its xoff", current.flow));
    end

    if (ctx.verbose && (ctx.port.xbar_valid || transfers == 0))
      $display(
          "%0d xbar valid %0b ready %0b head %0b tail %0b flow %0d",
          ctx.cycle,
          ctx.port.xbar_valid,
          ctx.port.xbar_ready,
          ctx.port.xbar_flit.head,
          ctx.port.xbar_flit.tail,
          ctx.port.xbar_flit.flow
      );
    if (transfer) begin
      transfers++;
      if (ctx.port.xbar_flit.head) head_transfer_cycle = ctx.cycle;
      sb.intake_flit(current, position, ctx.port.xbar_flit);
      position++;
      if (position == current.data.size()) current = null;
    end

    // presentation in the next cycle
    if (ctx.port.xbar_valid && !transfer) begin
      next_valid = 1'b1;
      next_flit  = ctx.port.xbar_flit;
    end else begin
      next_valid = 1'b0;
      next_flit = ctx.port.xbar_flit;
      next_flit.head = 1'($urandom);
      next_flit.tail = 1'($urandom);
      if (!chance(gap_percent) && !paused()) begin
        if (current == null) begin
          current = pick_packet();
          if (current != null) begin
            position = 0;
            current.first_cycle = ctx.cycle + 1;
            current.picked_obeying = obey_xoff;
          end
        end
        if (current != null) begin
          next_valid = 1'b1;
          next_flit  = make_flit(current, position);
        end
      end
    end
  endfunction

  function bit paused();
    return current != null && current.serial == pause_serial &&
        position == pause_index;
  endfunction

endclass
