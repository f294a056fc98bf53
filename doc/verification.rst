Runoff-TM verification
======================

Reference model
---------------

The reference model (package ``ro_ref_pkg``, class ``ro_ref_model``) is a transaction-level
model of the port written from the interface specification. The testbench passes it the value
of every top-level port once per rising clock edge, and the model predicts the link stream, the
counters and the interrupt status from the crossbar flits, the credit returns, the acknowledges
and the APB accesses alone. It builds at the full size and at the proof size, in the simulator
and in Verilator, and uses plain classes, queues and associative arrays.

Intake is modeled flit by flit. The model rebuilds packets from the crossbar transfers and
applies the parity, head-less, missing-tail, over-length and xoff discard rules. Each accepted
packet carries the expected link content of every flit. Its head transferred in cycle t arrives
at the scheduler in cycle a = t + 2 + h, or a = t + 3 + h when the head ends an open packet with
an added stomp flit. h is the number of cycles between t and a in which ``xbar_ready`` is low
while a packet is open, other than the cycle in which the added stomp flit is written. Each such
cycle is a held write of the head or of a flit ahead of it. The arrival is fixed one cycle
before it takes effect, in time for the scheduler, which runs three cycles behind the ports.

After a tail, each cycle of the run that the specification defines may hide a held write. The
run takes the cycles in which ``xbar_ready`` stays low with no packet open and, when the cycle
after those lows transfers the head of a packet of two or more flits, the cycles right after that
head in which ``xbar_ready`` stays low while its packet is open. Every head that may not have
arrived by the tail gets one more cycle of window per such cycle, up to ``BANK_DEPTH``. In each
cycle of a window the scheduler state splits in two, one taking the arrival and one keeping it for
a later cycle, and the link stream drops the states that disagree with it. Identical states are
merged in every cycle with an open window. More than 64 open states fail the run. The model
reports how many heads had a window and, for those whose arrival cycle the link tested, how many
cycles after the earliest cycle they arrived.

The model sorts every head placed next to a tail transfer with ``xbar_ready`` low into three
cases: low before the tail of its own packet, low in the cycle after the tail of its packet of one
or two flits, and low after the next head, when the tail's own write is held. It also counts the
decisive arrivals among them, those for which one cycle either way would change the link order.
Such an arrival is selected in its own cycle while another flow waits, or joins a list in the
cycle of a requeue into that list or in the cycle after one. Every scheduler state judges the
arrival it took, and the arrival counts as decisive when its head leaves on the link and every
state still open found it so. The ``held_tail`` test asks for decisive arrivals of each case.
At the proof size a low ``xbar_ready`` after a tail always coincides with fewer than
``MAX_PKT_LEN`` free entries, because a held write leaves at most ``BANK_DEPTH`` - 1 entries free,
so there the second case cannot be told from a lack of room.

The scheduler is EBRR as the specification states it, with the four steps of a scheduler cycle
applied in order. The new-round step leaves RC unchanged while a packet is in service, as
Figure 3 of the EBRR paper does, because the flow in service may still return to the current
list. The model places each scheduler cycle from the link stream, because a tail is
read three cycles before it leaves on the link. It runs three cycles behind the ports for that
reason. A quantum write that completes one cycle before an activation or in the same cycle may
or may not be seen. In that case the model keeps both scheduler states and drops the one that
the next link heads contradict.

The link stream is split into new and replayed flits by sequence number. A flit that carries the
number after the last new flit is new. Any other number must belong to one of the last
``REPLAY_DEPTH`` new flits, which is unambiguous because 2^``SEQ_W`` is at least twice
``REPLAY_DEPTH``. Only new flits are matched against packets, place scheduler cycles, free buffer
entries, take window slots and count toward the fairness bound. Every flit takes a credit and
counts in ``flit_sent``, ``pkt_sent`` and ``stomp_sent``.

A replayed flit must equal its first transmission in every field. The exception is a copy with an
uncorrectable error in the replay RAM, which the port sends as a stomped tail of zero data. The
model cannot predict such copies. In a test that damages the replay RAM (``set_replay_faults(1)``)
it accepts a copy with zero data, ``tail`` and ``stomp`` set, the first transmission's ``seq`` and
a correct ``crc``, counts it in ``ecc_uncorrectable`` and reports it in verbose output. ``flow``
and ``head`` are left unchecked there, because an error in the stored fields sends them as read.
Without that mode such a copy is an error.

Acknowledges are judged by the table of the specification against the flits seen on the link. An
accepted NAK of s acknowledges the flits before s and must be answered by a copy of s within 6
cycles. Every cycle in which the port may lack a credit extends that limit by one. An acknowledge
of every flit sent ends the replay, but copies already read still leave, so a copy from the NAK's
number up to the acknowledged flits is accepted for 6 cycles after it. A replay start
is a copy whose number does not exceed that of the previous flit, and it must follow an accepted
NAK of that number or a timer expiry. The model bounds the expiry from the cycles that restart
the timer: the last accepted acknowledge, the last cycle with every link flit acknowledged and the
last replayed flit. The earliest expiry is ``REPLAY_TIMEOUT`` cycles after the latest of these,
taking the replayed flit 4 cycles early. The latest is ``REPLAY_TIMEOUT`` cycles after them with
the two acknowledge events taken 2 cycles late, and the first copy must leave within 10 cycles of
it once credits are available. A replay runs in order up to the last new flit and pauses only for
credits, so 16 cycles without a flit while credits are available is an error. A copy of a flit
that was acknowledged 10 or more cycles before it leaves is an error as well.

Replays in a row from one sequence number are counted, and an accepted ACK restarts the count. A
NAK that would pass ``NAK_LIMIT`` ends the link, and a flit more than 6 cycles later is an error.
STATUS.FATAL_LINK must read 1 from 6 cycles after that NAK, the FATAL bit of IRQ_STATUS must be
set, and FATAL_LINK must read 0 while the link is up. A timer replay that would pass the limit
leaves nothing on the link. Once the timer may have expired in that state, the model accepts a
silent link, either value of FATAL_LINK and the FATAL bit, and no longer expects the packets to
drain. A NAK of the next new flit as the link shows it may still start a replay at the port,
because new flits can be read and not yet sent. That replay is accepted for 8 cycles and counted as
possible.

.. list-table::
   :header-rows: 1

   * - Area
     - Checked
   * - Scheduling
     - the flow of every packet that starts on the link, and its head at least 4 cycles after
       the selection
   * - Link flits
     - data, flow, ``head``, ``tail``, ``stomp``, ``seq`` and ``crc`` of new flits, in order
       with no gap or extra flit, zero fields while ``link_valid`` is low, no flit of an open
       packet earlier than 5 cycles after its transfer
   * - Replay
     - copies equal to their first transmission or, with replay faults on, stomped tails of zero
       data with a correct ``crc``, the order rule of
       the link, every replay start after an accepted NAK or a timer expiry, the first copy
       within 6 cycles of a NAK, the timer expiry, the NAK limit
   * - Credits and window
     - no flit without a credit, no new flit with ``REPLAY_DEPTH`` flits unacknowledged, and
       returns that never exceed ``LINK_CREDITS``
   * - ``xbar_ready``
     - high while a packet is open, and high while at least ``MAX_PKT_LEN`` entries are free,
       counting the entries read up to two cycles earlier, except in the cycle that writes an
       added stomp flit and during a held write (see "Ready check")
   * - Latency
     - exactly 6 cycles for a head at an idle port, unless a replay ran after its transfer
   * - ``xbar_xoff``
     - high whenever the flow surely holds its own cap, low whenever it surely does not, with a
       cap written in cycle w used from cycle w+2 on and the one before it up to w+1
   * - Reset
     - outputs low during reset and the two cycles after it, and all state dropped
   * - Registers
     - read values, ``pslverr``, counters and the predicted IRQ_STATUS bits
       (INGRESS, STALL, LINK, FATAL), ``irq`` when those bits decide it, and ``pslverr`` with no
       effect for every write whose ``pstrb`` is not 4'b1111
   * - Drain
     - that every accepted packet has left on the link when the run ends

Counters and IRQ_STATUS are compared only when no flit has crossed the crossbar or the link and
no acknowledge has arrived in the last 8 cycles, because events in flight can fall either side
of a read. The specification fixes the cycle in which an acknowledge is counted and leaves that of
other events free within 8 cycles, so an event within 8 cycles of a clear by APB may or may not be
counted. The model accepts both values, for acknowledges as well.

The model does not predict single-bit ECC errors, flowtab parity errors or the error log, so it
does not compare ``ecc_corrected``, ``flowtab_parity``, ERRLOG_ENTRY, the log fields of STATUS or
the IRQ_STATUS bits that follow them. Error log types 11, 12 and 13 of the link are not predicted
either. ``ecc_uncorrectable`` is compared as described under "Early ends".

A test that damages the credit word of a flow in the flow table tells the model so. The flow's
next activation rewrites the word, and when that activation is not fresh it reads the word, so
the model makes it fresh (C = phi, EC = RC) as the interface specification gives for a flowtab
parity error on a used value.

``nak`` and ``replay`` are counted when the NAK arrives, and ``replay`` and ``replay_timeout``
when the first copy of a timer replay leaves. While the timer may have expired without a copy on
the link yet, these two counters and the LINK bit of IRQ_STATUS may read one higher. After the NAK
limit has or may have ended the link, the two counters are not compared.

A head that follows a missing tail, or that arrives while the rest of a cut or discarded packet
is being dropped, is admitted only with ``MAX_PKT_LEN`` free entries once the added stomp flit is
stored. The model makes this check with the entries read up to the cycle before the head, as the
specification gives, and takes the flits of an earlier such head into the count once that head
is admitted. The outcome is open only when a drained rest can be freed on either side of that
cycle. Either count of ``discard_nospace`` is then accepted, and the model discards the packet.
The model reports how many checks the reads of one cycle earlier or later would decide the
other way, and ``missing_tail_room`` needs four of them.

The check is made 4 cycles after the head, once the reads it counts are on the link. The
testbench takes every discard for space from the model, removes that packet from the packets
it expects on the link and adds it to ``discard_nospace``, which may then read one lower where
the model accepts either count.

A second head can end a packet whose own room check discards it, when it follows a missing-tail
head before the rest of that packet. The port has then already discarded the first packet, so
the second head is a head during a dropped rest. It counts in ``missing_tail``, no stomp flit
is written or counted in ``flit_in`` and ``pkt_in``, and it needs ``MAX_PKT_LEN`` free entries
by its own check. It reaches the scheduler in t + 2 + h, and a low ``xbar_ready`` in the cycle
after it is a held write. Until the first check is made, the model treats the second head as
one after a missing tail with a stomp flit, and it moves the arrival one cycle earlier, or keeps
it when that cycle was low, once the first packet is discarded. Both checks are known before
the scheduler reaches the arrival. ``missing_tail_dropped`` reaches this case.

Ready check
~~~~~~~~~~~

``xbar_ready`` of cycle c is judged 5 cycles later, when the reads up to c-2 are on the link and
every head transferred before c has had its room check. The free entries are ``BUF_FLITS`` less
every flit transferred up to c-1 (added stomp flits included, packets discarded for space
excluded), plus the entries read up to c-2. A drained rest counts as freed at the latest cycle
the specification allows. A packet counts as open from the cycle after its head to the cycle of
its tail, also while its rest is discarded at intake.

A low ``xbar_ready`` is accepted in the following cases.

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
   * - stomp flit
     - the cycle after a missing tail whose added stomp flit is written
   * - held write while a packet is open
     - at most ``BANK_DEPTH`` + 2 cycles in a row with at most ``BANK_DEPTH`` + 2 entries free
   * - no packet open
     - fewer than ``MAX_PKT_LEN`` entries free
   * - possible held write after a tail
     - a low run that starts right after a transfer, with no packet open, within the limits of a
       held write above

The ports show a held write only while a packet is open. After a tail a held write of an
earlier flit looks like a lack of room, so the last case is accepted whatever the free count,
within the limits the specification gives for a held write (every free entry in the bank being
read, at most ``BANK_DEPTH`` cycles in a row). The two added cycles and entries cover the
register stage of ``xbar_ready`` and the owed writes, which the count takes as stored. At the
full size ``BANK_DEPTH`` + 2 is 258, above ``MAX_PKT_LEN``, so there a low run of up to 258
cycles after a transfer is not held to the free-entry rule. At the proof size the free-entry
rule is exact: counting the reads up to c-1 instead of c-2 makes ``random``, ``held_tail`` and
``missing_tail_room`` fail with seed 1.

Early ends
~~~~~~~~~~

A packet that the port ends early leaves with ``tail`` and ``stomp`` on its last flit, and none of
its later flits may follow. Every other packet must still leave whole and in scheduling order.
The model tells the causes apart as follows.

.. list-table::
   :header-rows: 1

   * - Cause
     - How the model knows it
     - Scheduler
   * - poisoned flit
     - predicted at intake, the flit with a parity error is the last one expected on the link
     - charged for the flits sent
   * - stall watchdog
     - a flit of zero data in place of a flit that had not arrived, at least ``STALL_LIMIT``
       cycles after the previous flit of the packet
     - charged for the flits sent, the added flit included
   * - double-bit error
     - an early end that no intake rule explains, accepted only with fault injection on
     - fresh quantum, or the charge when the stored tail ends the packet

The testbench switches fault injection on with ``set_fault_injection(1)`` in tests that damage
the buffer RAM. Without it an unexplained end is an error. A double-bit error on flit k ends the
packet with flit k or k+1, and the data tells which: flit k may leave with damaged data (and
``stomp`` set), which is accepted only when the next flit ends the packet. The fresh quantum is
applied two cycles after the read of the damaged flit, which is two cycles after the read of the
last flit when that flit is damaged or is the head, and one cycle after it when the flit before
it is damaged. When neither flit is damaged the model keeps both scheduler states and the next
link heads decide. An unexpected ``stomp`` on the stored tail keeps the charge, whether the error
lies in the tail or in the flit before it, because the tail was read before the end reached the
scheduler.

The watchdog flit is accepted from ``STALL_LIMIT`` cycles after the previous flit of the packet.
It is required once the model has seen the packet wait for its next flit with a credit, a window
slot and no replay for ``STALL_LIMIT`` + 8 cycles. Until the flit shows on the link,
``stall_timeout`` and the STALL bit may read one higher.

A packet that is still open at intake when it ends is cut there. Flits transferred up to 3 cycles
before the read of its last flit count as stored, flits transferred after that read as discarded,
and the counts of flits in between (``flit_in``, ``pkt_in``, ``parity_error``, ``overlength``) are
accepted either way, as are flits after a cycle with ``xbar_ready`` low. The rest of an ended
packet is freed within 2 x ``MAX_PKT_LEN`` + 4 cycles of that read. The free entries are taken
over that range, and ``xbar_xoff`` of the flow is not compared until four cycles after it is over.
This covers the three cycles after the last free in which the interface still allows the drained
flits to be counted.

With CTRL.QUARANTINE_HOLD set (as it stood before the end), a flow with a fresh quantum becomes
held instead of returning to the lists. Its arrivals join its queue, and a QUARANTINE_RELEASE
write is applied in the second cycle after its access, one release every two cycles in flow order
and later while an activation and a charge both enqueue a flow. A released flow with packets is
appended to list RC mod q with C = phi and EC = RC, and one without packets becomes IDLE and stale.
The model applies the release after the charge, so a flow that the charge of the same cycle puts
into list RC mod q (k = 0) is placed behind the released flow, and a flow activated in that cycle
stays ahead of it. The model counts the releases that meet such a requeue or activation.
A QUARANTINE_FLOW read is compared once the scheduler has reached its cycle, against every open
scheduler state. A flow shows from the second cycle after its end and no longer after a release
write.

Every double-bit end and every copy sent as a stomped tail counts in ``ecc_uncorrectable`` and
sets ECC_UNCORRECTABLE. With fault injection on, these are a lower bound,
because a fault on a flit that already ends its packet shows nothing on the link.

The testbench tells the model of every double-bit fault that it places in the buffer RAM. Each
fault can add at most two counts: one scrub report, which is not repeated until the word is
written again, and one report by the read of the flit. Once a fault has been placed,
``ecc_uncorrectable`` may therefore exceed the ends seen by at most twice the number of faults.
A reset clears that number, because the damaged entries are then free.

Limits of the window after a tail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window after a tail applies in every test, not only in ``held_tail``. A head that reaches the
scheduler one or more cycles late but inside its window is accepted in every test, so such a
delay is not caught, and only an arrival outside every window is checked to the cycle. Windows
are common and can be long. At full size ``held_tail`` gave a window to 1,055 and 1,465 heads at
seeds 1 and 2, the widest of 43 and 69 cycles. The link order tested the arrival cycle of 245 and
351 of them, and 85 and 144 of those arrived after the first cycle of their window, by up to 31
and 44 cycles (``make test-sim``). No window came near ``BANK_DEPTH`` (256), so that bound is not
tested.

The rules that ``held_tail`` can tell apart were tried on scratch copies of the model, each with
one rule shifted, at both sizes with seeds 1 and 2. The copies are not part of the project. In
them two heads due at the scheduler in one cycle do not fail the run, so that the link order
alone judges the shifted rule. A rule counts as caught when a run fails on the link order, and
the figures are the order errors at seeds 1 and 2.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Shifted rule
     - Full size
     - Proof size
   * - ``xbar_ready`` low in the cycle after any transfer counts as a held write
     - caught (12 and 22)
     - caught (9 and 4)
   * - a held write is taken from the packet open one cycle earlier
     - caught (98 and 27)
     - not caught
   * - every head with a window arrives in its last cycle
     - caught (1,998 and 2,141)
     - caught (188 and 175)
   * - every window is one cycle shorter
     - caught (24 and 65)
     - not caught
   * - ``xbar_ready`` low in the arrival cycle itself counts as a held write
     - not caught
     - not caught

The last shifted rule fails at full size only because no decisive arrival of the first case is
found, as the shift changes how heads are sorted into the three cases. No flit leaves out of
order, so a head that arrives one cycle late after a low in its own arrival cycle is not caught.

Top-level testbench
-------------------

The top-level testbench (module ``ro_tm_tb``) is built from components that the top module steps
once per cycle at the falling clock edge, where every port is settled. The top module holds the
clock, the reset, the port and the test selection by ``+TEST`` and ``+SEED``, and the checkers are
bound into the design's units from their own files. At each falling edge it samples every port into one record, passes that record to the reference
model and calls the components in a fixed order: the APB monitor, the link monitor with the
scoreboard, the receiver's account of the credits and acknowledges on the port, the crossbar, the
receiver, the xoff bounds and the link progress check. The values that the crossbar and the
receiver compute for the next cycle are driven at the rising edge. Acknowledges that a test places
in a chosen cycle replace the receiver's own 0.3 ns after the falling edge.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Models or checks
   * - ``tb_context``
     - ``ro_tb_context.sv``
     - the cycle count, the port record of the current falling edge and the error count
   * - ``tb_xbar``
     - ``ro_tb_xbar.sv``
     - the crossbar: packets queued by the tests, random valid gaps, the xoff rule (obeyed or
       ignored), pauses inside a packet, parity faults placed on flits (on chosen lanes where a
       test gives them) and head-less packets
   * - ``tb_receiver``
     - ``ro_tb_receiver.sv``
     - the downstream receiver: credit return with delay, hold and stalls, ACK and NAK with delay,
       loss and damage, flits damaged on the wire, acknowledges placed in a chosen cycle, and the
       go-back-N receive side with the link sequence and replay checks
   * - ``tb_scoreboard``
     - ``ro_tb_scoreboard.sv``
     - the intake predicted from the crossbar transfers, the link stream against it and against
       the reference model, early ends of injected faults, the expected counters, the per-flow
       xoff bounds with their caps, link progress, and the latency, GRFB, utilization and
       recovery measurements
   * - ``ro_tb_apb``
     - ``ro_tb_apb.sv``
     - the APB driver, which can change ``pwdata`` and ``pstrb`` in every cycle of a read, and the
       check of its single wait state
   * - test helpers
     - ``ro_tb_common.sv``, ``ro_tb_faults.sv``
     - register access with its effect on the scoreboard, waits for a quiet link, counter and
       error log checks, and faults placed in the buffer and replay RAMs through their fault hooks

The component files are in ``dv/tb/components``, and the classes in package ``ro_tb_env_pkg``
each hold their own state. The tests are tasks of the top module, in ``dv/tb/tests`` with one file
per subject:

.. list-table::
   :header-rows: 1

   * - Subject
     - File
   * - scheduling and fairness
     - ``ro_tb_sched_tests.sv``
   * - buffer errors and the watchdog
     - ``ro_tb_error_tests.sv``
   * - link and replay
     - ``ro_tb_link_tests.sv``
   * - registers and caps
     - ``ro_tb_register_tests.sv``
   * - resets
     - ``ro_tb_reset_tests.sv``

Random numbers are drawn by functions of ``ro_tb_pkg`` from the calling thread: the crossbar and
the receiver draw from the falling-edge thread, and the tests and the APB driver from the test
thread. Every component object is built before the test thread is seeded, because a new object
takes a draw from the thread that creates it in the simulator.

The division into these components changed no test. The logs of the 141 top-level runs of
``make test-sim`` and of the three runs of ``make long`` were compared with those of the undivided
testbench at the same seeds, MEASURE lines included, and every log was identical. Because no
random draw moved, the figures of the random tests are unchanged as well.

Measurements
------------

The idle-port latency is the number of cycles from the transfer of a head to its flit on the
link, taken only for a head that finds no other accepted packet in the port and a credit and a
replay slot free.

Utilization is the fraction of counted cycles that carry a flit on the link, new or replayed. A
cycle is counted when a stored flit has waited at least 6 cycles (the idle-port latency) and a
credit and a replay slot are free by returns and acknowledges at least 5 cycles old, which the port
must have seen.

The Generalized Relative Fairness Bound follows Definition 2 of "Eligibility-Based Round Robin
for fair and efficient packet scheduling in wormhole switching networks", section 4.2, with
rho_i/C = phi_i/F. W_i counts the new flits of flow i as they leave on the link. phi_i is the
configured quantum of flow i when its first packet is accepted, and F is the sum of these quanta
over the flows that carried traffic. Flow j is continuously backlogged from the arrival of a
packet at the scheduler while it was idle until the tail of its last waiting packet leaves on
the link. For each pair the model keeps the running minimum of W_i/phi_i - W_j/phi_j since the
start of the current backlogged period of j, so the bound is found in one pass. Pairs can be
restricted to a list of flows to keep long runs cheap.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the proof-size design (4 flows, q = 4, L = 4, a 16-flit
buffer). The credit bound, list membership with service within q rounds, the scheduler's side of
the packet queue contract, the replay order and SECDED decoding are complete proofs. The buffer
accounting (depth 18), the whole design's assertions (depth 16) and the identity of replayed
copies (depth 14) are bounded. A task that fails, times out or ends undecided makes the target
fail. ``dv/formal/README.rst`` lists every
property with its engine, result, depth and run time.

The accounting balance rests on invariants over the free bitmap and free count, the flit link
array, the packet queues, the guard's totals, the ingress stage 1, the read engine and the drain
engine, the queue state that the active lists keep for their head flows and the room reserved at
intake, together with a few bits per buffer entry that the checkers keep beside the design (the
flit's position in its packet, its end marks, whether the guard has counted it, whether its
packet was aborted and the flit that links to it), the first packet of each queue and the packet
queued ahead of each head. ``ro_accounting_state`` computes them once. ``ro_accounting_checker``
asserts them as concurrent assertions in every simulation at both sizes, and
``ro_formal_buffer`` as immediate assertions in the proofs.

The complete proof is split at the packet queues. A harness of the intake, the buffer and the
guard, with the scheduler and the egress free, assumes the scheduler's side of the contract
(every arrival appended, a pop only on ``need`` with the popped flow's queue state), and the
``queues`` task proves that side on the real scheduler with the buffer's lookups modelled as the
buffer harness states them. The ``queues`` task is complete. The buffer harness is not: its
induction step gives no answer within 10 minutes (``make formal-buffer``), and ``abc pdr``
proves 25 to 26 of its 50 assertions one at a time (``make formal-buffer_pdr``), so the
accounting proof in ``make formal`` stays bounded. ``dv/formal/README.rst`` lists what closed and
what did not.

Protocol models
---------------

The go-back-N rules of the link were model-checked in Murphi before the replay logic was written.
``make model`` generates each model with Rumur, compiles it with ``-O2 -mcx16`` and runs it. The
run is outside CI, and a model that runs for more than five minutes fails. Fields that hold no
value in a state (empty channel slots, released copies, idle pipeline stages) are undefined, so a
read of one is an error and equal states are not told apart by stale contents.

``link_messages.m`` models the messages. A sender and a receiver exchange flits with a sequence
number and a CRC status over a channel that keeps order, acknowledges come back over a second one,
and credits return on a third path. The sender has a window of 2 and 2 credits, sequence numbers
are taken modulo 4 and 6 flits are sent, so the numbers wrap. Up to 3 faults are injected in any
order and place: a damaged or lost flit, a damaged or lost acknowledge, or a premature timer
expiry. Independent of that budget, one copy in the replay buffer can break for good, so that
every resend of it is damaged. An acknowledge that the sender cannot expect in its state (an ACK
or NAK outside the window) fails an assertion, and so does a flit that the receiver accepts out of
order.

``egress_pipeline.m`` models ``ro_egress`` cycle by cycle at the proof size (``REPLAY_DEPTH`` 4,
``LINK_CREDITS`` 4) with sequence numbers modulo 8. Each step is one clock edge, and its inputs
(a read by the buffer, credits returned, a damaged link flit, a lost or damaged acknowledge, a
broken replay copy) are chosen freely within a budget of 3 faults. It holds the registers of the
unit: credits, window, next and oldest sequence numbers, the two pipeline stages of both read
paths, the replay RAM, the replay pointer, the timer (expiring after 4 cycles) and the repeat count.
The only stall is the wait for the buffer's pipeline to empty before the first replay read, and
there is no bypass. The receiver follows the rules of the specification and answers in the cycle
after it sees a flit.

Both models check the following properties.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - the receiver accepts every flit once, in order, with the data it was sent with
     - assertion
   * - no acknowledge arrives that the sender cannot expect
     - assertion
   * - credits are conserved (held, in flight, at the receiver or on their way back)
     - invariant
   * - at most the window is unacknowledged, and the replay pointer stays inside it
     - invariant
   * - the repeat limit is reached only with a broken replay copy
     - invariant
   * - from every state, all flits can still be delivered and acknowledged, or the link is
       declared broken (this covers deadlock and endless replay)
     - liveness
   * - one RAM access and one flit in s5 per cycle, every link flit with its own data, and the
       order rule of the link (pipeline model only)
     - assertion

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``link_messages``
     - 278,039
     - 1,069,523
     - 3 s
     - no error
   * - ``egress_pipeline``
     - 398,010
     - 2,794,910
     - 37 s
     - no error

The times are wall-clock times with 8 threads.

The models leave out the packet content above the link layer, the CRC arithmetic (a flit is good
or damaged), the buffer's stalls and bank conflicts (a read is issued or not), resets, and
acknowledge delays beyond the channel depth of the message model and the single cycle of the
pipeline model. Timer values other than "after the round trip" and "any time" are not
explored, and neither are windows larger than 4.

Findings
~~~~~~~~

Each finding below was a counterexample of an earlier version of a model or of a variant that
breaks one rule. The rule that removes it is in the specification's "Link interface" section. The
last column names the case of the egress unit test (``tb_egress``) that repeats it on the RTL.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Rule taken
     - Unit test case
   * - An early timer replay starts from flit 0 and the ACK of flit 0 arrives during it. The replay
       then resends a copy that was already released.
     - An acknowledge that covers the next flit of a replay moves the replay to the oldest
       unacknowledged flit.
     - ack during replay
   * - The last ACK of a transfer is lost and the receiver discards the resent copies silently.
       The port replays for ever.
     - The receiver answers a copy with an ACK.
     - lost last ack
   * - A flit is lost together with its credit. Credits are no longer conserved, and the link
       stops after ``LINK_CREDITS`` such losses.
     - The receiver returns a credit for every flit slot, and the physical layer delivers every
       slot.
     - credit model of the testbench, which fails on a credit that does not come back
   * - The receiver NAKs every discarded flit. One damaged flit and the flit behind it give two
       NAKs of one sequence number, and a limit of 1 is reached with a single fault.
     - One NAK per expected sequence number until that flit is accepted.
     - nak
   * - With one NAK per sequence number, a copy that is damaged on every resend is NAKed once and
       then resent by the timer for ever when only NAKs count toward the limit.
     - Replays from one sequence number count toward ``NAK_LIMIT`` whether a NAK or the timer
       started them.
     - nak limit
   * - A timer replay runs while the receiver already holds every flit (two ACKs lost). A resent
       copy is damaged, and the NAK of n leaves the replay pointer behind the oldest flit.
     - The same as the first row, for a NAK as well as an ACK.
     - nak of next during replay
   * - An ACK ends a replay while one replayed flit is already read. That flit leaves, and the
       next new flit follows it with a number more than one higher.
     - Flits already read always leave. The order rule of the link allows a step forward over
       acknowledged flits.
     - ack during replay, and the order assertion of the egress checker

Replay cases of the egress unit test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress unit test drives the unit with a go-back-N receiver that follows the specification's
receiver rules, delays its acknowledges by a set number of cycles and can lose or damage chosen
acknowledges and treat chosen arrivals of a flit as damaged. Every accepted flit is compared with
the flit issued by the buffer model, every copy with its first transmission, and the credits and
the window with a model of their own. The cases run at both sizes.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - nak
     - the fourth flit of a burst damaged
     - one NAK, one replay, no timeout
   * - lost ack, damaged ack
     - two ACKs lost, then two damaged
     - no replay, no timeout
   * - lost last ack
     - the last ACK of a burst lost
     - one timer replay of the last flit only, its copy REPLAY_TIMEOUT + 5 cycles after the
       last accepted ACK
   * - nak during replay
     - the first flit and the first copy of the second damaged, two credits for the replay
     - the second NAK restarts the waiting replay, two replays in all
   * - nak of next during replay
     - every ACK of a burst lost, the first copy damaged, one credit for the timer replay
     - the NAK of the next sequence number ends the replay after one copy
   * - ack during replay
     - a timer shorter than the acknowledge delay, credits returned at 30 %
     - replays that ACKs cut short, every flit delivered once and in order
   * - window full
     - the first of ``REPLAY_DEPTH`` + 2 flits damaged, NAK slower than the window fill
     - ``REPLAY_DEPTH`` copies
   * - credits exhausted
     - the first flit damaged, no credits returned
     - the replay waits 200 cycles without a copy or a timeout, then completes
   * - nak timing
     - one damaged flit with the pipeline empty
     - the first copy 4 cycles after the NAK
   * - single-bit error
     - one bit flipped in a data word and one in the fields of two copies
     - both corrected on replay and counted
   * - broken copy
     - two bits flipped in one word of a copy, and in the fields of the next copy
     - each copy sent as a stomped tail of zero data with a good ``crc``, the link goes on
   * - nak limit
     - the flit damaged on the wire at every arrival, ``NAK_LIMIT`` 2
     - the third replay refused, ``ERR_NAK_LIMIT`` logged and the link silent
   * - first NAK after reset
     - NAK 0 as the first acknowledge after a reset, ``NAK_LIMIT`` 0 and then 1
     - with 0 the replay is refused, logged as type 13 with 0 and ``fatal`` rises; with 1 it
       starts and is counted
   * - acknowledges in chosen cycles
     - an ACK past the replay start in the cycle after the NAK, an ACK of every flit during the
       first replay read, a NAK while two new flits are in flight, an ACK in and after the
       timer's expiry cycle, and a repeated ACK of o-1 in that cycle
     - the replay pointer, the end of the replay and the timer as the specification's tables give

Coverage and CI
---------------

``make coverage`` measures line and branch coverage of the RTL and counts the cover points of the
test plan in Verilator, over the unit and regression lists. The coverage notes in
``dv/coverage`` describe the measurement, the exclusions and the waivers of cover points.

``.ci/run`` installs the packages it needs, fails on a missing tool, and runs ``make ci`` (lint,
test, elab, mutants and coverage) with ``JOBS`` set to the number of cores, then ``make formal``
with as many proofs side by side as there are cores, at most four. A proof needs a core of its
own because its time-out counts wall-clock seconds. The steps run in turn, and the first one that
fails ends the run with a non-zero exit. The test, mutation and coverage runners print their wall
and CPU time, and they and ``make formal`` close with ``N passed, N failed``. The requirements aim at half an hour for CI, and a CI run has 120 minutes.
The coverage notes give the measured CPU time of every step and the estimate for 8 and 2 cores.
