Runoff-TM interface specification
=================================

Runoff-TM (top module ``ro_tm``) is the egress traffic manager of one switch output port.
Flits from the crossbar are stored in a shared buffer of ``BUF_FLITS`` entries and queued per flow.
An Eligibility-Based Round Robin (EBRR) scheduler picks one packet at a time, and the packet's flits
leave on the link with a sequence number and a CRC.
This document specifies what is seen at the ports and registers. It is the reference for the
testbench and the transaction-level model. The algorithm is the one of "Eligibility-Based Round
Robin for fair and efficient packet scheduling in wormhole switching networks", section 3 (Figure 3).

Parameters
----------

All sizes come from the package ``ro_pkg``. The proof size is selected with the macro
``RO_PROOF_SIZE``.

.. list-table::
   :header-rows: 1

   * - Name
     - Full size
     - Proof size
     - Meaning
   * - ``NUM_FLOWS``
     - 512
     - 4
     - flows (flow ID width ``FLOW_W``: 9 and 2)
   * - ``BUF_FLITS``
     - 1,024
     - 16
     - buffer entries, four banks
   * - ``NUM_LISTS`` (q)
     - 8
     - 4
     - active lists
   * - ``MAX_PKT_LEN`` (L)
     - 128
     - 4
     - longest packet in flits
   * - ``QUANTUM_MIN`` .. ``QUANTUM_MAX``
     - 19 .. 4,095
     - 2 .. 7
     - valid quanta, ceil(L/(q-1)) and 2^QUANTUM_W - 1
   * - ``RC_W``
     - 16
     - 5
     - width of the round counter and of every EC
   * - ``LINK_CREDITS``
     - 64
     - 4
     - downstream buffer credits
   * - ``REPLAY_DEPTH``
     - 64
     - 4
     - most unacknowledged flits
   * - ``SEQ_W``
     - 8
     - 4
     - sequence number width
   * - ``XOFF_LAG``
     - 2
     - 2
     - crossbar reaction time to ``xbar_xoff``, in cycles

The data path is 256 bits wide at both sizes.

Ports
-----

Every port is synchronous to ``clk``. Structured ports use the packed types of ``ro_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 2.5 ns target
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, also APB ``PRESETn``
   * - ``xbar_valid``
     - in
     - 1
     - crossbar flit valid
   * - ``xbar_flit``
     - in
     - ``xbar_flit_t``
     - ``data[255:0]``, ``parity[3:0]``, ``head``, ``tail``, ``flow``
   * - ``xbar_ready``
     - out
     - 1
     - the port takes the flit (a register)
   * - ``xbar_xoff``
     - out
     - ``NUM_FLOWS``
     - per flow, high while the flow holds at least its own cap (a register)
   * - ``link_valid``
     - out
     - 1
     - a flit is on the link this cycle
   * - ``link_flit``
     - out
     - ``link_flit_t``
     - ``data``, ``flow``, ``head``, ``tail``, ``stomp``, ``seq``, ``crc``
   * - ``link_credit_return``
     - in
     - 2
     - credits returned this cycle, 0 to 3
   * - ``ack_valid``
     - in
     - 1
     - an acknowledge is present
   * - ``ack``
     - in
     - ``link_ack_t``
     - ``nak``, ``seq``, ``check[7:0]``
   * - ``paddr`` .. ``pslverr``
     - in/out
     - APB4
     - ``paddr[15:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``,
       ``pprot[2:0]``, ``prdata[31:0]``, ``pready``, ``pslverr``
   * - ``irq``
     - out
     - 1
     - level interrupt (a register)

Clock and reset
---------------

``rst_n`` clears the port at once and is released through a two-stage synchronizer. While
``rst_n`` is low and in the two cycles after it rises, ``xbar_ready``, ``link_valid``,
``xbar_xoff``, ``pready`` and ``irq`` are low. ``link_credit_return`` and ``ack_valid`` are
ignored while ``rst_n`` is low and in the cycle after it rises. No table needs an initialization
pass, so ``xbar_ready`` can be high from the third rising edge after ``rst_n`` rises and an APB
access can complete from then on.

A reset in mid-traffic discards every stored packet, the open packet, the scheduler state, all
counters, the error log and every register value (registers return to their reset values). The
link partner must be reset with the port. After reset the link starts again with sequence number 0
and ``LINK_CREDITS`` credits. The crossbar is not assumed to be reset. Flits of a packet that it
was sending are head-less when they arrive after the reset and are discarded (see "Head-less
flits").

Crossbar interface
------------------

A flit is transferred in every cycle in which ``xbar_valid`` and ``xbar_ready`` are both high.
Once ``xbar_valid`` is high it must stay high, with the flit unchanged, until the transfer. Packets
are contiguous: after a head only flits of that packet are sent until its tail, and ``head`` and
``tail`` are both set on a 1-flit packet. ``flow`` must be valid on the head and is ignored on
other flits. ``parity[k]`` is even parity over ``data[64k+63:64k]`` (the XOR of the 64 data bits
and the parity bit is 0).

``xbar_ready`` is a register and never depends on the flit presented in the same cycle. It is high
when at least ``MAX_PKT_LEN`` entries (the parameter, not the register) are free once every
transferred flit is stored, or when a packet is open and the port owes fewer than two buffer writes.
A packet whose rest is being discarded counts as open. A head is therefore accepted only with room
for the longest packet, and the flits of an open packet always find space. The port owes a second
write after a missing tail (the added stomp flit, see "Errors") and while a write is held back
because every free entry is in the bank being read. In both cases ``xbar_ready`` is low for as long
as two writes are owed, and a write is held back for at most ``BANK_DEPTH`` cycles in a row. An
entry counts as free from the cycle after the read of its flit (the read is 3 cycles before the flit
leaves on the link). ``xbar_ready`` in cycle t counts the entries read up to cycle t-2, so a single
read in cycle r that frees the ``MAX_PKT_LEN``-th entry raises ``xbar_ready`` in r+2. The room check
for a head after a missing tail is made in its transfer cycle t and counts the entries read up to
t-1.

``xbar_xoff[f]`` is high while flow ``f`` holds at least CAP[f] flits in the buffer. A flow's count
grows by the packet's stored length once its tail is transferred (for an over-length packet, the
flit stored as its tail), or the head that ends it with a missing tail. It shrinks by the packet's
sent length when its tail is read for the link, and by the flits of an ended packet that the port
frees without sending. A tail transferred in cycle t is counted in ``xbar_xoff`` from cycle t+3 at
the latest, also when its buffer write is held back, and a tail that leaves on the link in cycle u
is uncounted from cycle u at the latest. Flits freed without sending are uncounted from the third
cycle after the last of them is freed at the latest. The reference model does not compare
``xbar_xoff`` of such a flow from the read that ends the packet until four cycles after the latest
free it allows (see "Reference model" in the verification document), so it accepts this bound
without checking it.

Every flow has its own cap in the CAP window (see "Registers"), ``BUF_FLITS`` after reset, so a
flow is held back only when it holds the whole buffer. A cap written by an access with ``pready``
high in cycle w is used for ``xbar_xoff[f]`` from cycle w+2 on, and the old cap up to cycle w+1.
The write itself discards nothing. A cap lowered to or below the flow's count raises
``xbar_xoff[f]`` in cycle w+2, and the flow's stored packets and its open packet are kept and sent
as usual. A cap raised above the count lowers ``xbar_xoff[f]`` in cycle w+2. A cap of 0 keeps
``xbar_xoff[f]`` high, so every head of flow ``f`` first presented from cycle w+2+``XOFF_LAG`` on
is discarded by the rule below.

The crossbar reacts to ``xbar_xoff`` within ``XOFF_LAG`` cycles: it does not start presenting a head
of flow ``f`` in cycle p if ``xbar_xoff[f]`` was high in cycle p - ``XOFF_LAG``. A head is presented
first in the cycle in which ``xbar_valid`` rises with it, or in the cycle after the previous
transfer. The port discards a head, with all flits of its packet, only if ``xbar_xoff`` of its flow
was high in every cycle from p - ``XOFF_LAG`` to p, where p is the cycle in which that head was
first presented. A crossbar that obeys ``xbar_xoff`` therefore never loses a packet, however long
``xbar_ready`` holds the head. A flow can exceed its cap by at most (``XOFF_LAG`` + 4) x
``MAX_PKT_LEN`` flits, except after its cap was lowered below its count, when the flits already
stored and the packets accepted before the rule applies to them stay above the new cap.

Link interface
--------------

A flit is on the link in every cycle with ``link_valid`` high. Every flit of a packet carries the
packet's flow, ``head`` is set on the first and ``tail`` on the last. A packet ended by an error
has ``tail`` and ``stomp`` set on its last flit, and the receiver discards the whole packet.
When ``link_valid`` is low the other fields are zero.

The link layer is go-back-N. The port keeps a copy of every flit that it has sent and that the
receiver has not acknowledged, and resends them in order from a sequence number given by a NAK or
by the replay timer. Flits read from the buffer for their first transmission are called new flits
below, and resent ones replayed flits.

Sequence numbers. The first new flit after reset has ``seq`` 0 and each further new flit the next
number modulo 2^``SEQ_W``. A replayed flit is identical to its first transmission (``data``,
``flow``, ``head``, ``tail``, ``stomp``, ``seq`` and ``crc``), apart from the damaged copy described
under "Replay". Serial order is used for every
comparison of sequence numbers, and 2^``SEQ_W`` is at least twice ``REPLAY_DEPTH`` at both sizes.

CRC. ``crc`` is a 32-bit CRC with polynomial 0x1EDC6F41 and initial value 0xFFFFFFFF, without
reflection and without a final inversion. The message is the concatenation
{``data``, ``flow``, ``head``, ``tail``, ``stomp``, ``seq``}, which is the packed ``link_flit_t``
without its ``crc`` field, taken from its most significant bit. For each message bit b the register
is updated as: feedback = crc[31] XOR b, crc = (crc << 1) XOR (feedback ? 0x1EDC6F41 : 0).

Credits. The port holds ``LINK_CREDITS`` credits after reset. Every flit put on the link, new or
replayed, uses one, and ``link_credit_return`` returns 0 to 3 in a cycle. A credit returned in
cycle t can be used by a flit that leaves in cycle t+5 at the latest. The partner never holds more
than ``LINK_CREDITS`` credits' worth of flits, so the returns never bring the count above
``LINK_CREDITS``.

Window. At most ``REPLAY_DEPTH`` flits are unacknowledged, counting the flits already read from
the buffer that have not reached the link yet. A flit acknowledged in cycle t frees its slot for a
flit that leaves in cycle t+5 at the latest.

Latency. A head transferred in cycle t at an idle port (no packet in service, nothing queued, no
replay running,
credits and window available) is on the link in cycle t+6. After the first flit of a packet, a flit
leaves in every cycle while the flit has arrived, credits and window are available and no replay
runs. A flit of an open packet transferred in cycle t can leave in
cycle t+5 at the earliest (cut-through).

Acknowledges
~~~~~~~~~~~~

``check`` is a CRC-8 with polynomial 0x07, initial value 0, no reflection and no final inversion,
over {``nak``, ``seq``} from its most significant bit. An acknowledge with a wrong ``check`` is
dropped, counted (``ack_damaged``) and logged. The others are taken as follows, where the oldest
unacknowledged flit is o and the next new flit will get n. A flit gets its sequence number when it
reaches the link, so flits read from the buffer that have not left yet are not counted in o .. n-1.
A flit on the link in the cycle of the acknowledge is counted in o .. n-1.

.. list-table::
   :header-rows: 1

   * - Acknowledge
     - Accepted when
     - Effect
   * - ACK s (``nak`` = 0)
     - s lies in o .. n-1
     - every flit up to and including s is acknowledged
   * - NAK s (``nak`` = 1)
     - s lies in o .. n
     - every flit before s is acknowledged, and a replay from s starts unless s = n

Any other acknowledge is ignored. An ACK of o-1 repeats the last one and is expected. Every NAK
with a correct ``check`` is counted (``nak``) and logged (type 11, ``seq`` in the information
field), accepted or not. The port logs at most one link error a cycle, in the order NAK limit,
NAK, timer expiry, damaged acknowledge, and an event that loses this choice is only counted.

Replay
~~~~~~

A replay starts in the cycle t in which a NAK is accepted (the cycle it is on the port) or the
replay timer expires. From cycle t+1 no new flit is read from the buffer until the replay ends. Up
to three new flits that were read before t+1 still leave, with the next sequence numbers, and then
the flits from the replay's sequence number up to n-1 are resent in order. A replay ends in the
cycle in which its last flit is read. The first replayed flit leaves in cycle t+6 at the
latest while a credit is available. A replayed flit waits for a credit like a new one, so a replay
with no credits pauses and resumes as credits return. The window does not limit a replay, because
every flit it resends already holds a slot. New flits follow the last replayed flit without a gap
when credits and window allow.

The replay timer counts the cycles in which at least one flit that has been on the link (from the
cycle in which it is on the link) is unacknowledged, no replay runs and no acknowledge is accepted.
It restarts from 0 in every other cycle. A replay from o starts in the cycle in which the timer has
reached ``REPLAY_TIMEOUT`` or more (a smaller value written while the timer runs takes effect at
once), and it is counted (``replay_timeout``) and logged (type 12, o in the information field). A
``REPLAY_TIMEOUT`` of 0 turns the timer off and holds it at 0. Any other value is at least 64, the
longest time from a flit leaving to its ACK reaching the port, and a write of 1 to 63 is refused. A
shorter timeout would resend flits that are still being acknowledged, and with a low ``NAK_LIMIT``
such replays could declare a healthy link broken. The reset value of 96 bounds the recovery when a
damaged flit and its NAK are both lost. The last ACK then reaches the port at most 64 cycles after
the damaged flit left, and the first replayed flit leaves at most 166 cycles after it.

Every replay start is counted (``replay``). A replay that starts from the same sequence number as
the previous replay, with no ACK accepted in between, is a repeat, whether a NAK or the timer
started it. When more than ``NAK_LIMIT`` replays in a row start from one sequence number, the link
is declared broken: that replay does not start, the error is logged (type 13 with the sequence
number) and the port sends nothing after the flits already read until it is reset. STATUS.FATAL_LINK
shows this state and raises the FATAL interrupt. After a fatal link error the replay timer stops. A
refused replay is not counted in ``replay``, but a refused timer expiry is counted in
``replay_timeout``. With a ``NAK_LIMIT`` of 0 the first replay is already fatal. Timer-started
replays count because the receiver sends only one NAK for a sequence number (see below), so a copy
that arrives damaged every time is NAKed once and then resent by the timer.

The copies are held with SECDED check bits over the data and over ``flow``, ``head``, ``tail`` and
``stomp``. A single-bit error in a copy is corrected when it is resent and counted
(``ecc_corrected``). A copy with an uncorrectable error is counted (``ecc_uncorrectable``) and
resent as a stomped tail, with ``data`` zero, ``tail`` and ``stomp`` set, the stored ``flow``,
``head`` and ``seq``, and a correct ``crc``. The receiver accepts it in place of the copy and
discards the packet. The packet's later flits are resent as stored, reach the receiver without a
head and are discarded there. When the uncorrectable error lies in the check bits or fields of
``flow``, ``head``, ``tail`` and ``stomp``, the same stomped tail is sent with ``flow`` and
``head`` as read from the copy, which may be wrong. Neither error is logged.

Replayed flits are counted in ``flit_sent``, ``pkt_sent`` and ``stomp_sent`` like new ones, so a
stomped tail sent in place of a copy counts in all three.

Receiver
~~~~~~~~

The link partner must follow these rules, which the go-back-N models were checked with. The
receiver keeps the sequence number e that it expects next, 0 after reset.

.. list-table::
   :header-rows: 1

   * - Flit received
     - Receiver action
   * - good ``crc`` and ``seq`` = e
     - accepted, e advances, an ACK of e-1 becomes due
   * - bad ``crc``
     - discarded, NAK e unless a NAK for e is pending
   * - good ``crc``, ``seq`` in e+1 .. e+``REPLAY_DEPTH``-1 (a gap)
     - discarded, NAK e unless a NAK for e is pending
   * - good ``crc``, ``seq`` in e-``REPLAY_DEPTH`` .. e-1 (a copy)
     - discarded, an ACK of e-1 becomes due again

No other ``seq`` can arrive with a good ``crc``.

A NAK for e is pending from the cycle it is sent until the flit e is accepted, so one damaged
flit and the flits behind it give a single NAK. An ACK that is due may be merged with later ones
into one ACK of the last accepted flit, but it must be sent within 16 cycles, so that an ACK
reaches the port at most 64 cycles after its flit left (the 48-cycle loop plus that delay). A receiver that
did not answer a copy with an ACK would leave the port replaying for ever after the last ACK of a
transfer is lost. Acknowledges reach the port in the order they were sent.

The receiver returns one credit for every cycle with ``link_valid`` high, whether it accepts,
discards or cannot decode the flit. A flit that disappears without a trace would take its credit
with it, and the link layer has no means to recover a lost credit, so the physical layer must
deliver every flit slot, damaged or not.

Requests that meet on the link
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in one cycle, or in one replay
     - Outcome
   * - accepted acknowledge and timer expiry
     - the acknowledge is taken, the timer restarts and no timer replay starts
   * - NAK while up to three new flits are being read
     - those flits leave first with the next sequence numbers, then the replay
   * - NAK s during a replay
     - the replay restarts from s; replayed flits already read (up to three) still leave
   * - ACK or NAK that acknowledges the flit that the replay would resend next
     - the replay moves on to o and ends if nothing is left; replayed flits already read still
       leave, so a flit can leave after one with a higher ``seq`` that is acknowledged
   * - NAK n during a replay
     - everything is acknowledged and the replay ends
   * - window full when a replay starts
     - the replay resends the whole window; new flits wait for the replay to end and for a slot
   * - credits exhausted during a replay
     - the replay pauses and the timer stays stopped
   * - acknowledge, credit return and read in one cycle
     - all three take effect

On the link this gives the following order rule. Every flit carries either the sequence number
after that of the previous flit, a sequence number up to ``REPLAY_DEPTH`` - 1 behind it (a replay
start), or one ahead of it over acknowledged flits only.

Scheduling
----------

The scheduler follows Figure 3 of the EBRR paper with credit C_i, quantum phi_i, eligibility round
EC_i, round counter RC and active list EC_i mod q. Each flow is IDLE (no packet), QUEUED (in exactly
one active list) or IN_SERVICE (its packet is being read). After reset RC is 0, every flow is IDLE
and every flow counts as stale, so its first activation gets a fresh quantum.

Scheduler cycle. An accepted head transferred in cycle t arrives at the scheduler in cycle t+2, or
t+3 for a head that ends an open packet with an added stomp flit, one cycle later for each cycle
in which its buffer write, or the write of a flit ahead of it, is held back. A held write shows at
the port as ``xbar_ready`` low while a packet is open, other than in the cycle after a missing
tail. The cycles counted for the head are those after t and before its arrival, so it arrives in
the first cycle a for which a - t - 2 (a - t - 3 for such a head) of the cycles t+1 to a-1 show a
held write.
After a tail transferred in cycle u, a held write of a flit transferred up to u does not always
show at the port, because ``xbar_ready`` is a register and shows a held write only while two
writes are owed. Such a write can be held in a run of cycles after the tail. The run takes the
cycles from u+1 on in which ``xbar_ready`` stays low with no packet open, where the port cannot
tell a held write from a lack of room. When the first cycle after these lows (u+1 if there are
none) transfers the head of a packet of two or more flits, the run goes on with the cycles right
after that head in which ``xbar_ready`` stays low while that packet is open. The run ends at any other cycle and at the cycle after a
missing tail. Each cycle of the run can delay by one cycle every head transferred up to u that may
not have arrived by cycle u, up to ``BANK_DEPTH`` cycles for one head in all, as a write is held
back for at most ``BANK_DEPTH`` cycles in a row. Such a head arrives in the cycle that the rule
above gives or in any later cycle within that delay, and the ports do not show which. The heads
transferred after u are placed by the rule above alone, so the lows while the next packet is open
count as held writes for its head.
The scheduler selects a new packet in a cycle s when the buffer's read engine has no packet, or
when it reads the tail of its packet in s. The tail of a packet is read 3 cycles before the tail
leaves on the link, so a model can place every scheduler cycle from the link stream. In every
cycle the following steps are applied in order, each seeing the result of the one before.

1. Arrival. The packet joins its flow's queue. An IDLE flow is activated: its phi becomes the
   configured quantum; if the flow is stale or RC > EC (serial order), it is fresh and gets
   C = phi and EC = RC, otherwise C = min(C, phi) and EC is kept; it is appended to list EC mod q and
   becomes QUEUED. An arrival for a QUEUED or IN_SERVICE flow only adds to its queue.
2. Charge. When the tail of the packet in service is read, its flow is charged C = C - n, where n
   is the number of flits sent for the packet. If C <= 0 then k = 1 + floor(-C/phi), EC = RC + k
   and C = C + k x phi; otherwise EC = RC. If the flow has queued packets it is appended to list
   EC mod q and becomes QUEUED, else it becomes IDLE.
   A release that is due in this cycle (see QUARANTINE_RELEASE) is applied with the charge. A
   released flow with queued packets gets C = phi and EC = RC, becomes QUEUED and is appended to
   the current list behind a flow activated in step 1 and ahead of a flow appended by the charge.
   A released flow without queued packets becomes IDLE and stale.
3. New round. If the current list (RC mod q) is empty and no packet is in service after step 2,
   RC advances to the next non-empty list in the order RC+1, RC+2, .. RC+q-1, by as many rounds
   as lists passed. If every list is empty RC stays. RC is held while a packet is in service
   because its flow may still return to the current list when it is charged.
4. Selection. If the read engine needs a packet and the current list is not empty, the flow at
   its head leaves the list, its oldest packet is taken and the flow becomes IN_SERVICE.

RC > EC is taken in serial order: RC > EC when (RC - EC) mod 2^RC_W lies in 1 .. 2^(RC_W-1) - 1.
A flow whose EC falls more than 2^(RC_W-1) - q rounds behind RC must still be judged stale. An
aging sweep guarantees this. It visits one flow a cycle, so every flow once in ``NUM_FLOWS``
cycles, and marks an IDLE flow stale when RC > EC. RC advances by at most q - 1 rounds a cycle, so
a flow is visited before its EC can fall 2^(RC_W-1) - q rounds behind (3,584 of 32,760 rounds at
full size, 12 of 12 at the proof size). A stale flow is fresh at its next activation.

A selected packet's head is read in the cycle after the selection at the earliest, and leaves on
the link 3 cycles after it is read. A lone flow sending 1-flit packets is charged and selected again
in the cycle of each tail read.

Quanta. A quantum written through APB is stored as the flow's configured quantum and becomes its
phi at the flow's next activation (step 1). An activation in scheduler cycle a sees every quantum
write whose access completed (``pready`` high) in cycle a-2 or earlier; a write that completes in
cycle a-1 or a may or may not be seen. A flow keeps its phi while it is QUEUED or IN_SERVICE, so a
quantum rewritten while the flow is backlogged changes nothing until the flow has gone IDLE and
is activated again.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - arrival of flow X and charge of flow A, both to one list
     - X is placed ahead of A
   * - arrival for the flow being charged
     - the arrival is applied first, so the charged flow has backlog and is re-queued
   * - arrival of X at an idle port, selection in the same cycle
     - X is selected in that cycle (its packet is granted directly)
   * - charge of A that leaves the current list empty, selection
     - the new round sees A's new list, so a lone flow is selected again at once
   * - append and pop of one packet queue
     - the append is applied first; a pop of an empty queue returns the appended packet
   * - APB quantum write and activation of that flow
     - order free for a write completing in cycle a-1 or a (see "Quanta")
   * - counter clear by APB and a counted event
     - the clear wins and the event is not counted
   * - IRQ_STATUS write of 1 and a new event of that bit
     - the bit stays set
   * - error log pop and a new error
     - both take effect; a pop does nothing when the log is empty in the first cycle of its
       access phase, also when a report is logged in that cycle or the next
   * - several reports to the error log in one cycle
     - every report is logged as far as space allows, in the order ingress (parity, missing tail,
       over-length, xoff discard, head-less), buffer (uncorrectable before corrected), stall
       watchdog, scheduler, egress, accounting; the scheduler and the egress give at most one
       report a cycle (see "Acknowledges" for the link errors)
   * - CAP[f] write (``pready`` in cycle w) and a change of flow f's count in cycle w or w+1
     - both take effect; ``xbar_xoff[f]`` compares the count of each cycle with the old cap up to
       cycle w+1 and with the new cap from w+2
   * - CAP[f] write completing in the first cycle in which an access can complete after reset
     - applied like any other cap write, from cycle w+2
   * - write with ``pstrb`` other than 4'b1111 to IRQ_STATUS, a COUNTER, ERRLOG_POP, ERRLOG_CTRL
       or QUARANTINE_RELEASE
     - refused with ``pslverr``: no bit is cleared, the counter keeps counting, nothing is popped
       or released
   * - write with ``pstrb`` other than 4'b1111 to a QUANTUM or CAP entry
     - refused with ``pslverr``, the entry keeps its value
   * - scrub check of an address and an intake write of that address
     - the word is dropped by the scrub, not reported and not marked
   * - scrub report waiting for the log and an intake write of its address
     - the report is still counted and logged, and the new flit at that address can be reported

A counter clear, an IRQ_STATUS write or a log pop meets an event in the cycle in which the event is
counted, sets its IRQ_STATUS bit or is logged. An acknowledge is counted, sets its IRQ_STATUS bit
and is logged in the cycle after it is on the port. For other events that cycle is free within 8
cycles of the cycle in which the ports show the event, or of the flit's buffer write for
``flit_in``, ``pkt_in`` and ``parity_error``.

Errors
------

The intake repairs framing errors itself. The added stomp flit of a missing tail is a stored flit:
it counts in ``flit_in``, its packet in ``pkt_in``, and both in the flow's count. A head that
arrives while the rest of a discarded or cut packet is being dropped also counts as a missing tail,
and no stomp flit is written because that packet has already ended in the buffer. Counters of
discards count packets, except ``discard_headless``, which counts flits. Parity is checked on
stored flits only. Over-length is judged against the MAX_PKT_LEN register as it stands in the
cycle each flit is transferred, so the register should be written while no packet is open.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Built
   * - ingress parity error on a flit
     - the flit is stored with a poison mark and sent with ``stomp`` set; counted
       ``parity_error``, logged
     - yes
   * - head for a flow whose xoff rule applies
     - head and packet discarded at intake, counted ``discard_xoff``, logged
     - yes
   * - head-less flit (no packet open, ``head`` = 0)
     - discarded without storing, counted ``discard_headless``, logged once per run of such flits
       (a run ends at the next head)
     - yes
   * - missing tail (head while a packet is open)
     - the open packet ends with an added flit of zero data with ``tail`` and ``stomp`` set, the
       new head proceeds; counted ``missing_tail``, logged
     - yes
   * - over-length (no tail by flit ``MAX_PKT_LEN`` register)
     - that flit is stored with ``tail`` and ``stomp`` set and the rest of the packet is discarded
       at intake; counted ``overlength``, logged
     - yes
   * - head accepted with fewer than ``MAX_PKT_LEN`` free entries once the added stomp flit is
       stored (only after a missing tail)
     - head and packet discarded, counted ``discard_nospace``
     - yes
   * - single-bit ECC error on a buffer read
     - corrected, counted ``ecc_corrected``, logged with the address
     - yes
   * - single-bit ECC error found by the scrub
     - corrected in place, counted ``ecc_corrected``, logged with the address and flow 0 (see
       "Scrub")
     - yes
   * - double-bit ECC error on a buffer read
     - the flit is sent with ``stomp`` set; counted ``ecc_uncorrectable``, logged; the flow is
       quarantined (FlowInit instead of the charge, held for software with CTRL.QUARANTINE_HOLD)
     - yes
   * - double-bit ECC error found by the scrub in a stored flit
     - left in place, counted ``ecc_uncorrectable`` and logged with the address and flow 0 once
       until the address is written again; the packet ends when the flit is read
     - yes
   * - flowtab parity error
     - the damaged value is replaced as described below; counted ``flowtab_parity``, logged
     - yes
   * - damaged acknowledge
     - dropped, counted ``ack_damaged``, logged
     - yes
   * - NAK, replay timeout
     - go-back-N replay from the sequence number (NAK) or the oldest unacknowledged flit
       (timeout), see "Replay"
     - yes
   * - more than ``NAK_LIMIT`` replays in a row from one sequence number
     - fatal link error: logged, the link goes silent until reset
     - yes
   * - stall timeout
     - packet stomped, rest drained
     - yes
   * - free plus queued flits not equal to ``BUF_FLITS``
     - fatal: STATUS.FATAL_ACCOUNTING set, logged, interrupt
     - yes

Stomped packets. A packet that the port ends early is ended on the link by a flit with ``tail``
and ``stomp`` set, and its flits that have not left are freed without being sent. Its flow is
charged for the flits it sent, the ending flit included, except after a double-bit error.

* A poisoned flit (ingress parity error) is sent as the packet's last flit, with ``tail`` and
  ``stomp`` set.
* After a double-bit error on flit k of a packet, the packet ends with flit k, or with flit k+1 of
  the same packet when that flit was read in the cycle after flit k. The last flit has ``tail`` and
  ``stomp`` set. The scheduler sees this end two cycles after flit k was read. The flow is not
  charged. It gets a fresh quantum (C = phi, EC = RC) and returns to the lists with the rest of its
  queue intact. When the packet's tail was read before that, as flit k or as flit k+1 read in the
  cycle after flit k, the packet has already been charged, so the tail only gets ``stomp`` set, the
  charge stands, no fresh quantum is given and the flow is not held. This is the flow's quarantine: it takes the flow out of scheduling for the
  one packet only, and its arrivals are accepted throughout. With CTRL.QUARANTINE_HOLD set the flow
  instead stays out of scheduling until software writes its number to QUARANTINE_RELEASE.
* A flowtab parity error loses no packet and never holds the flow, so CTRL.QUARANTINE_HOLD does
  not apply to it. Each value is checked where it is used: EC at the flow's activation and by the
  aging sweep, C and phi when the flow is selected. A damaged EC at activation makes the
  activation fresh (C = phi, EC = RC), and one found by the sweep makes the idle flow stale. A
  damaged C at selection is replaced by phi, and the flow keeps its EC and its list, so a flow
  whose EC lies ahead of RC is still served in that later round. A damaged phi at selection is
  replaced by the configured quantum, and the packet ends in a fresh quantum from that value
  (C = quantum, EC = RC) instead of its charge.
* A held flow f keeps accepting arrivals up to its own cap CAP[f], which its count can pass by up
  to (``XOFF_LAG`` + 4) x ``MAX_PKT_LEN`` flits. Once it holds more than ``BUF_FLITS`` -
  ``MAX_PKT_LEN`` flits it stops the intake for every flow. With CTRL.QUARANTINE_HOLD set, the cap
  of every flow that may be held should therefore be at most ``BUF_FLITS`` - (``XOFF_LAG`` + 5) x
  ``MAX_PKT_LEN`` (128 at full size), or held flows should be released promptly. Software can
  also write a lower cap for a flow once it is held, which stops its intake under the xoff rule
  and keeps its stored packets.
* Stall timeout. When the packet in service has a credit and a window slot but its next flit has
  not arrived for ``STALL_LIMIT`` consecutive cycles (0 disables the watchdog), a flit of zero data
  with the packet's flow and ``tail`` and ``stomp`` set ends it, and the rest of that packet is
  discarded at intake. A flit has arrived once it is written to the buffer. The added flit is read
  in the cycle after the ``STALL_LIMIT``-th such cycle, or in the next cycle with a credit, a
  window slot and no replay, and leaves 3 cycles after its read. With credits and window slots
  throughout it leaves ``STALL_LIMIT`` + 1 cycles after the previous flit. It takes a credit and a
  window slot like any flit. A stall caused by missing credits, a full window or a running replay
  never fires the watchdog, so a blocked link holds the packet. Counted ``stall_timeout``, logged.
* When a stomp closes a packet that is still open at intake, the flow's count ends up with the
  flits stored so far less the flits released. If the packet's tail was transferred before the
  stomp, the count held the whole packet until then. The later flits of that packet are discarded
  at intake and change no count. A flit transferred in the cycle in which the packet is ended at
  intake is one of these later flits, and a head transferred in that cycle is a missing tail
  without a stomp flit, as after a discarded packet.

The added flit of the stall watchdog is not a stored flit, so it does not count in ``flit_in`` or
``pkt_in``. When the packet ends at flit k+1, flit k leaves as it is and only flit k+1 carries
``stomp``. A packet cut while it is still arriving counts its stored flits in ``flit_in`` but is not
counted in ``pkt_in``, because its tail is never stored.

Scrub
-----

The scrub walks the buffer addresses in order and visits one address every ``SCRUB_INTERVAL``
cycles, so a pass over the buffer takes ``BUF_FLITS`` x ``SCRUB_INTERVAL`` cycles (65,536 cycles at
the reset value). A value of 0 stops the walk. The scrub uses only RAM cycles that the link and the
intake leave free, so it never delays a flit, and a visit waits while its bank is busy. A free
entry is passed over without a read.

A single-bit error in a stored flit is corrected by writing the word back, and it is reported
when the word is written back. The write-back and the report are dropped when the flit is read,
drained or replaced in the meantime. A flit read in the meantime is corrected and counted by that
read. A double-bit error in a stored flit is not repaired. The scrub reports it once and marks the
address, and later passes neither count nor log the marked address again until an intake write
stores a new flit there. The read of the flit reports the error again with its flow and ends the
packet as described above. A word therefore gives at most one scrub report between two writes
of its address (an intake write or a write-back), and a double-bit flit that the scrub finds
before its read is counted twice in ``ecc_uncorrectable``. Errors in free entries are neither
counted nor logged. A reset clears every mark.

A scrub event counts once in ``ecc_corrected`` or ``ecc_uncorrectable`` and sets the matching
interrupt bit like a read error. When a read reports an ECC error in the same cycle, the scrub
event follows in a later cycle, so no event is lost. Its error log entry has the address in the
info field and flow 0. The buffer keeps no flow per entry, because the flow of a stored flit is
needed only by these reports. It would be a 1,024 x 9-bit RAM with a write on every stored flit.
A corrected word loses no data, and an uncorrectable one is logged again with its flow by the read
that ends its packet, which is also the event that quarantines the flow.

Registers
---------

The registers are 32 bits wide on APB4 at byte addresses. Every access takes exactly one wait
state: ``pready`` is high in the second cycle of the access phase. A write takes effect at the
clock edge that ends the first cycle of the access phase, except ERRLOG_POP and ERRLOG_CTRL, which
act at the edge that completes the access, and QUANTUM, CAP and QUARANTINE_RELEASE, whose cycles
are given with them. A read returns the value of the first cycle of the access phase. Every write
is of the whole word and must have ``pstrb`` = 4'b1111. ``pstrb`` is ignored on reads, and
``pprot`` is ignored. Bits above the fields of CTRL and IRQ_ENABLE are ignored on writes and read
as 0.

``pslverr`` is given with ``pready`` in three cases, and the access then has no effect:

* an unmapped or unaligned address (read data 0),
* a write whose ``pstrb`` is not 4'b1111, at any address, read-only registers included,
* a write of a value out of range (the register keeps its value).

Other writes to read-only registers are ignored without error.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ID
     - RO
     - 0x524F0100
     - block identifier and version
   * - 0x0004
     - CTRL
     - RW
     - 0
     - bit 0 QUARANTINE_HOLD, keeps quarantined flows for software. Clearing the bit releases no
       flow that is already held.
   * - 0x0008
     - STATUS
     - RO
     - 0
     - bit 0 FATAL_ACCOUNTING (sticky), bit 1 FATAL_LINK (sticky, set in the cycle after the
       NAK limit is exceeded), bits 12:8 error log entries, bit 16 error log overflow
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 ECC_CORRECTED, 1 ECC_UNCORRECTABLE, 2 INGRESS, 3 STALL, 4 LINK, 5 FATAL,
       6 FLOWTAB, 7 ERRLOG_OVERFLOW
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits; ``irq`` is a register equal in every cycle to the OR of (IRQ_STATUS AND
       IRQ_ENABLE)
   * - 0x0024
     - MAX_PKT_LEN
     - RW
     - ``MAX_PKT_LEN``
     - over-length limit in flits, 1 to ``MAX_PKT_LEN``
   * - 0x0028
     - STALL_LIMIT
     - RW
     - 4,096
     - bits 15:0, stall watchdog limit in cycles (0 disables)
   * - 0x002C
     - REPLAY_TIMEOUT
     - RW
     - 96
     - bits 15:0, replay timeout in cycles, 0 (timer off) or 64 to 65,535
   * - 0x0030
     - SCRUB_INTERVAL
     - RW
     - 64
     - bits 15:0, cycles between scrub reads (0 disables)
   * - 0x0034
     - NAK_LIMIT
     - RW
     - 8
     - bits 7:0, replays in a row from one sequence number before a fatal link error
   * - 0x0040
     - ERRLOG_ENTRY
     - RO
     - 0
     - oldest entry: bits 3:0 type, bits 4+FLOW_W-1:4 flow, bits 31:16 information; 0 when empty
   * - 0x0044
     - ERRLOG_POP
     - WO
     - n/a
     - any write removes the oldest entry; reads 0
   * - 0x0048
     - ERRLOG_CTRL
     - W1C
     - n/a
     - bit 0 clears the overflow flag; reads 0
   * - 0x0050
     - QUARANTINE_FLOW
     - RO
     - 0
     - bit 31 set while a flow is held, bits FLOW_W-1:0 the lowest-numbered held flow (0 when none
       is held). A flow is shown from the second cycle after the end of its packet, and a read that
       follows a release write no longer shows the released flow.
   * - 0x0054
     - QUARANTINE_RELEASE
     - WO
     - n/a
     - writing a flow number releases that flow if it is held, and has no effect otherwise; a value
       of ``NUM_FLOWS`` or more gets ``pslverr``; reads 0. The scheduler applies the release in the
       second cycle after the cycle with ``pready`` high, or later while an activation and a charge
       both enqueue a flow in each cycle, and several releases are applied in flow order, one every
       two cycles. An arrival of the flow in the cycle in which its release is applied is taken
       first, so the flow is enqueued.
   * - 0x0100 + 4i
     - COUNTER[i]
     - RO, write clears
     - 0
     - 32-bit wrapping count of cycles with event i (table below)
   * - 0x1000 + 4f
     - QUANTUM[f]
     - RW
     - ``MAX_PKT_LEN``
     - configured quantum of flow f, ``QUANTUM_MIN`` to ``QUANTUM_MAX``
   * - 0x2000 + 4f
     - CAP[f]
     - RW
     - ``BUF_FLITS``
     - flits flow f may hold before ``xbar_xoff[f]`` rises, 0 to ``BUF_FLITS`` (see "Crossbar
       interface")

A field of a range-checked register is compared as the whole 32-bit ``pwdata``, so set upper bits
make the value out of range. The QUANTUM window (0x1000 to 0x1FFC) and the CAP window (0x2000 to
0x2FFC) hold ``NUM_FLOWS`` words each, and their other addresses are unmapped.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
     - i
     - Counter
   * - 0
     - flit_in (flits stored)
     - 10
     - overlength
   * - 1
     - pkt_in (tails stored)
     - 11
     - missing_tail
   * - 2
     - flit_sent (link flits)
     - 12
     - ecc_corrected
   * - 3
     - pkt_sent (link tails)
     - 13
     - ecc_uncorrectable
   * - 4
     - stomp_sent (link tails with stomp)
     - 14
     - flowtab_parity
   * - 5
     - discard_xoff (packets)
     - 15
     - stall_timeout
   * - 6
     - discard_headless (flits)
     - 16
     - replay
   * - 7
     - discard_quarantine (always 0, a held flow accepts arrivals)
     - 17
     - nak
   * - 8
     - discard_nospace (packets)
     - 18
     - ack_damaged
   * - 9
     - parity_error (flits)
     - 19
     - replay_timeout

Each error log type fills the flow and information fields of its entry as follows.

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Flow
     - Information
   * - 1
     - parity
     - the packet's flow
     - the lanes with bad parity, bit k for lane k
   * - 2
     - over-length
     - the packet's flow
     - 0
   * - 3
     - missing tail
     - the flow of the packet that it ends
     - 0
   * - 4
     - head-less
     - the ``flow`` field of the first flit of the run, which has no meaning
     - 0
   * - 5
     - ECC corrected
     - the packet's flow, 0 for a scrub report
     - the buffer address
   * - 6
     - ECC uncorrectable
     - the packet's flow, 0 for a scrub report
     - the buffer address
   * - 8
     - flowtab parity
     - the flow whose value was checked (with several bits set, that of the lowest)
     - where the value was checked: bit 0 selection, bit 1 activation, bit 2 aging sweep
   * - 9
     - stall
     - the packet's flow
     - the flits sent, the added flit included
   * - 10
     - damaged acknowledge
     - 0
     - ``seq`` as received
   * - 11
     - NAK
     - 0
     - ``seq`` as received
   * - 12
     - replay timeout
     - 0
     - o
   * - 13
     - NAK limit
     - 0
     - the sequence number of the refused replay
   * - 14
     - accounting
     - 0
     - the sum of free and queued flits
   * - 15
     - xoff discard
     - the packet's flow
     - 0

Type 7 is not used. The log holds
16 entries; an error that finds it full sets the overflow flag.

IRQ_STATUS bits are set by: ECC_CORRECTED by ``ecc_corrected``; ECC_UNCORRECTABLE by
``ecc_uncorrectable``; INGRESS by ``parity_error``, ``overlength``, ``missing_tail``,
``discard_headless``, ``discard_xoff`` or ``discard_nospace``; STALL by ``stall_timeout``; LINK by
``nak``, ``ack_damaged`` or ``replay_timeout``; FATAL when a fatal status bit rises; FLOWTAB by
``flowtab_parity``; ERRLOG_OVERFLOW when the overflow flag rises.
