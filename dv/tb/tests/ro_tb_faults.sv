localparam int RamBitW = $clog2(RamWordW);

// fault injection through the bank RAM models, an entry's fault lasts until it is written again
bit flipped_entries[int];
int flips_done;
int picked_entries[$];

// the buffer entry that takes a watched flit, seen on the bank RAM ports before the write edge
data_t watch_data;
bit watch_armed;
int watch_entry;

always @(negedge clk) begin
  if (started && watch_armed) begin
    watch_bank(0, dut.u_fbuf.g_bank[0].u_ram.ce, dut.u_fbuf.g_bank[0].u_ram.we,
               int'(dut.u_fbuf.g_bank[0].u_ram.addr),
               dut.u_fbuf.g_bank[0].u_ram.wdata[DATA_W-1:0]);
    watch_bank(1, dut.u_fbuf.g_bank[1].u_ram.ce, dut.u_fbuf.g_bank[1].u_ram.we,
               int'(dut.u_fbuf.g_bank[1].u_ram.addr),
               dut.u_fbuf.g_bank[1].u_ram.wdata[DATA_W-1:0]);
    watch_bank(2, dut.u_fbuf.g_bank[2].u_ram.ce, dut.u_fbuf.g_bank[2].u_ram.we,
               int'(dut.u_fbuf.g_bank[2].u_ram.addr),
               dut.u_fbuf.g_bank[2].u_ram.wdata[DATA_W-1:0]);
    watch_bank(3, dut.u_fbuf.g_bank[3].u_ram.ce, dut.u_fbuf.g_bank[3].u_ram.we,
               int'(dut.u_fbuf.g_bank[3].u_ram.addr),
               dut.u_fbuf.g_bank[3].u_ram.wdata[DATA_W-1:0]);
  end
end

function automatic void flip_ram_bit(int entry, int bit_index);
  int index = entry % BANK_DEPTH;
  case (entry / BANK_DEPTH)
    0: dut.u_fbuf.g_bank[0].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    1: dut.u_fbuf.g_bank[1].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    2: dut.u_fbuf.g_bank[2].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
    default: dut.u_fbuf.g_bank[3].u_ram.flip_bit(BANK_ADDR_W'(index), RamBitW'(bit_index));
  endcase
endfunction

// the replay data sits in one RAM with the same fault hook, one slot per sequence number modulo
// the window; a copy's fault lasts until the slot is written again. The bits are taken from the
// second 64-bit data word, so two of them make that word uncorrectable.
function automatic void flip_replay_bit(longint index, int bit_index);
  dut.u_egress.u_replay_data.flip_bit(int'(index % REPLAY_DEPTH), 8'(64 + bit_index));
endfunction

// two faults in one code word would be uncorrectable, so each entry is hit once
function automatic int pick_entry();
  int entry;
  if (flipped_entries.num() >= BUF_FLITS) flipped_entries.delete();
  do entry = random_range(0, BUF_FLITS - 1); while (flipped_entries.exists(entry));
  flipped_entries[entry] = 1'b1;
  picked_entries.push_back(entry);
  return entry;
endfunction

// The testbench numbers an entry with its bank on top. A logged buffer address may also put the
// bank below the index, because the specification does not place the bank in it.
function automatic int bank_low_address(int entry);
  return (entry % BANK_DEPTH) * NUM_BANKS + entry / BANK_DEPTH;
endfunction

function automatic bit address_of_entry(int address, int entry);
  return address == entry || address == bank_low_address(entry);
endfunction

function automatic void inject_single();
  int entry = pick_entry();
  if (ctx.verbose) $display("%0d single-bit fault in entry %0d", ctx.cycle, entry);
  flip_ram_bit(entry, code_bit(random_range(0, NUM_WORDS - 1), random_range(0, CodeBits - 1)));
  flips_done++;
endfunction

// two bits of one code word in the entry
function automatic void flip_two_bits(int entry);
  int word_index = random_range(0, NUM_WORDS - 1);
  int first = random_range(0, CodeBits - 1);
  int second = (first + random_range(1, CodeBits - 1)) % CodeBits;
  flip_ram_bit(entry, code_bit(word_index, first));
  flip_ram_bit(entry, code_bit(word_index, second));
  flips_done++;
  sb.model.note_double_fault();
endfunction

function automatic void inject_double();
  int entry = pick_entry();
  if (ctx.verbose) $display("%0d double-bit fault in entry %0d", ctx.cycle, entry);
  flip_two_bits(entry);
endfunction

function automatic void damage_entry(int entry);
  $display("%0d double-bit fault in entry %0d", ctx.cycle, entry);
  flip_two_bits(entry);
endfunction

function automatic void watch_bank(int bank, logic enable, logic write, int index, data_t data);
  if (!watch_armed || !enable || !write || data !== watch_data) return;
  watch_entry = bank * BANK_DEPTH + index;
  watch_armed = 1'b0;
endfunction
