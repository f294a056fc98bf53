Runoff-TM microarchitecture
===========================

The port is built from eight units around one clock. ``ro_ingress`` checks crossbar flits and
writes them to ``ro_fbuf``, which holds the flit buffer, the flit and packet linked lists, the
per-flow packet queues and the read engine. ``ro_ebrr`` runs the EBRR scheduler with its tables in
``ro_flowtab`` and its active lists in ``ro_alist``. ``ro_egress`` puts flits on the link with a
sequence number and a CRC and keeps the credit and acknowledge accounting. ``ro_guard`` keeps the
buffer accounting check and the error log, and ``ro_csr`` holds the APB4 registers. The top
``ro_tm`` wires the units by name behind a reset synchronizer.

.. code-block:: text

    crossbar --> ro_ingress --write--> ro_fbuf --flits--> ro_egress --> link
        ^  ready, xoff  |                ^  |    ^  read ok    |  ^
        |               | arrival        |  |    |             |  | credits, ACK
        |               v                |  |    +-------------+  |
        |            ro_ebrr <--append, pop, need, packet end-+     |
        |            |     |                                         |
        |       ro_flowtab ro_alist                                  |
        |    ro_guard: accounting, error log        ro_csr: APB4, counters, irq

Main path
---------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - crossbar
     - flit transferred into the ingress stage register
   * - 1 (s1)
     - ingress
     - parity check, buffer write to the address allocated in the same cycle, flowtab EC read
       started for a head, arrival event registered
   * - 2 (s2)
     - scheduler
     - arrival, charge, new round and selection; packet-queue append and pop, the popped head taken
       from the active list; grant registered
   * - 3 (s3)
     - read issue
     - RAM read of the granted head, only with the egress's read permission
   * - 4 (s4)
     - RAM out
     - bank select, SECDED correction and detection, output register
   * - 5 (s5)
     - egress
     - sequence number, CRC, link register
   * - 6
     - link
     - ``link_valid`` with the head flit

A head transferred in cycle t is on the link in cycle t+6 at an idle port, and a flit read in
cycle R leaves in cycle R+3. A grant registered at the end of cycle s gives its first read in s+1
at the earliest, so the charge of a 1-flit packet always falls in a cycle after its selection.

Ingress
-------

The stage register writes one flit per cycle to the buffer unless the buffer stalls the write
(``fbuf_ing_write_stall_s1``), which happens only when every free entry is in the bank being read
in that cycle. A stalled flit stays in the stage register, the next transfer waits in a one-flit
skid register, and ``xbar_ready`` drops while two writes are owed. ``xbar_ready`` is computed one cycle ahead from the registered free
count less the flits accepted but not yet written. Only one packet is open at a time, and a head is
admitted only with ``MAX_PKT_LEN`` entries free, so the open packet always completes.

A missing tail is repaired by writing an extra stomp flit before the new head, which waits in the
skid register in the same way. The xoff discard rule needs, for the presented head, whether its
flow's xoff was high in each of the last ``XOFF_LAG`` cycles before the head was first presented.

Each flow has an entry (``flow_hold_t``) holding its flit count and its cap side by side. The
count is updated through three ports, all fed from registers, so the lookup, the adders and the
cap compare run from flops to flops. The in port adds a packet's length in the cycle after its
tail is transferred, from registers loaded by the classification of the transfer, so a write held
back in stage 1 does not delay it. When the stomp flit of a missing tail comes with a 1-flit head,
the stomp flit's packet is counted first and the head's count waits one cycle in a second register
(``count_wait_q``). No transfer can follow in that cycle, because the stomp flit and the head are
two owed writes. The end port takes off the flits read of an ended packet one cycle after the end,
together with the abort of that cycle, and the drain port takes off the flits of a drain end one
cycle after the report.

An abort closes the open packet at intake before the transfer of its cycle is classified. A head
transferred in the abort cycle is a missing tail without a stomp flit, as after a discarded
packet, and a 1-flit head goes straight to the in-port register. A tail of the aborted packet
transferred in that cycle is discarded and not counted. The end register then takes the stored
flits, so the aborted packet leaves nothing in the count once its drain end is applied. A stomp
flit, and with it the wait register, is therefore created only in a cycle without an abort, in
which the argument above holds. A 1-flit head in the cycle after the abort finds the in-port
register free.

Updates of one flow in one cycle are merged into a single write, so no change is lost. When the
in port shares its flow with the end or the drain port, the in port writes the old count plus
every change to that flow and the other ports write nothing. When only the end and the drain
share a flow, the end port writes both changes. The drain port writes only a flow that no other
port updates in that cycle. ``xbar_xoff`` of the flow is registered from the same merged count.

Each port's registers hold its flow, a one-hot select of the flow decoded when they are loaded, and
its change of the count, so the lookup starts without a 512-way decode. The in-port, wait, end and
drain registers each keep a ``NUM_FLOWS``-bit select (2,048 flops at full size), and the in port
decodes ``xbar_flit.flow`` into its select in the cycle of the transfer. Only the valid bits of
these registers are reset. The flows, changes and selects are used only with their valid bit, so
they need no reset. The end and the drain of one flow in one cycle are merged a cycle ahead, from
the inputs of their registers. The in port is merged in its own cycle from the registered flows,
because its flow and length follow the transfer and are known late. The change of each port is found
beside the lookup, so the looked-up count meets one add for the new count, and the cap compare is a
single three-operand sum of count, change and cap.

Each port reads the whole entry, so the cap comes out of the same multiplexer as the count, and
``xbar_xoff`` of the updated flow is registered from the new count and that cap. A fourth read
port serves the registers. In the cycle after a cap write it reads the written flow again and
registers its ``xbar_xoff`` from the stored count and the new cap, and in every other cycle it
returns the cap addressed by an APB read. A count update of that flow in the same cycle is written
last and reads the same cap. ``xbar_xoff[f]`` therefore equals count >= cap for every flow except
a flow in the cycle of its check.

The write stall follows the read of the cycle and arrives late. Only the write, the stage 1 slots,
``xbar_ready``, the arrival and the guard's report use it, and no count does.

Each of the five intake error types has its own report register, and the registers reach the guard
side by side on ``ing_guard_err_valid`` and ``ing_guard_err``. A register is loaded in the cycle in
which its report is raised, so every report is at the guard's input in the next cycle and none
waits or is dropped at intake. Missing tail, over-length, xoff discard and head-less are raised at
the transfer, a head-less run only on its first flit. Parity is raised at the stage 1 write of the
poisoned flit. That flit is older than the flits of the transfer reports of the same cycle, so
parity has the lowest index and is logged first. Each type is raised at most once a cycle. The
report contents are listed below. Only the valid bits are reset, and a payload is loaded only with
its valid bit.

.. list-table::
   :header-rows: 1

   * - Index
     - Report
     - Flow
     - Information
   * - 0
     - parity (type 1)
     - flow of the written flit's packet
     - failing words, one bit per word
   * - 1
     - missing tail (type 3)
     - flow of the packet left without a tail
     - 0
   * - 2
     - over-length (type 2)
     - flow of the cut packet
     - 0
   * - 3
     - xoff discard (type 15)
     - flow of the discarded head
     - 0
   * - 4
     - head-less (type 4)
     - ``xbar_flit.flow`` of the first flit
     - 0

The entries are flops in banks of at most 4,096 bits (11,264 bits at full size). A RAM macro
cannot serve them, because four reads must return in the cycle of the update and three counts and
one cap can be written in the same cycle.

Buffer
------

Each of the four banks is a single-port RAM of ``BANK_DEPTH`` words of 288 bits (256 data bits and
four (72,64) SECDED check bytes), behind the ``ro_ram_sp`` wrapper. In a cycle the read engine reads
one bank, the ingress writes another and the scrub may use a third. The allocator keeps a free
bitmap and a registered first-free index per bank and writes to a bank other than the one being
read. When every free entry is in the bank being read, the read goes ahead and the write waits in
the ingress. The read address is the read engine's current address, a register, so the bank for a
cycle with a read and the bank for a cycle without one, and whether the write would have to wait,
are all found from registers. The read enable, which follows the egress's read permission late in
the cycle, only selects between them. The freed bank is never the written bank, so the new
first-free index of each bank is also prepared for every case and picked by the read and the
write. A read is never delayed by a write, and a read engine that waits for a flit still held
in the ingress issues no read, so the write always proceeds. The free count is kept apart from the
bitmaps, so the guard's accounting check compares independent bookkeeping.

.. list-table::
   :header-rows: 1

   * - Structure
     - Entries
     - Indexed by
     - Written by
   * - data RAM
     - 1,024 x 288
     - address
     - ingress, scrub write-back
   * - flit link (next, next is last, next valid, marks)
     - 1,024
     - address
     - ingress, when the next flit of the packet is written
   * - packet link (next head, single)
     - 1,024
     - head address
     - packet-queue append
   * - packet queue (head, single, tail, empty)
     - 512
     - flow
     - append and pop from the scheduler
   * - free bitmap and first-free index
     - 4 x 256
     - address
     - allocation, free at read and by the drain

The packet queues change only on the scheduler's commands. An append and a pop of one flow in one
cycle apply the append first, so a pop of an empty queue returns the appended packet.

A pop is not looked up by its flow. The active lists keep the queue state (head packet, single,
empty, one packet) of the first two flows of every list and hand the head's state over with the
dequeue. The buffer answers three lookups in each cycle, keyed by registered flows: the third flow
of the first occupied list, the flow picked for release and the flow in service. The first gives the
state that the third flow takes into the second place when its list is dequeued, so a dequeue never
waits for a lookup. An activated flow other than the released one is an idle flow activated by its
arrival, so its queue holds only the appended packet. A lookup sees the held clear and the pending
head update of the last pop and, for an empty queue, the packet appended in the same cycle. No per-
flow array or vector takes the pop in its cycle. The head update of a pop is written one cycle later
from the packet link of the popped head, and this also covers a pop of a one-packet queue that meets
an append of its flow, because the append writes that link in the same cycle. A pop that empties the
queue, a packet passed straight through included, is written one cycle later as a held clear. The
read engine follows the flit links and knows that a flit is the last one read ahead, because the
mark is stored with the link that points to it. It waits when the next flit has not been written
yet, which gives cut-through. A flit's entry is freed in the cycle of its read.

A packet can end before its written tail. The link mark "next is last" is set for a tail and for a
poisoned flit, and the ingress gives a packet with a poisoned head to the scheduler as a
single-flit packet, so a poisoned flit is read as the last flit and the packet end is issued with
its read. A double-bit error is decoded in s4, one cycle after the read. If the flit was not the
last, the error is registered and the packet end is issued in the next cycle without a read, with
``ecc_error`` set and the flits read as its length. The flit read right behind the bad one, if
there is one, leaves with ``tail`` and ``stomp``, otherwise the bad flit does. An error on the last
flit, or on the flit before a last flit read in the next cycle, is found after the packet end and
only sets ``stomp``, so that packet is charged as usual.

The read engine reports itself starved (``fbuf_guard_starved``) while it has read permission and
waits for a flit that is not written. A stall stomp from the guard ends the packet with an added
flit in the next cycle with read permission. The flit takes a read slot without a RAM read and has
zero data, the packet's flow, ``tail`` and ``stomp``. Its packet end has ``added`` set and counts
the added flit in its length, and the ingress and the guard take off one flit less.

The flits of an ended packet that were not read are freed by the drain engine, without a RAM
access and without link cycles. It starts at the first flit not read, handed over in the cycle of
the end, follows the flit links on a second read port of the link array, frees one flit a cycle on
a second port of the allocator and stops at the first flit with no link. In the cycle after its
last free it reports the flow and the flits freed (``fbuf_drain_end``), and until then the freed
flits are part of ``fbuf_guard_read_count``. One packet is drained at a time and one more can wait
for the engine. While one waits, the read engine issues no read, so no other packet can end. A rest
holds at most ``MAX_PKT_LEN`` - 1 flits, so the waiting packet starts, and the read engine resumes,
within ``MAX_PKT_LEN`` - 1 cycles.

The scrub holds one address at a time. A timer sets a visit due every ``cfg.scrub_interval``
cycles. A due visit of a free address (looked up in the free bitmap) only advances the address. A
stored one is read in a cycle in which its bank is neither read by the read engine nor written by
the ingress, so the allocator and the read engine never see the scrub. The word is decoded in the
next cycle by a second set of SECDED decoders. A corrected word is registered, re-encoded and
written back in the next cycle in which its bank is again free. A stale flag is set when the
address is read, freed by the drain or written from the cycle of the scrub read on, and a stale
word is dropped without a write-back or report. A double-bit error is reported from the decode
cycle when the address is not stale. The scrub then moves to the next address.

A flit read gives up to two reports on ``fbuf_guard_err_valid`` and ``fbuf_guard_err``, each
with the flit's flow and address. Entry 0 reports uncorrectable words (type 6) and entry 1
corrected words (type 5), so a flit with one word of each kind counts in both counters and leaves
both reports. The scrub report is held in a register and goes out on entry 0 in the first cycle in
which the read path has no ECC report, because ``fbuf_events`` carries one ``ecc_corrected`` bit
per cycle. It is then the only buffer report of that cycle. No new visit starts while a report
waits. The report carries flow 0, since no flow is stored per address.

A double-bit report sets the address's bit in a 1,024-bit mark vector, and a marked address is
still read at every pass but not reported. An intake write clears the mark of its address one cycle
late, from registered copies of the write valid and address, which keeps the 1,024-way decode off
the allocator's path. No check of that address can fall in between, because the scrub does not
read a bank in the cycle it is written.

If the ended packet is still open at the buffer, the buffer aborts it at intake in the cycle of the
end (``fbuf_ing_abort_valid``). The ingress reports the flits stored so far as a stored packet, a
body flit written in that cycle included, drops what stage 1 still holds of the packet (body flits
and an owed stomp flit, not a head behind them) and discards the rest of the packet from the
crossbar up to its tail, a flit transferred in the abort cycle included. The flow count takes the
change one cycle after the end. When the packet's tail or stomp flit is still in stage 1, the count
holds the whole packet from the transfer and loses the flits read and the flits dropped in stage 1.
Otherwise it takes the stored flits and loses the flits read. The drain end takes off the rest
later. Nothing of the packet is written after the abort, so the drain never waits for a write. The
per-flow counts have a third write port for the drain end, and updates of one flow in one cycle are
merged.

Scheduler
---------

The scheduler applies, in one cycle, the arrival, the charge of the packet whose tail is read in
that cycle, the new-round step and the selection, in that order. When an arrival and a charge both
enqueue into one list, the arriving flow goes first. An enqueue into the empty current list and the
selection in the same cycle pass the flow straight through, which gives the idle-port latency.

The read engine asks for a new packet when it has none or reads its tail in the cycle. The charge
k = 1 + floor(-C/phi) is found by comparing m phi with n - C for every m below q. The multiples of
phi are formed in the charge cycle from the service registers, which take the selected flow's C
and phi at the end of its selection cycle, because a 1-flit packet of a newly selected flow is
charged in the cycle right after its selection. The packet length n is the read count plus one
for an end with a read or an added flit and the count alone for a double-bit end, so the read
engine's hold and the egress permission reach the charge only through its valid bit. The raw and
the capped credit are
both compared, and the cap picks one late. Because phi is not negative the compares only turn on
as m grows, so k is the lowest m whose compare holds, and whether the re-enqueue comes before the
first list of the other candidates is the compare just before that list. The new round is a
priority encoder over the occupancy vector rotated by RC.

The selected flow is one of three candidates: the head of the first occupied list from RC, known
from registers, the activated flow, and the re-enqueued flow. The activation wins over the
occupied list when its list comes first, and the re-enqueue wins over both only on a list before
theirs, where it passes through an empty list. Only that last choice waits for the charge, so the
charge adds a 2:1 multiplexer to the selected flow. The list head's packet-queue state is kept
beside the head flow in the active list (``head_queue_q``) and is chosen in the same way, and so
are the selected flow's table words, described below. The fresh flag of the selection is
read by the head of the first occupied list, because an activated, released or re-enqueued flow
that wins gets its flag from the arrival, the release or the charge. A lone flow sending 1-flit
packets is charged and selected again in every cycle, with its credit taken from the held charge
write and its EC forwarded from the charge rather than read back.

Each active list holds its flows in order. The first three are registers of the list, and the rest
are linked from the third through the next-pointer array up to the tail register. The head and the
second also keep their flow's packet-queue state.

.. list-table::
   :header-rows: 1

   * - Register (per list)
     - Contents
   * - ``occupied_q``, ``second_valid_q``, ``third_valid_q``
     - which of the first three places hold a flow
   * - ``head_q``, ``second_q``, ``third_q``, ``tail_q``
     - flows in the first three places and the last flow
   * - ``head_queue_q``, ``second_queue_q``
     - packet-queue state of the head and the second (``queue_head_t``)
   * - ``head_words_q``, ``second_words_q``
     - table words of the head and the second (``flow_words_t``): C, phi, whether the stored C or
       phi failed its parity, and whether C is still the held charge write

In a cycle a list takes the activation and then the re-enqueue and can lose its head to the
selection. A list that held flows and is dequeued is always the first occupied list from RC, because
the activation and the re-enqueue win the selection only on an empty list ahead of it. The third
flow of that list is therefore looked up in every cycle, from registers: its successor in the next-
pointer array and its packet-queue state in the buffer. On a dequeue each place takes the entry one
further on. The second becomes the head with its registered state, the third becomes the second with
the looked-up state, and the third place takes the successor, or the first flow enqueued in the
cycle when the third was the tail. In general place j takes entry j, or entry j + 1 when the list is
dequeued, counting the registered flows first, then the successor of the third when more flows
follow it, then the flows enqueued in the cycle (activation first). Every flow that enters the head
or the second place takes the append of its own cycle, because the buffer's lookups show a same-
cycle append only for an empty queue. The next state of every list is prepared for both outcomes of
its dequeue and of the re-enqueue, and the charge only picks one. The re-enqueue's list reaches the
lists one-hot, counted from RC, so that no decode follows k. The next pointers are written one cycle
after their enqueue, for every flow enqueued behind another, and the lookahead forwards the held
writes.

The table words of a flow come with it into the head and second places and from there into the
service registers, so the charge never waits for a table read. Each source of a place gives them
in its own way.

.. list-table::
   :header-rows: 1

   * - Source
     - C
     - phi
   * - third moving up (lookahead)
     - C copy read by the third flow, data in the next cycle
     - phi copy read by the third flow, data in the next cycle
   * - activation
     - arrival copy, read with EC in s1
     - configured quantum read in s1, the value that the activation writes
   * - re-enqueue
     - held charge write, taken in the next cycle
     - phi of the flow in service (the quantum after a damaged phi)
   * - release
     - not used, the flow is fresh
     - release copy of phi, read in the cycle before the release by the pick being registered

The second's words arrive in the cycle after it moved up from the third, and a dequeue in that
cycle moves them straight into the head.

The held charge write of C has three copies, and every charge loads all of them with one enable. The
write register of the table also feeds the forwards of the lookahead and the arrival. The
selection's copy serves a flow passed straight through, and the lists' copy serves the places. The
copies are not reset and hold the same value from the first charge on, which the flow-table checker
asserts in every cycle. A re-enqueued flow enters the head or the second place with a flag in place
of C. In the next cycle the place takes C from the lists' copy, and a dequeue of the place or its
move to the head in that cycle already takes the resolved value, so the selected words reach the
service registers with the flag clear. The lists' copy cannot change before the end of that cycle,
because only a charge loads it and the next charge after a re-enqueue is at least one cycle later.
Only a flow passed straight through by its own re-enqueue keeps the flag into the cycle after its
selection, where the selection's copy gives its C. No other flow can be charged in that cycle,
because the flow passed through is the one in service.

Every read forwards the writes that it misses. For C this is the held charge write. Phi is written
one cycle late as well, so a phi read forwards the held phi write (decided in the cycle before the
read), the phi write decided in the cycle of the read and a pending rewrite. A rewrite is pending up
to and including the cycle in which it is issued and is the held phi write in the next cycle. A flow
activated into the third place is therefore read by the lookahead in the next cycle with its new phi
from the held write. A selection never reads the phi table, because its words come from a place, the
activation, the release or the re-enqueue. The release read is made by the pick in the cycle before
the release and forwards the phi writes of that cycle, and in the cycle of the release a pending
rewrite of the released flow replaces the read value. A flow in a list is neither in service nor
idle, so no charge or activation writes its words while they are held. A rewrite that lands
meanwhile carries the quantum that the flow's own service registers took at the selection that found
the damage. A damaged phi whose rewrite could not be queued leaves its flag set in the re-enqueue
words, so the next selection repeats FlowInit.

A damaged C or phi is reported and replaced at the selection of its flow, in the charge cycle
after it, as before. The stored word is read when the flow moves up to the second place, at its
activation (C) and at its release (phi), so a flow whose words stay in the places or the service
registers does not read the stored word again until then. The testbench damages the held copies
together with the stored word through a simulation-only hook.

The selection writes its flow's state (IN_SERVICE) one cycle late, below every other writer of that
cycle, because the selected flow is known too late for a 512-way decode. Until then the stored state
of that flow reads QUEUED. Every reader in the scheduler tests only for IDLE or QUARANTINED, so none
can tell the two apart, and a charge of the flow in that cycle overrides the late write. The
checkers see the architectural state, which takes the pending write into account.

The activation tests the state of the arriving flow from a register (``arrival_idle_q``). That
state is read in s1 by the flow being written, with the state writes of the same cycle applied in
their order, because a 512-way read by the arrival register in s2 would come before the whole
selection. The lookup is made in the cycle in which the head's write goes ahead, and the arrival
follows in the next cycle, so the register serves that arrival also after a write held back by a
bank conflict.

.. list-table::
   :header-rows: 1

   * - Table
     - Reads
     - Writes
   * - credit C
     - lookahead of the first occupied list
     - charge
   * - phi (two copies)
     - lookahead, release
     - activation (copy of the configured quantum), rewrite of a damaged word
   * - EC and C (arrival copy, one word)
     - activation (address from the ingress in s1)
     - charge
   * - EC (sweep copy)
     - aging sweep
     - charge
   * - configured quanta (flops)
     - activation, selection, APB read
     - APB write
   * - flow state, stale and fresh flags (flop vectors)
     - any
     - arrival, release, charge, selection
   * - held backlog and release request bits (flop vectors)
     - release
     - arrival, charge, APB release, release
   * - active-list next pointers (flops)
     - lookahead of the first occupied list
     - two enqueues
   * - first three flows of each list, queue state of the first two (flops)
     - selection, lookahead
     - enqueue, dequeue, append to the head's or the second's flow

Every table read returns the value as written up to and including the cycle of the read, through
forwarding. The charge writes C and EC one cycle late from a register, the activation and the
rewrite write phi one cycle late in the same way, and the active-list next pointers are also
written one cycle after their enqueue, because these values arrive too late for the write pins.
Readers forward the held write. Each stored word has a parity bit, checked only on
values that are used. After reset
every flow is stale, so its first activation takes a fresh quantum and no table needs an
initialization pass. The phi of a flow is copied from the configured quantum at activation, so a
quantum written while the flow is backlogged takes effect only at its next activation.

Quarantine
~~~~~~~~~~

A packet end with ``ecc_error`` set takes the charge path with k forced to 0, so the flow keeps
EC = RC and list RC mod q, and the credit written is phi instead of C - n. Without
CTRL.QUARANTINE_HOLD a backlogged flow is re-enqueued in the current list and any other becomes
IDLE. With the hold the flow becomes QUARANTINED instead. A backlog bit per flow records whether it
still has queued packets, and an arrival for a held flow sets that bit without activating the flow.

A release written through APB sets the flow's request bit if the flow is held. A registered
priority encoder picks the lowest requested flow, and the pick is applied in the next cycle if its
request bit is still set, so releases follow one another every two cycles. A released flow without
backlog becomes IDLE and stale. A backlogged one is enqueued in list RC mod q with its fresh flag
set, so its selection gives C = phi. It takes the activation port when no arrival activates a flow
in that cycle, and otherwise the re-enqueue port when the charge re-enqueues nothing. Both ports
are busy only when an arrival activates an idle flow and a charge re-enqueues a backlogged one in
the same cycle, and a run of such cycles uses up packets that were queued before it. An arrival of
the released flow in the cycle of the release counts as backlog.

QUARANTINE_FLOW comes from a second registered priority encoder over the held flows without a
release request. Both encoders run from flops to flops. On the activation port the release has an
early select, because the activation of an arrival is known early in the cycle. On the re-enqueue
port the choice between the charged flow and the released flow follows the charge's valid bit and
backlog, which come late, so it is a late 2:1 multiplexer among the prepared next states of the
lists. A release on the re-enqueue port always gives the one-hot list bit 0, which is list RC mod q.
It never takes the one-hot of the charge compares, because those still follow the packet in service
when its tail is not read in that cycle. The released flow passes straight through when the current
list holds no flow and takes no activation in that cycle. A fresh quantum forced at the charge (a
double-bit end or a damaged phi) turns on every compare of the list pick, not only the one at k = 0,
so the re-enqueued flow comes first whenever no other candidate lies in the current list.

Parity errors never hold a flow. A damaged EC at activation starts the flow fresh, a damaged EC
found by the sweep marks the flow stale, and a damaged C at selection is replaced by phi (the C
flag counts only for a selection that is not fresh). A damaged
phi at selection is replaced by the flow's configured quantum, read from the quantum flops by the
selected flow number, and its packet ends in FlowInit with that quantum instead of the charge. The
phi word is rewritten from the same quantum in the first cycle without an activation, reads of
that flow forward the pending rewrite, and an activation of the flow drops it. A second damaged phi found while a rewrite is
pending is rewritten after that flow's next selection, so it gets one more FlowInit.

Egress
------

The egress counts link credits (``LINK_CREDITS`` after reset, one taken per read issued, returns
added) and unacknowledged flits (one reserved per read issued, freed by ACKs). Its read permission
is high while both a credit and a window slot are free, and is computed from registers only. The
CRC of the specification is computed in the egress cycle as one XOR tree. Acknowledges are checked
against their CRC-8, and a damaged one is dropped.

An acknowledge is checked and taken in the cycle in which it is on the port. In that cycle it
moves the oldest unacknowledged number o and the window, restarts the timer, starts a replay,
applies the NAK limit and is logged. The limit compare is made for both outcomes from registers
(a repeat of the held number and a first replay), and the acknowledge only selects between them.
The replay pointer takes the acknowledge one cycle later, to keep the pointer select and its
compare with n off the path from the ack port. ``replay_seq_q`` holds the pointer as the replay
reads left it, and the pointer in use is o in the cycle after a replay start (a NAK leaves o at its
number and a timer expiry leaves o as it is), o when an acknowledge has passed the held pointer,
and the held pointer otherwise. A replay ends when the pointer after the cycle's read reaches n, or
when the acknowledge of the cycle covers every numbered flit. Every cycle seen at the ports is the
one the specification gives.

The replay copies are held in a single-port store, written with each new flit in s5 and read only
while a replay runs. The 256 data bits of a copy are one ``fakeram7_64x256`` behind ``ro_ram_sp``.
The four data check bytes, the check byte of the fields and the fields (52 bits at full size) are
flops behind a second ``ro_ram_sp`` with the same address and enables, so both are read in the
same cycle. A replay read is issued in s3, its data and check bits are corrected in s4 and the flit
is put together with its CRC in s5, so a copy leaves 3 cycles after its read, like a buffer flit.
The first replay read waits until no new flit is in s4 or s5, which puts the first replayed flit on
the link at most 6 cycles after the NAK. The write of a new flit never waits, because no new flit
is read while a replay runs and a replay read never meets a new flit in s5.

Guard and registers
-------------------

The guard adds the length of every stored or aborted packet to a total and subtracts the stored
flits of every packet end and of every drain end. It checks in every cycle that the free count plus
that total plus the flits of the open packet, less the buffer's read count (flits read of the
packet in service and flits drained but not yet reported), equals ``BUF_FLITS``.

Error reports enter a 16-entry log. The guard takes eleven report sources, ranked as in the table
below. In each cycle it accepts every valid source, in rank order, as far as the log has room.
The room is the free entries plus an entry popped in that cycle, and a source that finds no room
sets the overflow flag, which wins over a clear in the same cycle. At most nine sources are valid in
one cycle, because the intake raises at most three reports (missing tail, over-length and parity,
missing tail, xoff discard and parity, or head-less and parity) and the buffer two.

.. list-table::
   :header-rows: 1

   * - Rank
     - Source
     - Reports
   * - 0 to 4
     - ``ing_guard_err`` entries 0 to 4
     - parity, missing tail, over-length, xoff discard, head-less
   * - 5
     - ``fbuf_guard_err`` entry 0
     - uncorrectable read or scrub report
   * - 6
     - ``fbuf_guard_err`` entry 1
     - corrected read
   * - 7
     - stall watchdog
     - stall timeout
   * - 8
     - ``sched_guard_err``
     - flow table parity
   * - 9
     - ``egr_guard_err``
     - link errors, at most one a cycle
   * - 10
     - accounting check
     - accounting fault, once when the flag rises

The offset of a source from the write pointer is the count of valid sources ranked before it. A
source is accepted only when it is valid and its offset is below the room, so a source past the
room never wraps onto an unread entry. The count, the pointers and the overflow flag are updated
at the end of the accept cycle, and the count includes the accepted reports from then on.

The entries are written one cycle after the accept. Each source has a pending write register with
its accept bit (reset), its slot (write pointer plus offset, 4 bits) and its report. The slot and
the report are loaded in every cycle in which the source is valid, and for the accounting source in
every cycle in which the fatal flag is clear. The accept bit, and the accounting valid at the end
of the four-term sum, arrive too late to load the 33 flops of a source. In the next cycle each entry
takes the report of the pending source whose slot equals the entry. The slots accepted in one cycle
all differ, so at most one source matches an entry and the select is an AND-OR of eleven reports.

The entry at the read pointer is still pending when every entry in the log is pending, and only
then. In that case the report is forwarded from the pending source whose slot equals the read
pointer, and otherwise the stored entry is read. A pop of a pending entry moves the read pointer,
and the pending write still lands in the freed entry at the end of that cycle. A report accepted in
the same cycle can take the freed entry (8 reports into an empty log, then a pop with 9 reports).
Its write lands one edge later, and the newer report is kept. An accepted slot equals a pending
slot only in this case, in which the pending slot is at the read pointer and is popped in that
cycle. A reset between the two steps clears the accept bits, and the pending writes are dropped.

The stall watchdog counts the cycles in a row with ``fbuf_guard_starved``. When the count reaches
STALL_LIMIT (0 turns the watchdog off), it pulses ``guard_fbuf_stall_stomp`` for one cycle and
starts again. Cycles without read permission (no credit, a full window or a replay) are never
counted. The timeout is counted (``stall_timeout``) and logged (type 9, the packet's flow and length)
when the buffer's packet end with ``added`` set arrives, and that report enters the log after the
buffer's own. The registers answer APB4 with one wait state and count 20 events in 32-bit
counters. The address, the range of the value and ``pstrb`` are checked in the setup cycle, so a
byte write is refused like a value out of range. A CAP write reaches the ingress as a one-cycle
request in the cycle in which ``pready`` is high, and a CAP read takes the flow from ``paddr``
straight into the ingress's register port in the first access cycle.

STATUS.FATAL_LINK is the egress's fatal flag, set in the cycle after the NAK limit is exceeded and
held until reset. IRQ_STATUS.FATAL is set when either fatal status bit rises. QUARANTINE_FLOW reads
the scheduler's registered lowest held flow. A QUARANTINE_RELEASE write reaches the scheduler as a
one-cycle request in the cycle in which ``pready`` is high.

Storage
-------

The table lists every array of more than 4,096 bits at full size. Smaller arrays, and every array
of the proof size, are flops. The platform's macros have either one port that reads or writes
(``fakeram7``) or one read and one write port (``fakeregfile``), and both give the read data in the
cycle after the address. An array stays in flops only where it needs more ports than that or its
data in the cycle of the address.

.. list-table::
   :header-rows: 1

   * - Array
     - Unit
     - Size
     - Ports
     - Held in
     - Reason for flops
   * - buffer banks (four)
     - ``ro_fbuf``
     - 256 x 288 each
     - one read or write
     - ``fakeram7_256x256`` and ``fakeram7_256x32`` per bank
     -
   * - credit C
     - ``ro_flowtab``
     - 512 x 14
     - 1 read, 1 write
     - one ``fakeregfile_128x64``
     -
   * - phi (two copies)
     - ``ro_flowtab``
     - 512 x 13 each
     - 1 read, 1 write each
     - one ``fakeregfile_128x64`` per copy
     -
   * - EC and C (arrival copy)
     - ``ro_flowtab``
     - 512 x 31
     - 1 read, 1 write
     - two ``fakeregfile_128x64``
     -
   * - EC (sweep copy)
     - ``ro_flowtab``
     - 512 x 17
     - 1 read, 1 write
     - two ``fakeregfile_128x64``
     -
   * - replay data
     - ``ro_egress``
     - 64 x 256
     - one read or write
     - one ``fakeram7_64x256``
     -
   * - flit link (next, next is last)
     - ``ro_fbuf``
     - 1,024 x 11
     - 2 reads, 1 write
     - flops, four slices
     - two reads, data in the address cycle
   * - packet link
     - ``ro_fbuf``
     - 1,024 x 11
     - 1 read, 1 write
     - flops, four slices
     - data in the address cycle
   * - packet queue head
     - ``ro_fbuf``
     - 512 x 11
     - 3 reads, 2 writes
     - flops, two slices
     - three lookups and two writes, data in the address cycle
   * - packet queue tail
     - ``ro_fbuf``
     - 512 x 10
     - 2 reads, 1 write
     - flops, two slices
     - two reads, data in the address cycle
   * - configured quanta
     - ``ro_flowtab``
     - 512 x 12
     - 3 reads, 1 write
     - flops, banks
     - three reads (activation, selection, APB) in the address cycle, reset value
   * - per-flow cap and buffer count
     - ``ro_ingress``
     - 512 x 22
     - 4 reads, 4 writes
     - flops, banks
     - three count updates and the APB or cap-check port in one cycle, reset values
   * - active-list next pointers
     - ``ro_alist``
     - 512 x 9
     - 1 read, 2 writes
     - flops, banks
     - two writes, data in the address cycle

The check bits and fields of the replay copies (64 x 52) are flops beside the replay data macro,
addressed and enabled with it.
