Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and worked
concrete cases through it. A second reading of the plan added six cases. Each row gives the failing
case, its severity, the fix in the design or the reason for none, and the test or run that covers
it. Test names are those of the top-level testbench (``make test``) unless a unit is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Covered by
   * - A lone flow ends a packet and its next head arrives in the same cycle; the buffer popped
       before it appended and granted a freed head.
     - high
     - One order everywhere: append before pop. A pop of an empty queue returns the appended head.
     - ``cut_through``; buffer unit test ``fbuf_lone``
   * - A charge re-enqueue and an activation go to one list in one cycle, ordered both ways in
       different parts of the plan.
     - medium
     - The arriving flow is placed first.
     - ``same_list``; scheduler unit test
   * - A 1-flit packet selected and read in the same cycle was never charged, so RC stopped.
     - high
     - A grant is followed by its first read in the next cycle at the earliest; selection is passed
       through from activation to keep the latency.
     - ``single_idle``, ``latency``
   * - xoff needed a same-cycle reaction from the crossbar.
     - medium
     - A stated reaction time ``XOFF_LAG`` of 2 cycles; a head is discarded only if xoff was high
       from ``XOFF_LAG`` cycles before its first presentation.
     - ``xoff``; ingress unit test
   * - A quarantined flow in no list was never released.
     - high
     - Quarantine acts by the flow's state (see the second review for the final rule).
     - ``ecc_double_hold`` (hold and release), ``ecc_double``
   * - A double-bit error is known only after the next flit was read.
     - high
     - The stomp goes on the packet's last flit in the read pipeline and the drain starts after the
       last read issued.
     - ``ecc_double``, ``ecc_double_arriving``; buffer unit test ``fbuf_stomp``
   * - The stall watchdog dropped healthy packets while credits were exhausted.
     - high
     - The watchdog counts only cycles with a credit and a window slot but no flit to send.
     - ``stall_timeout``; ``stall_waiting`` (a held link loses nothing)
   * - A bit flip in a link pointer could not be recovered.
     - medium
     - Pointer arrays are flops without check bits in this design; a pointer word held in RAM would
       carry SECDED and an uncorrectable one is fatal.
     - no pointer RAM exists, so nothing to test
   * - The replay buffer had no protection.
     - medium
     - Replay copies carry SECDED check bits; more than ``NAK_LIMIT`` replays in a row from one
       sequence number are a fatal link error.
     - egress unit test (replay RAM single-bit error corrected, NAK limit); go-back-N models of
       ``make model``
   * - The scheduler tables needed more ports than their storage had.
     - high
     - A per-table access budget: C and phi each 1R1W, EC read at activation (started in the
       ingress stage) and written at charge, flags in flop vectors, flop register files where more
       ports are needed.
     - ``utilization`` (utilization with 512 flows of 1-flit packets)
   * - The fairness target (2F + 2 L_max) is below EBRR's own bound for the 20-flow load.
     - high
     - None in the design, and the target is kept. The measured figure is reported with the target
       and the paper's bound, and a miss is a known issue.
     - ``fairness``, ``fairness_err``
   * - Long simulation runs were not budgeted.
     - medium
     - Simulation speed is measured and the long runs are placed where CI time allows; the RC wrap
       also runs at the proof size.
     - ``rc_wrap`` at the proof size in ``make test``; ``make long`` runs the 2,000-round fairness
       run and a full-width RC wrap (the full design simulates at 22,000 to 48,000 cycles a second)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - A head held by ``xbar_ready`` while its flow's xoff rises is discarded, although the
       crossbar obeyed.
     - high
     - Fixed in the rule: the lag counts from the head's first presentation, not its transfer.
     - ``xoff_held``; ingress unit test
   * - Quarantine after one double-bit error drains every intact packet of the flow and idles the
       link for hundreds of cycles.
     - high
     - Rule changed: quarantine suspends scheduling only, the damaged packet alone is stomped and
       drained, and the flow returns with a fresh quantum and its queue intact.
     - ``ecc_double``, ``ecc_double_hold``, ``recovery``
   * - A stomp that closes a packet still open at intake corrupts the flow's flit count and can
       hold its xoff for good.
     - high
     - Rule added: the stored flits are counted before the released ones are taken off, and later
       flits of that packet change no count.
     - ``stall_timeout``, ``ecc_double_arriving``; ingress unit test (abort cases)
   * - After a port reset the crossbar's partly sent packet arrives without a head.
     - medium
     - Rule added: a flit with no packet open and no head is discarded and counted without
       allocating an entry.
     - ``headless``
   * - A write that must share the bank being read delays the read, and a 128-flit packet written
       into the last free bank idles the link for 128 cycles.
     - medium
     - Fixed: the read has priority, the buffer stalls the write, and the ingress holds it with
       its skid register and ``xbar_ready`` low.
     - buffer unit test ``fbuf_bank`` (127 read cycles lost before, 0 after); ``utilization``
   * - Deferring the quantum update to selection would apply a value written while the flow is
       backlogged.
     - medium
     - Fixed in the design: phi is copied from the configured quantum into its own table at
       activation, so later writes cannot reach a backlogged flow.
     - ``quantum_backlog``

Review of the changed plan
--------------------------

The plan changed after the reviews above (read priority on bank conflicts, quarantine that keeps
the queue, go-back-N replay, the stall watchdog), so it was reviewed again in the same way, from
the requirements and the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - A double-bit error on a packet's tail is known only after the tail was read and charged,
       and the flit read next may belong to the next packet.
     - high
     - Rule settled: the next flit ends the packet only if it belongs to it; when the tail was
       read before the end takes effect, the tail only gets ``stomp`` and the charge stands.
     - ``ecc_double``; buffer unit test ``fbuf_stomp``
   * - A packet ended early leaves its stored length in the flow count and the guard's total.
     - high
     - Already handled: the drain reports the flits it frees, and both the flow count and the
       guard's total take them off.
     - ``ecc_double``, ``poison``; guard unit test (accounting across drains); accounting proof
       (bounded)
   * - A stall stomp and a missing tail, or a double-bit end and an intake write, meet on one
       packet still arriving in one cycle.
     - high
     - The buffer ends a packet still arriving at intake in the cycle of its end, so nothing of it
       is written later and the drain never waits for a write. The stall and missing-tail meeting
       is checked by a directed buffer test.
     - ``stall_timeout``; buffer unit tests
   * - A write held back by a bank conflict delays the arrival of the heads behind it, which the
       ports do not show exactly.
     - medium
     - The specification states the delay, and which cycles with a held write count. The
       reference model places every arrival by that rule.
     - ``held_write``
   * - Quarantine hold had no release register, no flow state and a counter that never counts,
       and a held flow could fill the buffer.
     - high
     - QUARANTINE_FLOW and QUARANTINE_RELEASE, the QUARANTINED state, counter 7 defined to read 0,
       and a stated limit for FLOW_CAP while holding.
     - ``ecc_double_hold``, ``registers``; scheduler unit tests
   * - The default replay timeout misses the 200-cycle recovery when a NAK is lost.
     - medium
     - REPLAY_TIMEOUT resets to 96, and the receiver's ACK delay is bounded at 16 cycles.
     - ``replay_timeout``, ``recovery``
   * - A timeout shorter than the round trip with a low NAK_LIMIT declares a healthy link broken.
     - medium
     - A nonzero REPLAY_TIMEOUT below 64 is refused with ``pslverr``.
     - register unit test
   * - One uncorrectable replay copy makes the link replay until it is declared broken.
     - medium
     - The copy is resent as a stomped tail of zero data with a correct CRC, so the receiver ends
       the packet and the link goes on.
     - ``replay_broken_copy``; egress unit test; go-back-N models of ``make model``
   * - Register reset values did not fit the proof size.
     - medium
     - Already handled in the design (reset values come from the parameters); the specification
       now states them that way.
     - ``registers`` at the proof size
   * - The plan did not say which unit makes the stall stomp flit, which must take a credit and a
       window slot.
     - medium
     - The buffer sends it in a read slot, so it takes a credit and a window slot like any flit.
     - ``stall_timeout``

The review also listed outcomes that the specification left open (when the watchdog counts, when
the scheduler sees an early end, the order of a release and an arrival, the phi of a fresh quantum
after a parity error, when a flit gets its sequence number, the receiver's ACK delay, the idle
port of the latency rule, and which ``MAX_PKT_LEN`` the ready rule means). Each is now stated in
the specification.

Review of the timing and register changes
-----------------------------------------

Three later changes were reviewed in the same way before their RTL: the selection step without a
packet-queue lookup by the selected flow and the bank stall decided from registers, the
acknowledge path and the replay store in a RAM macro, and the per-flow caps with byte strobes and
the scrub reporting a damaged word once. Changes to the selection step made during its
implementation (the selected flow chosen from three candidates, k found by comparison, the
lookups keyed by registered flows and the fresh flag read by the head of the first occupied list)
were reviewed again afterwards.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - The write enables of the packet-queue head array and of its one and empty vectors still
       followed the list pick, with a fan-out over 512 entries outside the timing estimate.
     - low
     - No pop writes a per-flow array in its own cycle. The head update and the clear of a pop
       are written one cycle later.
     - ``make synth``; buffer checker (shadow of the packet queues on every pop)
   * - With NAK_LIMIT at 0, a first replay whose number equals the held repeat number was let
       through, while the first replay must already be fatal.
     - medium
     - The repeat count is compared only when it is not 0, otherwise the limit of 0 decides.
     - egress unit test (first NAK after reset at NAK_LIMIT 0 and 1); ``nak_limit``
   * - A new range assertion on the replay pointer fired in the first cycle of every replay.
     - low
     - The assertion is checked only after the first cycle of a replay.
     - egress unit test, replay tests
   * - The storage table gave the per-flow counts too few read ports.
     - low
     - Corrected, and the row follows the per-flow cap entries.
     - document only
   * - Top-level tests that passed before would fail until the reference model followed the new
       register map.
     - medium
     - The reference model and the tests follow the specification in the same landing as the RTL.
     - ``registers``, ``xoff``, ``cap_random``, ``strobes`` and the other register tests
   * - The scrub mark was cleared on the late intake write path with a 1,024-way decode.
     - low
     - The mark is cleared one cycle later from registered copies of the write. A scrub read of
       an address in the cycle of its write cannot happen, so no report is lost or repeated.
     - buffer unit test ``fbuf_scrub``; ``make synth``
   * - The microarchitecture said the multiples of phi are registered at selection, which does
       not hold for a 1-flit packet of a newly selected flow charged in the next cycle.
     - low
     - The charge compares are timed from the table read, and the text says so.
     - ``make synth``; ``credit_zero``, ``credit_long``
   * - The selection's state write is moved one cycle late for timing. The harness assumption that
       a dequeued flow is QUEUED read the stored state, which still says QUEUED for the flow
       selected in the cycle before.
     - low
     - The harness tests the architectural state, as the checkers do. No fault was found in the
       design: every reader of the stored state tests only for IDLE or QUARANTINED.
     - ``make formal`` (``credit``, ``lists``, ``top``); scheduler unit test; ``make test``

Review of the arrival lookup and the list pick
----------------------------------------------

Two timing changes of the selection step were written and passed the tests and proofs before
they were reviewed, which reverses the usual order: the state of an arriving flow looked up in s1
into a register, and the list pick that takes k and the re-enqueue's place from the credit
compares without a one-hot k. The review worked cases through the specification and the plan only.
It found no fault in the arrival lookup for an arrival that meets each state write of its flow, two
arrivals back to back, a held write, a flow in service and the first cycles after reset, and none
in the list pick at the credit edges it tried.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - The plan said that a double-bit end enters the list pick beside the k = 0 compare. With
       the first other candidate two or more lists ahead of RC, the pick reads a higher compare,
       so the forced fresh quantum would be lost and a later list selected.
     - high (plan text)
     - The RTL already turns on every compare for a forced fresh quantum (a double-bit end or a
       damaged phi). The plan text now says so.
     - ``ecc_far_list``
   * - The specification gave no list, credit or EC for a released flow, and no order against an
       activation or a re-enqueue of the same cycle.
     - medium
     - The scheduler cycle now states the outcome of a release, and the reference model follows
       it.
     - ``release_meets_requeue``
   * - The plan did not say when the arrival register is loaded.
     - low
     - The lookup is made in the cycle in which the head's write goes ahead, and the plan says so.
     - ``a_arrival_idle`` in the scheduler checker; ``make formal`` (``lists``)

Review of the intake counts
---------------------------

The per-flow flit counts were moved off the path from the egress read permission through the
buffer's write stall into ``xbar_xoff``. The plan counts a tail from its transfer and applies the
packet end and the abort one cycle late from a register. It was reviewed before its RTL by working
cases through the plan, the specification and the microarchitecture. The review found no fault
for a write stalled by the last bank with free entries, the read permission dropping in that
cycle, a cap write meeting a count update, the xoff lag, an early end and a reset in mid-traffic.
Three timing changes were made in the RTL after the review: the in port has one register and a
wait register for a 1-flit head behind a stomp flit, each count register keeps a one-hot select
of its flow, and the drain end is registered like the packet end, with an end and a drain of one
flow merged a cycle ahead. These were reviewed after their RTL, again by working cases through the
plan, the specification and the microarchitecture without reading the RTL. That review found no
fault for a 1-flit head behind a stomp flit with no transfer possible in the wait cycle, an abort
in the cycle after a missing tail, an end and a drain of one flow, a cap write, reset and
underflow. The two questions it left to the RTL (the reading of the abort cycle and the write kept
for one flow) were answered by reading ``ro_ingress``. The rows marked "After the RTL changes"
are the findings of that review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - The first plan counted a tail when it first asked for its write. An over-length cut flit
       was not named as a tail, and the specification judged the cut in the cycle the flit is
       stored, so a register write while the flit was held could turn a counted tail into a body
       flit and leave the count too high.
     - high
     - The count takes the transfer's classification, in which the cut is decided and kept with
       the flit. The specification now judges over-length in the cycle of the transfer, as the
       RTL and the reference model always did.
     - ``overlength``; ingress unit test (cut cases)
   * - A tail behind a held write, or a 1-flit head behind a missing tail whose stomp flit was
       held, was counted after t+3. This held before the change.
     - high
     - The tail is counted in the cycle after its transfer, so it is seen in t+2, and a 1-flit
       head that comes with a stomp flit in t+3.
     - ingress unit test (held tail, stomp with a 1-flit head); ``held_write``, ``held_tail``,
       ``missing_tail``
   * - The plan did not show that the change closes the failing paths, and two synthesis seeds
       had no results.
     - medium
     - All four seeds were measured before the change and the failing endpoints named. The
       endpoints that still follow the write stall were above +401 ps in every seed. After the
       change every ``xbar_xoff`` path starts at a count register of the ingress, with +220, +32
       and +248 ps at seeds 0, 1 and 2, and the worst path from the egress into the ingress ends
       at a count register with +564 ps or more.
     - ``make synth`` at three seeds after the change
   * - The worked case of a head at the admission reserve cannot occur at the proof size.
     - low
     - Worked at full size. At the proof size ``BANK_DEPTH`` equals ``MAX_PKT_LEN``, so no head
       admitted at the reserve can be held on its own write there.
     - ``held_write`` (full size)
   * - The specification still said that a stomp closing an open packet first adds the stored
       flits, which does not hold once the packet's tail was counted at its transfer.
     - low
     - The sentence now gives both cases.
     - ``ecc_double_arriving``, ``stall_timeout``; ingress unit test (abort cases)
   * - The plan moved the expected cycles of passing ingress unit checks to the new RTL.
     - low
     - The checks accept the window that the specification gives (an end uncounted within three
       cycles of its read, a new cap from w+2), instead of one cycle.
     - ingress unit test
   * - After the RTL changes: an abort of the open packet in cycle c meets the transfer of a
       1-flit head of another flow, which counts as a missing tail, and a further 1-flit head is
       transferred in c+1. Or the packet's own tail is transferred in c. The documents did not say
       whether the in port counts a stomp flit or that tail for the aborted packet. Counting it
       leaves the flow's count too high for good, and keeping the head in the wait register meets
       the head of c+1.
     - high
     - No RTL change. The abort closes the packet at intake before the transfer of its cycle is
       classified, so the head is a missing tail without a stomp flit and goes straight to the
       in-port register, and the tail is discarded and not counted. The specification and the
       microarchitecture now state this. A copy of the RTL whose classification ignores the abort
       fails the new unit cases.
     - ingress unit test (a head in c and c+1 after a stall stomp end, the own tail in c with a
       double-bit end and with a stall stomp end). ``stall_timeout``, ``random_errors`` and the
       ECC tests pass, but are not shown to reach this cycle.
   * - After the RTL changes: the registered drain end moves the fall of ``xbar_xoff`` after a
       drain one cycle later, and the interface gave no bound for drained flits.
     - low
     - The interface gives the bound, from the third cycle after the last drained flit is freed.
       The reference model does not compare the flow's ``xbar_xoff`` until four cycles after the
       latest free it allows, so it accepts the bound without checking it.
     - Not checked. ``stall_timeout``, ``ecc_double``, ``ecc_double_arriving`` and
       ``random_errors`` pass under the model's window.
   * - After the RTL changes: no rule said which write is kept when the in, end and drain ports
       update one flow in one cycle. Keeping the end port's write loses the in port's add.
     - low
     - No RTL change. Every update of one flow in one cycle is merged into one write (the in
       port's when it shares the flow, otherwise the end port's), so no change is lost. The
       microarchitecture states the rule, and the checker asserts that every count write equals
       the old count plus every change to that flow. The older abort case applies the tail one
       cycle before the end and the drain end, so it did not meet the three ports in one cycle.
     - ingress unit test (in, end and drain on two flows in one cycle, four combinations); a copy
       of the RTL that keeps the end port's write fails it
   * - After the RTL changes: the reset of the new registers, the cost of the one-hot selects and
       the timing of the in port's select from ``xbar_flit`` were not given.
     - low
     - The microarchitecture gives the valid bits as the only reset state of the count registers,
       with flows, changes and selects used only under them, and the 2,048 select flops. At the
       default seed the in-port and wait select flops are not among the 5,000 worst endpoints
       (all above +572 ps), the worst path from ``xbar_flit`` under the port's input delay ends
       at the in port's length register with +280 ps, and the worst ``xbar_xoff`` endpoint has
       +220 ps. Seeds 1 and 2 were not run again for this row.
     - ``make synth`` (default seed)

Review of the list lookahead and the table words
------------------------------------------------

Two timing changes were planned together and reviewed before their RTL: the active lists keep
their first three flows in registers and look up the successor and the packet-queue state of the
third a cycle ahead (the dequeue loop), and the selected flow's C and phi reach the charge from
registers loaded ahead of it (the charge loop). The review worked cases through the
specification, the microarchitecture and the plan only. It found no fault for a lone flow's 1-flit
packets, one to four flows of 1-flit packets in one list, an arrival in the cycle a list empties,
a charge into the current list, the activation and the re-enqueue meeting in a dequeued list, a
quantum rewritten while the flow is backlogged, a double-bit end, a release in the cycle of a
re-enqueue, the idle-port latency and the owner of the lookahead. Each row below but the last
three was fixed in the plan before the RTL was written. Four timing changes were made during the implementation and were
reviewed after their RTL, from the specification, the microarchitecture and the plan: the lists'
next state prepared for both outcomes of the dequeue and the re-enqueue, the re-enqueue's list
passed one-hot, own copies of the held credit for the selection and the lists, and phi written a
cycle late with forwarding. That review found no fault in the design as described, but three
places where the microarchitecture left open a choice that the changes made necessary. These are
the last three rows. The RTL was then read for each of them and takes the correct option, so only
the text was changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix or status
     - Covered by
   * - A flow moves from the third place to the second in a cycle in which a packet of its flow is
       appended. The buffer's lookup shows a same-cycle append only for an empty queue, so the
       second would keep "one packet" while two are queued, and the second packet would be lost
       when the flow is served.
     - high
     - Every flow that enters the head or the second place takes the append of its own cycle,
       whichever place or port it comes from.
     - ``a_acct_list_head`` in every simulation (the head's state, for every occupied list, so a
       wrong second is seen when it becomes the head); ``random``, ``random_errors``; scheduler
       unit test. No directed test was added.
   * - The worst path of the build that met the clock started at the drain engine's pending flag
       and ran through the read engine's hold and the packet length into the charge sums, which
       the plan did not shorten. Carrying the charge's new credit into the list places and the
       service registers would have lengthened the loop.
     - medium
     - The packet length is taken as the count plus one for an end with a read or an added flit
       and the count for a double-bit end, which equals the old value in every cycle with a
       packet end, so the hold and the egress permission reach the charge only through its valid
       bit. The new credit goes through the held write register with a registered select. The
       static report still misses at two of three seeds, on the fan-out of the late list
       decisions (synthesis notes).
     - ``make synth`` at seeds 0, 1 and 2 (synthesis notes); packet-length checks of the buffer
       and scheduler checkers in every simulation; ``a_select_credit`` of the flow-table checker
       for the held write
   * - A phi rewrite still pending when the flow goes idle and is activated again with a new
       quantum would overwrite the new phi.
     - high, if an activation did not cancel the rewrite
     - The flow table already drops a pending rewrite at an activation of its flow, and a read
       that meets both takes the activation's value. The plan says so.
     - ``a_select_phi`` of the flow-table checker (every selection against the last write). No
       directed test was added.
   * - A second damaged phi found while a rewrite is pending would be repeated or not at the next
       selection depending on where the flow lands in its list.
     - low
     - The re-enqueue words keep the damage flag when the rewrite could not be queued, so the
       next selection repeats FlowInit wherever the flow lands.
     - ``make formal-credit`` (a damaged phi at any selection). No directed test was added.
   * - The testbench's damage of a stored C or phi would miss copies held in the list places, in
       flight or in the service registers.
     - low
     - The testbench damages both stored copies, the words held in the list places (read data in
       flight included, at the next edge) and, for a flow in service, its re-enqueue words,
       through hooks that synthesis does not see. The interface text is unchanged. A word damaged
       after it was copied into a place is found in hardware only at the next read of the stored
       word, which the microarchitecture states.
     - ``flowtab_parity``, ``flowtab_parity_ahead``, ``phi_far_list``; scheduler unit test
   * - A never-written C read into a list after reset has random parity.
     - low
     - The C flag is used only for a selection that is not fresh, as before.
     - the tests that end with the counter check, ``random`` among them (a spurious
       ``flowtab_parity`` count fails it)
   * - The place rules for a dequeue with one or two enqueues were left implicit.
     - low
     - The rule and a table of cases are in the plan, and the microarchitecture gives the rule.
     - ``a_places`` of the list checker in every simulation; ``make formal-lists``
   * - The copies of the held credit were not described. X is re-enqueued with a new C into the
       head of an empty later list while A is selected from the current list. In the next
       cycle A's 1-flit packet is charged and overwrites the held credit, and X is selected from
       that head. X's next charge must start from its own C. It would start from an older value
       if the selection read a copy loaded only by a pass-through, or from A's credit if the
       service registers took the flag instead of the value.
     - low as written, high if built either way
     - No RTL change. Every charge loads the write register and both copies with one enable, a
       place resolves the flag from the lists' copy in the cycle after the re-enqueue (a dequeue
       in that cycle included), and only a pass-through carries the flag into the selection's
       copy. The microarchitecture now says so.
     - ``held_credit_next`` of the scheduler unit test; ``a_held_credit_copies`` of the flow-table
       checker in every simulation
   * - The phi forwarding sentence described the write timing from before phi was written a
       cycle late. Z is activated with a new quantum into the third place of the first occupied
       list, and the head is dequeued in the next cycle, so the lookahead's read of Z in that cycle
       is used at once while the stored phi is still the old one. A selection also follows a phi
       rewrite in the next cycle.
     - low as written, high (a stale phi) if built as the sentence reads
     - No RTL change. The lookahead forwards the phi write of its cycle, the held phi write and a
       pending rewrite, and the release read forwards the writes of the pick cycle and a pending
       rewrite. The microarchitecture now gives this rule and says when a rewrite is pending.
     - ``phi_ahead`` and ``phi_rewrite_select`` of the scheduler unit test; ``a_select_phi`` of
       the flow-table checker
   * - The release on the re-enqueue port was not covered by the one-hot list and the early
       select. R is released with backlog while an arrival activates an idle flow, and Y's packet
       is in service with its tail not read in that cycle. Y's compares point one list ahead, so
       R would join list RC + 1 if it took their one-hot.
     - low as written, high (wrong list) if built that way
     - No RTL change. A release on the re-enqueue port drives the one-hot bit 0 and list RC mod q,
       and the choice between it and the charged flow follows the charge's valid bit late. The
       microarchitecture now says so and no longer calls that select early.
     - ``release_in_service`` of the scheduler unit test, with the release in the middle of the
       packet and in the cycle of its tail, and a check of the list of every such release in the
       whole unit test; ``release_meets_requeue``

Review of the error report paths
--------------------------------

The intake kept one report slot per type, sent one report a cycle and dropped a report whose slot
was still full, so a parity report that waited behind an over-length report of the same cycle was
lost when the next flit's parity report came. A flit read with one corrected and one uncorrectable
word gave a single report of the uncorrectable word. The plan gives every intake report type its
own output register to the guard, two read-path reports to the buffer and eleven sources to the
guard's log. It was reviewed before its RTL from the requirements, the specification and the plan.
The review found no fault for reports meeting in one cycle or in consecutive cycles, a full log
with a pop, parity storms beside framing errors, a flit with both kinds of ECC error, the scrub
report waiting behind read reports, a missing tail whose head is discarded by the xoff rule, the
head-less run rule and a reset in mid-operation. Its three findings were fixed in the plan before
the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Covered by
   * - A parity report, raised at the buffer write, came after the framing reports of later
       transfers in the same cycle, because parity had the lowest rank in the intake.
     - medium
     - Parity ranks first among the intake's reports. Reports of different cycles keep the order
       of the cycles in which they reach the log, which the specification leaves free within its
       window, so the tests compare the log as a set.
     - ingress unit test ``ingress_reports``; ``log_parity_overlength``, ``log_report_meetings``
   * - The planned specification row said that two reports in one cycle are both logged, against
       the egress rule of one link error a cycle, and gave the guard's own stall and accounting
       reports no place in the order.
     - low
     - The row names every source in rank order and keeps the egress and scheduler at one report
       a cycle.
     - ``log_report_meetings``
   * - The plan stated up to 11 reports a cycle and an offset compare of registered values.
     - low
     - At most 9 sources are valid in one cycle (the intake raises at most 3). The offset is a
       prefix count of the cycle's valid bits, and every source is gated by its valid bit and by
       an offset below the room, so no source wraps onto an unread entry.
     - guard unit test, ``make synth``

Review of the two-step log write
--------------------------------

With every report reaching the guard, the path from the intake's report registers through the
rank of each source, the write-pointer add, the entry compare and the 11-way select into the log
entries failed the clock by up to 336 ps in synthesis. The plan splits the write: the accept step
keeps the rank, the room check, the count, the pointers and the overflow flag, and registers each
accepted report with its slot, and the write step stores it a cycle later. The entry at the read
pointer is forwarded from a pending write, so the register block sees every cycle as before. The
review worked the cases by hand and compared a cycle model of the plan with one of the one-step
log over four million random cycles (up to 11 reports a cycle, pops, flag clears and resets
between the steps), with no difference at the ports. Its findings:

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Covered by
   * - The plan argued that no report accepted in a pop cycle can target the freed entry whose
       write is still pending. It can: 8 reports into an empty log, then a pop and 9 reports,
       aims the ninth at entry 0 while the first report's write to it is pending. The result is
       right only because the two writes land on successive edges.
     - low
     - The rule is stated as it is: an accepted slot meets a pending slot only at the read pointer
       in a pop cycle, and the older write lands one edge earlier. The guard checker asserts it.
     - egress unit test (its log cases drive the guard's report inputs)
   * - A register of the pending count had no reader.
     - low
     - Dropped.
     - ``make lint``
   * - A clear of the overflow flag and a refused report in one cycle leave the flag set, so it
       does not rise and IRQ_STATUS.ERRLOG_OVERFLOW is not set again once software has cleared
       it. This is the design's behavior before the plan as well.
     - medium
     - Not changed. Listed in the README's known issues.
     - none
   * - "Error log pop and a new error: both take effect" did not say what a pop of an empty log
       does in the cycle of a report.
     - low
     - The specification says that a pop does nothing when the log is empty in the first cycle of
       its access phase, also when a report is logged in that cycle or the next, as the design
       does.
     - no test (a pop of an empty log that meets a report is not driven)

Open points before release
--------------------------

The known issues and the gaps of the proofs and the reference model were reviewed as a whole
before the first release. Each row gives the finding, what was done and the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Finding
     - Severity
     - Fix or status
     - Covered by
   * - The scheduler step and the bank-conflict stall missed 2.5 ns by 240 ps in the static
       report.
     - high
     - The selection takes the head packet from the active list, the stall is prepared from
       registers, the acknowledge tests compare with o and n, and the selection's state write
       lands a cycle late. The static report still misses by 113 ps on 18 endpoints, and the
       layout estimate meets the clock. The miss is listed in the README.
     - ``make synth``
   * - The replay store was held in flops, split only to stay under the size limit.
     - medium
     - The replay data is one ``fakeram7_64x256`` behind ``ro_ram_sp``, and the check bits and
       fields stay in flops beside it. The storage table of the microarchitecture gives every
       array over 4,096 bits and why each flop array needs flops.
     - replay tests, ``replay_broken_copy``, egress unit test, ``make formal`` (``replay``)
   * - The buffer accounting proof was bounded.
     - medium
     - Strengthening invariants are written and run in every simulation. Counterexamples of the
       induction step showed three gaps in them (the queue state kept for the list heads, the
       room reserved at intake and the stored state of a selected flow), which are now stated.
       The step still does not finish within its time-out, so the proof stays bounded at depth
       18. A third attempt split the proof at the packet queues. The scheduler's side
       (``queues``) is proved without a depth, and the harness of the intake, the buffer and the
       guard still gives no answer within 600 s, with the balance, the flit links and the packet
       queues undecided. The miss is listed in the README.
     - ``make formal`` (``accounting``, ``queues``), ``make formal-accounting_induction``,
       ``make formal-buffer``
   * - The accounting invariants were computed twice, once for simulation and once for the
       proofs, so every change had to be made in both copies.
     - low
     - One module (``ro_accounting_state``) computes the shadow state and the invariants, and the
       simulation checker and the proof harnesses each assert its results in their own form.
     - every top-level simulation (``ro_accounting_checker``); ``make formal`` (``accounting``)
   * - A quarantine release postponed because an activation and a requeue took both list ports in
       its cycle was reached by no test.
     - medium
     - Directed test at both sizes, with a cover point and the reference model counting the
       cycles in which a due release waits.
     - ``release_postponed``; cover point ``c_release_postponed``
   * - A double-bit end on flit k itself, with the other flow two or more lists ahead, was
       reached by no test.
     - medium
     - Directed test at both sizes that returns credits for exactly the reads up to flit k, so
       the packet ends at the damaged flit.
     - ``ecc_end_far_list``; cover point ``c_ecc_end_far_list``
   * - The guard's reaction to an accounting error (log entry of type 14, fatal flag, interrupt)
       was reached by no test, and its cover point's waiver leaned on a bounded proof.
     - medium
     - Unit test of ``ro_guard`` with an imbalance driven into its count inputs. The waiver of the
       top-level cover point now says what was proved and tested.
     - guard unit test (``tb_guard``); ``make formal`` (``accounting``, depth 18)
   * - ``random_errors`` seed 4 failed under Verilator on the over-length count.
     - medium
     - The testbench was wrong: an over-length flit that arrives after its packet was ended early
       is discarded at intake and not counted. Seeds 1 to 16 pass at both sizes in both
       simulators.
     - ``random_errors`` in ``make test`` and ``make coverage``
   * - The reference model placed every arrival two cycles after the transfer, did not accept a
       broken replay copy, and placed one selection a cycle early after a double-bit end.
     - medium
     - The model places arrivals by the held-write rule of the specification, accepts a stomped
       tail of zero data in place of a broken copy, and sees a double-bit end two cycles after the
       damaged read.
     - ``held_write``, ``replay_broken_copy``, ``ecc_double_hold`` seed 22 at the proof size
   * - The scrub reported a damaged word again on every pass and without its flow.
     - low
     - A damaged word is reported once until it is written again. The specification states why
       the scrub gives the address alone.
     - ``scrub_double``; buffer unit test ``fbuf_scrub``
   * - CI took 50 to 62 minutes on 8 cores.
     - medium
     - Each testbench is built once for coverage, the largest generated files are compiled
       without optimization, and the job counts follow the cores.
     - ``.ci/run`` (times in the README)
   * - One cap applied to every flow, and a byte write cleared the other bytes of a register.
     - medium
     - A cap per flow in its own register window, and writes with partial strobes refused with
       ``pslverr``.
     - ``cap_pair``, ``cap_lower``, ``cap_raise``, ``cap_after_reset``, ``cap_range``,
       ``cap_random``, ``strobes``, ``strobe_release``; register unit test
   * - A write whose setup phase fell in the last cycle of the synchronized reset completed
       without effect.
     - medium
     - The registers' access decode has no reset, so that setup phase is still decoded.
     - ``cap_after_reset``
   * - The specification did not say when a damaged credit word is found.
     - low
     - It is found at selection and replaced by phi, and the flow keeps its EC and list.
     - ``flowtab_parity``, ``flowtab_parity_ahead``
   * - A packet of one or two flits whose tail was followed at once by the head of a longer packet
       and then by ``xbar_ready`` low while that packet was open reached the scheduler up to one
       cycle later per low, outside the specification's window after a tail. In one case (full
       size, seed 1) a 1-flit packet of flow 98 was transferred in cycle 3307 and the head of a
       2-flit packet of flow 5 in 3308, with ``xbar_ready`` low from 3309 to 3323. The
       specification placed the arrival of flow 98 in 3309, but the link order showed that it
       reached the scheduler 14 cycles later.
     - medium
     - Specification and reference model, no RTL change. ``xbar_ready`` is a register and shows a
       held write only while two writes are owed, so a write held after a tail shows only once the
       next head is owed as well, and then as a held write of the open packet. The window after a
       tail now goes on with the lows after the next head while its packet is open.
     - ``held_tail``
