`timescale 1ns / 1ps

// the class members are used by the testbench module, which the lint of this file does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package ro_tb_pkg;
  import ro_pkg::*;

  typedef logic [DATA_W-1:0] data_t;

  localparam int LinkMessageW = $bits(link_flit_t) - CRC_W;
  localparam int AckMessageW = 1 + SEQ_W;
  localparam logic [CRC_W-1:0] LinkCrcPoly = 32'h1EDC6F41;
  localparam logic [ACK_CHECK_W-1:0] AckCheckPoly = 8'h07;

  // register map
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegMaxPktLen = 16'h0024;
  localparam logic [15:0] RegStallLimit = 16'h0028;
  localparam logic [15:0] RegReplayTimeout = 16'h002C;
  localparam logic [15:0] RegScrubInterval = 16'h0030;
  localparam logic [15:0] RegNakLimit = 16'h0034;
  localparam logic [15:0] RegErrlogEntry = 16'h0040;
  localparam logic [15:0] RegErrlogPop = 16'h0044;
  localparam logic [15:0] RegErrlogCtrl = 16'h0048;
  localparam logic [15:0] RegCounterBase = 16'h0100;
  localparam logic [15:0] RegQuantumBase = 16'h1000;
  localparam logic [15:0] RegCapBase = 16'h2000;
  localparam logic [15:0] RegQuarantineFlow = 16'h0050;
  localparam logic [15:0] RegQuarantineRelease = 16'h0054;
  localparam logic [31:0] IdValue = 32'h524F_0100;

  // counter indices, in the order of tm_events_t
  localparam int CntFlitIn = 0;
  localparam int CntPktIn = 1;
  localparam int CntFlitSent = 2;
  localparam int CntPktSent = 3;
  localparam int CntStompSent = 4;
  localparam int CntDiscardXoff = 5;
  localparam int CntDiscardHeadless = 6;
  localparam int CntDiscardNospace = 8;
  localparam int CntParityError = 9;
  localparam int CntOverlength = 10;
  localparam int CntMissingTail = 11;
  localparam int CntEccCorrected = 12;
  localparam int CntEccUncorrectable = 13;
  localparam int CntStallTimeout = 15;
  localparam int CntReplay = 16;
  localparam int CntNak = 17;
  localparam int CntAckDamaged = 18;
  localparam int CntReplayTimeout = 19;

  // testbench timing and markers
  localparam realtime EdgeSkew = 0.3ns;
  localparam int ResetQuietCycles = 3;
  localparam int NoPacket = -1;
  localparam logic [3:0] FullStrobe = 4'b1111;

  // a buffer RAM word: data, then one SECDED check byte per 64-bit word
  localparam int RamWordW = DATA_W + NUM_WORDS * ECC_W;
  localparam int CodeBits = WORD_W + ECC_W;

  // position in the RAM word of bit b (0 to 71) of the code word that protects data word w
  function automatic int code_bit(int word_index, int position);
    if (position < WORD_W) return WORD_W * word_index + position;
    return DATA_W + ECC_W * word_index + position - WORD_W;
  endfunction

  function automatic logic [15:0] counter_addr(int index);
    return RegCounterBase + 16'(unsigned'(4 * index));
  endfunction

  function automatic logic [15:0] quantum_addr(int flow);
    return RegQuantumBase + 16'(unsigned'(4 * flow));
  endfunction

  function automatic logic [15:0] cap_addr(int flow);
    return RegCapBase + 16'(unsigned'(4 * flow));
  endfunction

  // random draws come from the calling thread, so a component keeps the draw order of its caller
  function automatic logic [31:0] word(int value);
    return unsigned'(value);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic int random_range(int low, int high);
    return (high <= low) ? low : low + int'($urandom_range(unsigned'(high - low), 0));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  function automatic logic [CRC_W-1:0] link_crc(link_flit_t flit);
    logic [LinkMessageW-1:0] message;
    logic [CRC_W-1:0] crc;
    logic feedback;
    message = flit[$bits(link_flit_t)-1:CRC_W];
    crc = '1;
    for (int i = LinkMessageW - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ message[i];
      crc = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? LinkCrcPoly : '0);
    end
    return crc;
  endfunction

  function automatic logic [ACK_CHECK_W-1:0] ack_check(logic nak, seq_t seq);
    logic [AckMessageW-1:0] message;
    logic [ACK_CHECK_W-1:0] crc;
    logic feedback;
    message = {nak, seq};
    crc = '0;
    for (int i = AckMessageW - 1; i >= 0; i--) begin
      feedback = crc[ACK_CHECK_W-1] ^ message[i];
      crc = {crc[ACK_CHECK_W-2:0], 1'b0} ^ (feedback ? AckCheckPoly : '0);
    end
    return crc;
  endfunction

  function automatic logic [NUM_WORDS-1:0] even_parity(data_t data);
    logic [NUM_WORDS-1:0] parity;
    for (int k = 0; k < NUM_WORDS; k++) parity[k] = ^data[WORD_W*k+:WORD_W];
    return parity;
  endfunction

  // a packet as the crossbar sends it
  class tb_packet;
    int flow;
    int serial;
    data_t data[$];
    bit has_head = 1'b1;
    bit has_tail = 1'b1;
    int bad_parity_flit = -1;
    logic [NUM_WORDS-1:0] bad_parity_lane;
    // flits with wrong parity on chosen lanes, by flit index
    logic [NUM_WORDS-1:0] bad_parity_lanes[int];
    bit predicted_discard;
    bit picked_obeying;
    longint first_cycle = -1;
  endclass

  // a packet as the link must carry it
  class tb_expect;
    int flow;
    int serial;
    longint head_cycle;
    data_t data[$];
    bit stomp[$];
    longint arrival[$];
    bit complete;
    // ended by a missing tail, so its last flit is the added stomp flit
    bit repaired;
    // a parity error leaves the flits from here on open: stomp may be set and the packet may end early
    int loose_from = -1;
    longint overlength_cycle = -1;
  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
