Runoff-TM test plan
===================

The top-level testbench (module ``ro_tm_tb``) drives ``ro_tm`` through its ports only. A
crossbar model sends contiguous packets from a pending list with random valid gaps, holds a flit
while ``xbar_ready`` is low and starts a head only if the flow's ``xbar_xoff`` was low
``XOFF_LAG`` cycles earlier. A receiver model returns one credit per flit slot after a
programmable delay, with hold and stall windows, and acknowledges flits after the rest of the
48-cycle loop. It follows the go-back-N rules of the specification (see "Link layer" below). An
APB driver and monitor complete every access and check its single wait state. Every port is
sampled at the falling clock edge and passed to the reference model once per cycle.

The testbench also checks the link on its own, independently of the reference model:

* every new flit has the next sequence number and a correct CRC, every replayed flit equals its
  first transmission, and the fields are zero while ``link_valid`` is low;
* a flit follows the previous one with the next sequence number, at most ``REPLAY_DEPTH`` behind
  it, or ahead of it over acknowledged flits only;
* at most ``LINK_CREDITS`` flits are held downstream and at most ``REPLAY_DEPTH`` are
  unacknowledged;
* inside a packet the link idles no more than two cycles in a row while the next flit has been
  stored and a credit and a replay slot have been free for 5 cycles, unless a replay may run;
* each flow's packets arrive at the receiver in order with the data, length, head, tail and
  stomp marks that its crossbar transfers call for, except the packets that the reference model
  finds discarded for space at their room check;
* ``xbar_xoff`` of every flow agrees with that flow's stored and sent flits and its own cap
  within the timing of the specification;
* ``xbar_ready``, ``link_valid``, ``xbar_xoff``, ``pready`` and ``irq`` are low in reset and in
  the two cycles after it;
* the counters read at the end of each test equal the events that the testbench counted. An
  over-length flit that arrives within 8 cycles before its packet ends early on the link may
  be discarded at intake instead, so ``overlength`` may read lower by one for each such packet.

Running
-------

A test is selected with ``+TEST=<name>`` and its random stream with ``+SEED=<n>``. It ends with
one line, ``TEST <name> PASSED`` or ``TEST <name> FAILED (<n> errors)``, and a failed test ends
the simulation with a fatal error. Measured figures are printed on lines that begin with
``MEASURE``. Each test has a cycle budget, and a test that exceeds it fails. The list that CI
runs is ``dv/tests/cases/regression.txt``, one test, seed and size (full or proof) a line.
``dv/tests/cases/long.txt`` holds the runs of several minutes that stay outside CI, in the same
format. A test named in ``dv/tests/cases/known_issues.txt`` (one test and its reason a line) is
reported as a known issue when it fails and does not fail the run.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Test
     - Effect
   * - ``+UTIL_CYCLES=<n>``
     - ``utilization``, ``utilization_long``
     - measured cycles of each shape (2,000 and 100,000 by default)
   * - ``+UTIL_SHAPE=<name>``
     - ``utilization``, ``utilization_long``
     - runs only the named shape, for example ``flows512_len1to128``
   * - ``+ROUNDS=<n>``
     - ``fairness``, ``fairness_long``
     - frames of the measured phase (50 and 2,000 by default)

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Status
   * - ``smoke``
     - a few packets of four flows
     - passes
   * - ``latency``
     - a head at an idle port leaves within 6 cycles, measured
     - passes (6 cycles)
   * - ``random``
     - up to 64 flows, lengths 1 to L, gaps, credit stalls, lost and damaged ACKs, one cap
       written to every flow of the load, quantum writes during traffic, invalid quanta
     - passes
   * - ``random_errors``
     - the random load with long credit stalls, a small cap on every flow of the load, a lowered
       ``MAX_PKT_LEN``, parity errors, head-less runs and a crossbar that ignores xoff at times
     - passes
   * - ``credit_zero``
     - a packet that brings C to exactly 0 moves the flow to the next round, one flit less keeps
       it in the round
     - passes
   * - ``credit_long``
     - an L-flit packet started with C = 1, the flow waits 1 + floor((L - 1) / phi) rounds
     - passes
   * - ``rc_wrap``
     - a flow reactivated within its round keeps its debt, a flow idle across an RC wrap gets a
       fresh quantum
     - passes (proof size in CI, full size in the long list)
   * - ``quantum_backlog``
     - a quantum rewritten while the flow is backlogged and between activation and selection
       changes nothing until the next activation
     - passes
   * - ``stall_waiting``
     - the link held mid-packet for longer than ``STALL_LIMIT`` with every other flow waiting
     - passes
   * - ``cut_through``
     - a lone flow of 1-flit and 2-flit packets back to back
     - passes
   * - ``same_list``
     - an arrival and a charge into one list swept across each other in time
     - passes
   * - ``single_idle``
     - a 1-flit packet at an idle port followed by a second flow after 0 to 9 cycles
     - passes
   * - ``xoff``
     - a crossbar that obeys xoff loses nothing, one that ignores it has exactly the predicted
       heads discarded and counted
     - passes
   * - ``xoff_held``
     - a head held by backpressure while its flow's xoff rises is not discarded
     - passes
   * - ``cap_pair``
     - caps of 16 and 512 (2 and 8 at the proof size) on two flows under one load with the link
       held until the crossbar stops, three rounds: each flow's xoff against its count and cap,
       the most each flow holds within its cap plus (``XOFF_LAG`` + 4) x ``MAX_PKT_LEN``, both
       xoffs seen high, no other xoff, nothing discarded
     - passes (at most 63 and 559 flits held at the full size, 8 and 14 at the proof size)
   * - ``cap_random``
     - up to 8 flows under random load while caps of those flows are rewritten every 2 to 40
       cycles (0, up to L, up to ``BUF_FLITS``, and out of range), with a crossbar that ignores
       xoff at times: xoff of every flow against the model in every cycle
     - passes (13 to 27 heads discarded for xoff)
   * - ``cap_lower``
     - a cap lowered below the count of a flow with two stored packets and one open: xoff low in
       w+1 and high in w+2, the open packet completes, the next head waits, every packet leaves
     - passes
   * - ``cap_raise``
     - a head sent against a high xoff is discarded, a waiting head is held back, the cap raised
       above the count: xoff high in w+1 and low in w+2, the waiting head is taken
     - passes
   * - ``cap_after_reset``
     - a cap of 0 written by an access that completes in the first cycle allowed after reset:
       xoff low in w+1 and high in w+2, no other xoff, a head sent against it is discarded, the
       cap raised again
     - passes (the access decode of the registers has no reset, so the setup phase in the last
       cycle of the synchronized reset is decoded)
   * - ``cap_range``
     - cap writes above ``BUF_FLITS`` or with upper bits set (values that would read as 0 or 1
       if truncated among them) get ``pslverr``, and the cap and xoff stay as they were
     - passes
   * - ``strobes``
     - writes with ``pstrb`` other than 4'b1111 to a QUANTUM and a CAP entry, CTRL,
       MAX_PKT_LEN, ID, an unmapped address, IRQ_STATUS, ERRLOG_POP, ERRLOG_CTRL and two
       counters: ``pslverr`` and no effect
     - passes
   * - ``strobe_release``
     - a flow held after a double-bit error with CTRL.QUARANTINE_HOLD set stays held through
       QUARANTINE_RELEASE writes with ``pstrb`` 4'b0001 and 4'b0111, then a full write releases it
     - passes
   * - ``apb_read_pwdata``
     - reads with a new ``pwdata`` in the setup cycle and in each access cycle: ID with 0x12345678
       in the setup and first access cycles and 0x9ABCDEF0 in the second, two counters, and
       STATUS, IRQ_STATUS and ERRLOG_POP with an error log entry and its interrupt bit present.
       Reads of a QUANTUM entry, a CAP entry and CTRL change ``pstrb`` as well, which APB4 does
       not allow a requester but the registers must ignore. Every read returns its register, and
       no counter, status bit or log entry is cleared. The register unit test makes the same reads
     - passes
   * - ``release_meets_requeue``
     - with CTRL.QUARANTINE_HOLD set, a flow held after a double-bit error with packets queued is
       released in the cycle in which flow 0 is charged for a 1-flit packet and put back into the
       current list (k = 0), and another held flow in the cycle in which a 1-flit packet activates
       flow 0 at an idle port. The model places the released flow ahead of flow 0 in the first
       case and behind it in the second, and the link must show that order. The write is aimed
       from the timing of the same packets sent alone just before. The model must count at least
       one release of each kind, and a miss is tried again with a new hold, up to four times.
     - passes (each kind met at the first attempt at both sizes, ``make test-sim``)
   * - ``parity``
     - parity errors on head, middle and tail flits, stomp, counter, irq and W1C, and a log entry
       for each with the packet's flow and the lane with wrong parity
     - passes
   * - ``headless``
     - head-less runs at an idle port and after a reset in mid-packet, one log entry per run with
       information 0
     - passes
   * - ``missing_tail``
     - a head while a packet is open ends it with a stomp flit, counter, and a log entry with the
       flow of the ended packet and information 0
     - passes
   * - ``missing_tail_room``
     - behind a held link the buffer fills until heads are refused, then a packet without a tail
       and a head behind it are queued and the link is released after 0 to 8 cycles, up to 40
       rounds. At least 4 room checks of the head after the missing tail must be decisive, that
       is, decided the other way by the reads of one cycle earlier or later
     - passes (seeds 1 and 2). At full size 4 checks of 4 are decisive and all admitted. At the
       proof size 10 and 12 of 14 and 16 checks discard the head for space
   * - ``missing_tail_dropped``
     - as ``missing_tail_room``, but the head after the missing tail has no tail of its own and a
       third packet follows it, and credits return in 20 % of the cycles. At least 4 third heads
       must end a packet that its room check discarded, so they count as missing tails without
       a stomp flit and reach the scheduler 2 cycles after their transfer
     - passes at both sizes, 4 such heads and 8 discards
   * - ``overlength``
     - packets over, at and under a lowered ``MAX_PKT_LEN``, including a limit of 1, and a log
       entry for each cut with its flow and information 0
     - passes
   * - ``ack``
     - damaged, lost and NAK acknowledges, counters, log and irq
     - passes
   * - ``registers``
     - reset values, read and write, read-only writes, out-of-range and unmapped or unaligned
       accesses (the former FLOW_CAP address and the addresses past the CAP window included),
       counter clear, error log overflow and pop (head-less entries with information 0), irq and
       W1C, a cap of 0 on every flow and the
       caps raised again, a release of a flow that is not held and of a flow number out of range
     - passes
   * - ``reset_traffic``
     - resets in mid-traffic of 1 to 5 cycles, then traffic again
     - passes
   * - ``reset_first``
     - a held head taken and an APB access started in the first cycle after reset
     - passes
   * - ``utilization``
     - the sweep of 20 load shapes at a full buffer, 2,000 cycles each, measured
     - passes (1.000 in every shape)
   * - ``utilization_long``
     - the same sweep with 100,000 cycles a shape (long list)
     - passes (1.000 in every shape)
   * - ``fairness``
     - the reference paper's 20-flow load with quanta 19 and 171 over 50 frames, GRFB measured
       and held to the Fairness Theorem bound
     - passes, above the 2F + 2L target (known from the design review)
   * - ``fairness_long``
     - the same load over 2,000 frames (long list)
     - passes, above the 2F + 2L target
   * - ``fairness_err``
     - the ERR counterexample, a 9-flit and 10-flit pair after idle gaps against 1-flit packets
     - passes
   * - ``replay_nak``
     - four link flits damaged under full load, one NAK and one replay each, recovery measured
     - passes
   * - ``replay_lost_ack``
     - every ACK lost for 1, 20, 60 and 120 cycles under full load with ``REPLAY_TIMEOUT`` at
       256, recovery measured
     - passes
   * - ``replay_damaged_ack``
     - every ACK damaged for 1, 20, 60 and 120 cycles under full load with ``REPLAY_TIMEOUT``
       at 256, recovery measured
     - passes
   * - ``replay_timeout``
     - the last ACK of a transfer lost, the timer replays after 96 and after 100 cycles, and a log
       entry for each with flow 0 and the oldest unacknowledged number
     - passes
   * - ``replay_nak_during``
     - a replayed flit damaged and its NAK taken while the replay waits for credits
     - passes
   * - ``replay_window_full``
     - ACKs delayed to 144 cycles so that a NAK finds the window full, the whole window resent,
       ``REPLAY_TIMEOUT`` at 256
     - passes
   * - ``replay_broken_copy``
     - two bits flipped in one data word of a stored copy after the flit left, twice under full
       load, and the flit damaged on the wire so that its NAK replays the copy: the copy leaves as
       a stomped tail of zero data with the stored ``flow``, ``head`` and ``seq`` and a correct
       ``crc``, the receiver takes it and drops the packet's head-less rest, the other copies are
       unchanged, ``ecc_uncorrectable``, ``pkt_sent`` and ``stomp_sent`` count it, ECC_UNCORRECTABLE
       is set and the error log holds only NAK entries
     - passes
   * - ``replay_credits``
     - credits withheld during a replay for longer than the replay timeout, no timer replay
     - passes
   * - ``random_link``
     - the random load with damaged link flits (1 to 8 per 1,000), lost and damaged acknowledges
       and the ACK repeat on or off
     - passes
   * - ``held_write``
     - behind a link without credits, 1-flit packets of one flow alternate with 3-flit packets of
       another until heads are refused, with every other flow's EC rounds ahead. The first flow is
       then read alone while the other flows send short packets and credits return in 30 % of the
       cycles. At least 8 heads of at least 2 flows must arrive behind held writes, and the model
       checks the order of every arrival. Full size only, see "Held writes at the proof size"
     - passes (8 to 11 heads of 3 to 6 flows in both simulators)
   * - ``held_tail``
     - the fill of ``held_write`` with credits returned in 20 % of the cycles, then six flows send
       1-flit and 2-flit packets back to back (up to ``MAX_PKT_LEN`` flits at the proof size),
       mixed with single packets of the remaining flows, which are fresh and join the current
       list. The model sorts the heads placed next to a tail with ``xbar_ready`` low into the three
       cases of "Reference model" in the verification document and counts the decisive ones. At
       full size at least 4 decisive arrivals of each case are needed within 16 rounds. At the
       proof size all 200 rounds run and at least 4 decisive arrivals of the second case are needed
     - passes in the simulator (``make test-sim``) with 4, 112 and 32 decisive arrivals of the
       three cases at seed 1 and 4, 156 and 43 at seed 2 at full size, and 10 and 5 of the second
       case at the proof size. "Limits of the window after a tail" in the verification document
       gives what the test does not catch
   * - ``ecc_single``
     - single-bit faults in random buffer entries, about one per 1,000 reads, under random traffic
       with credit stalls: nothing lost, ``ecc_corrected`` between 1 and twice the faults,
       interrupt, and a first type 5 entry with the address of a damaged entry and a flow of the
       traffic (0 for a scrub report)
     - passes (11 to 15 of 14 to 18 faults corrected, 3 to 6 of 8 to 11 at the proof size)
   * - ``ecc_double``
     - one double-bit fault in a full buffer of long packets: exactly one packet ends at the
       damaged flit or the next, every other packet intact and in order, counted once, recovery
       measured, later packets of the damaged flow delivered, and a log entry with the flow and
       the address of the damaged entry
     - passes
   * - ``ecc_double_arriving``
     - four double-bit faults while a long packet has stopped arriving behind a held link, until
       one ends that packet: its rest is discarded at intake, the flow's next packets and every
       other packet intact
     - passes
   * - ``ecc_double_hold``
     - the same with CTRL.QUARANTINE_HOLD set: the damaged flow's packets stay while every other
       flow drains, QUARANTINE_FLOW names the flow, a write to QUARANTINE_RELEASE lets them go; a
       fault on the stored tail holds nothing and is followed by another fault
     - passes
   * - ``poison``
     - parity errors on head, middle and tail flits of stored packets and of packets still
       arriving: the packet ends at the poisoned flit, its later flits never leave, the flow's
       next packet is intact, and the first log entry has the first poisoned packet's flow and lane
     - passes
   * - ``stall_timeout``
     - the crossbar stops mid-packet with ``STALL_LIMIT`` at 40: the added flit, the discarded
       rest, counter, interrupt, the flow's count and the first log entry with the flits sent
       (the added one included); then the link held for credits for
       800 cycles fires nothing
     - passes (the added flit leaves 41 to 43 cycles after the previous flit)
   * - ``nak_limit``
     - every copy of one flit damaged with ``NAK_LIMIT`` at 2: the flit is sent three times, the
       link goes silent, STATUS.FATAL_LINK, the FATAL interrupt and a type 13 entry with flow 0
       and the flit's number; a reset brings the
       link back
     - passes
   * - ``scrub``
     - ``SCRUB_INTERVAL`` at 2 and single-bit faults in a full buffer behind a held link:
       ``ecc_corrected`` grows by at most the number of faults before the packets leave, the reads
       find no error left, nothing lost
     - passes (13 to 16 of 16 faults corrected before the packets leave, 5 to 8 of 8 at the
       proof size, none found again by the reads)
   * - ``scrub_double``
     - ``SCRUB_INTERVAL`` at 2 and one double-bit fault in a full buffer behind a held link: one
       count and one log entry (type 6, flow 0, the address) over three passes, then the read
       ends the packet and logs the error again with its flow and the address,
       ``ecc_uncorrectable`` 2
     - passes (one report over three passes at both sizes)
   * - ``recovery``
     - the NAK, lost and damaged ACK, double-bit and stall events one after another under the
       full-rate load, recovery measured for each
     - passes
   * - ``ack_timer``
     - a 3-flit packet whose first two flits are acknowledged at once and whose last ACK is placed
       1 cycle before, in and 1 cycle after the cycle in which the replay timer holds 96 (the
       97th cycle after the first ACK): no timer replay for the first two, one counted and logged
       for the third with flow 0 and the number of the last flit
     - passes
   * - ``nak_next_replay``
     - credits and ACKs held until ``LINK_CREDITS`` flits are out, a NAK of the oldest starts a
       replay that waits for credits, then a NAK of the next new number, twice with
       ``REPLAY_TIMEOUT`` at 0: every flit acknowledged, at most three flits resent, traffic goes on,
       and the first NAK logged with flow 0 and its number
     - passes (no flit resent at either size)
   * - ``irq_clear_meet``
     - IRQ_STATUS.LINK cleared by a write that completes from 16 cycles after to 2 cycles before
       an ignored NAK: the bit stays set for a NAK on the port in the write's cycle or later and
       is cleared by a write 16 cycles after the NAK
     - passes (the bit stays set for a NAK up to 2 cycles before the write)
   * - ``log_pop_meet``
     - the error log, holding one damaged-acknowledge entry, popped by a write that completes
       from 6 cycles before to 2 cycles after an ignored NAK: one entry left, the NAK with its
       number
     - passes
   * - ``log_parity_overlength``
     - behind a link without credits, a packet of ``MAX_PKT_LEN`` + 3 flits whose flits
       ``MAX_PKT_LEN`` - 1 and ``MAX_PKT_LEN`` (the over-length cut) have wrong parity on chosen
       lanes, transferred in consecutive cycles: ``parity_error`` 2, ``overlength`` 1, three log
       entries in any order (two of type 1 with the lanes as information, one of type 2 with
       information 0, all of flow 0), no overflow, then the link stream
     - fails: STATUS shows 2 entries, and the parity entry of the cut flit is missing (seeds 1
       to 4 at both sizes in the simulator, seed 1 at full size in Verilator)
   * - ``log_report_meetings``
     - behind a link without credits, packets with wrong parity on every flit on both sides of a
       missing tail, an xoff discard, a head-less run, a missing tail in the cycle of an xoff
       discard, and an over-length cut ended by a head, twice each. The flits that are not stored
       have wrong parity too. Every counted event has its log entry, matched in any order, and
       no overflow. Missing tail and xoff discard entries carry the packet's flow and information 0,
       and head-less entries information 0
     - fails in the last two cases, each time with one entry missing: the parity entry of the
       head that follows the missing tail and xoff discard, and that of the over-length cut
       (seeds 1 to 4 at both sizes in the simulator, seed 1 at full size in Verilator)
   * - ``log_ecc_both``
     - one buffer entry of a stored flit, not among the last two of its packet, damaged with a
       single-bit error in one word and a double-bit error in another, with
       CTRL.QUARANTINE_HOLD set: the packet ends at that flit or the next, the flow is held and
       released, ``ecc_corrected`` and ``ecc_uncorrectable`` 1 each, both interrupt bits, and
       log entries of types 5 and 6, each with the flow and the address
     - fails: STATUS shows 1 entry, and the type 5 entry is missing (seeds 1 to 4 at both
       sizes in the simulator, seed 1 at full size in Verilator)
   * - ``flowtab_parity``
     - the credit word of an idle flow with C = 1 and EC = RC damaged through the flow table's
       fault hook, then that flow and another sending 1-flit packets behind a held link with
       CTRL.QUARANTINE_HOLD set, for two flows in turn: one ``flowtab_parity`` count, log type 8
       with the flow and exactly one place of the check (the credit and the EC RAM are both
       damaged, so the selection, the activation or the aging sweep may find it first), FLOWTAB
       interrupt, nothing lost or held, the order checked by the model with C = phi at the
       selection
     - passes
   * - ``flowtab_parity_ahead``
     - the same after a packet of a whole quantum, so that EC is one round ahead of RC: the flow
       keeps its EC and list and is served in that later round with C = phi
     - passes
   * - ``ecc_far_list``
     - a fresh end by a double-bit error while the current list is empty and the only other
       candidate waits d lists ahead, for every d that one charge can reach (see "Fresh ends
       ahead of a far list"): the damaged flow comes back into list RC and its next packet
       leaves ahead of the other flow's, counted by the model for each d, and a type 6 entry with
       the flow and the damaged address
     - passes (one case at each d from 1 to 7 at full size and 1 to 2 at the proof size, seeds
       1 to 3, ``make test-sim``)
   * - ``phi_far_list``
     - the same with a damaged phi found at the selection instead of the double-bit error: the
       whole packet leaves, one ``flowtab_parity`` count and log type 8 with the flow and
       information 1 (selection)
     - passes (as ``ecc_far_list``)
   * - ``ecc_end_far_list``
     - the case of ``ecc_far_list`` for every d that a charge of k flits can reach, with the
       double-bit end on flit k itself: credits are returned for exactly the reads up to flit k,
       so flit k + 1 is not read in the cycle after it (see "Fresh ends ahead of a far list").
       A's first packet must leave k flits long, the model must count the case for each d,
       ``c_ecc_end_far_list`` (d of 2 or more) must be hit, and a type 6 entry must give the flow
       and the damaged address
     - passes (one case at each d from 1 to 7 at full size and 1 to 2 at the proof size, seeds 1
       to 4, ``make test-sim``)
   * - ``release_postponed``
     - with CTRL.QUARANTINE_HOLD set, the release of a held flow falls due in a cycle in which the
       head of an idle flow arrives and flow 0 is charged for a 1-flit packet with another one
       queued (see "Release postponed by both list ports"). The model must count a due release
       that waits, the link must show the arriving flow, one packet of flow 0 and then the held
       flow, and ``c_release_postponed`` must be hit. Each attempt starts from a reset, and up to
       eight are made
     - passes (met at the first attempt at full size, seeds 1 to 4, and at the first to third
       attempt at the proof size, ``make test-sim``)

Fresh ends ahead of a far list
------------------------------

A packet that ends in a fresh quantum (a double-bit error, or a damaged phi at the selection) puts
its flow back into list RC with k forced to 0. When the current list is then empty apart from that
flow and the next occupied list lies d lists ahead, the flow must be selected again before that
list. ``ecc_far_list`` and ``phi_far_list`` build this case after a reset and an optional random
advance of RC. Flows A and B have ``QUANTUM_MIN`` as quantum and are queued behind a blocker on a
held link, B ahead of A, each with a short second packet. B's first packet is charged into list
RC + d. A's first packet of ``MAX_PKT_LEN`` flits then ends in a fresh quantum. A's credit and the
damaged flit are chosen so that the charge which the fresh quantum replaces would have sent A to
list RC + d or later. An implementation that chose the next flow from the credit compare without
the forced k = 0 would then serve B first.

At full size (phi = 19) the damaged flit is flit 100, so A is charged for 101 flits, or a later
flit where d needs a larger charge. In these two tests flit k + 1 is read in the cycle after flit k,
so the packet ends at flit k + 1. With d = 3, B's first packet has 60 flits,
which is the case of the design review of the scheduler. For d = 7 both flows first send
phi - 1 flits, so that they start with C = 1. At the proof size (phi = 2, L = 4) the damaged flit
is flit 2 of 4 and A starts with C = 1 for d = 2. One charge moves a flow at most
1 + floor((L - 1) / phi) lists ahead, which is 7 at full size but 2 at the proof size, so d = q - 1
= 3 cannot arise there.

The reference model counts each such end, by d, when the flow was requeued alone into the empty
current list, no arrival came in that cycle and the flow was selected in that cycle, and the test
fails for any d without a case after three attempts. The model's order check decides the link
order. The damaged flit's buffer entry is found by watching the write ports (``ce``, ``we``,
``addr`` and ``wdata``) of the four bank RAM models at the falling edge for that flit's data. The
phi word is damaged through ``dut.u_flowtab.u_phi_ram`` while A waits in its list, after its
activation has written the word.

``ecc_end_far_list`` ends A's packet at the damaged flit itself. Once the blocker has used up
the link credits, the receiver model keeps every returned credit back and lets through exactly
as many as there are reads up to flit k (the blocker's unread flits, B's first packet and k flits
of A), one after another from the oldest. The read engine then has no credit in the cycle after
flit k, and the other credits are returned 16 cycles after the end has left. The charge that the
fresh quantum replaces is then for k flits, so at full size k is 100 for d from 1 to 5 and 114 for
d = 6, and A starts with C = 1 and k = 115 for d = 7. At the proof size k is 2 for d = 1, and for
d = 2 A starts with C = 1 and k is 3, the last flit before the tail.

Release postponed by both list ports
------------------------------------

A release that falls due in a cycle in which an arrival activates an idle flow and a charge
requeues a backlogged flow waits for the next cycle with a free list port. ``release_postponed``
builds that cycle after a reset and a hold taken as in ``release_meets_requeue``. Flow 0 then
sends ``LINK_CREDITS`` + 3 one-flit packets while the receiver model keeps every returned credit
back, so the port sends ``LINK_CREDITS`` of them and waits with flow 0's next packet selected.
One credit is returned, and the cycle of the read that it allows is taken from the link, 3 cycles
before the flit leaves. A second credit is placed so that the next read falls in a chosen cycle
m, in which flow 0 is charged with one packet still queued. The head of an unused flow X is
transferred in cycle m - 2 and the release write completes in cycle m - 2, so the arrival and the
due release both reach the scheduler in m. Every flow has ``QUANTUM_MAX`` as quantum, so the
charge leaves flow 0 in the current list, and X is fresh. By the specification X is placed ahead
of flow 0 in the current list in cycle m and selected, and the released flow is appended behind
flow 0 in cycle m + 1, so the link shows X, one packet of flow 0 and then the held flow. A release
applied in m would have put the held flow between X and flow 0.

At the proof size the held flow's packets can take up to 12 of the 16 entries. An attempt whose
held flow holds more than ``BUF_FLITS`` - ``MAX_PKT_LEN`` - 3 flits leaves no room for flow 0's
queued packets and X's head, so it is dropped and the test starts again from a reset.

Held writes at the proof size
-----------------------------

At the proof size a head needs ``MAX_PKT_LEN`` = 4 free entries, as many as one bank holds. A
write is held back only while every free entry is in the bank being read, and that bank then has
at most 3 free entries, because one of its entries is being read. A write can therefore be held
only inside a packet of two or more flits, in the few cycles in which the reads of one bank have
freed its other entries while the rest of the buffer is full. The flow read from that bank runs
out of packets at the same time, since its packets fill that bank, and the scheduler then turns
to the flows that fill the other banks and frees entries there. The stimulus of ``held_write``
and ``held_tail`` holds no write at the proof size (``held_tail`` at the proof size reports 0
heads behind held writes), and variants with other packet lengths and credit rates that were
tried held a write too seldom for a check. ``held_write`` therefore runs at full size only, and
the proof-size runs of ``held_tail`` check the arrivals after a tail that follow a low
``xbar_ready`` for lack of room. Those arrivals fall in the window after a tail, and the link
tested 58 and 54 of them at seeds 1 and 2, all in the first cycle of the window (``make test``).

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result (full size)
   * - latency at an idle port
     - at most 6 cycles
     - 6 cycles
   * - utilization, worst of the 20 shapes, 2,000 cycles a shape
     - at least 0.99
     - 1.000
   * - utilization, worst of the 20 shapes, 100,000 cycles a shape
     - at least 0.99
     - 1.000
   * - GRFB, 20-flow load, 50 frames
     - at most 4,056
     - 22,600
   * - GRFB, 20-flow load, 2,000 frames
     - at most 4,056
     - 25,500
   * - GRFB, ERR counterexample, 200 pairs
     - at most 96
     - 68

Link layer
~~~~~~~~~~

The receiver model keeps the sequence number e that it expects next. A flit with a good CRC and
``seq`` = e is accepted and passed to the scoreboard, and an ACK of e-1 is queued. A damaged flit
or a flit after a gap is discarded with a NAK of e, unless a NAK of e is still pending. A copy of
an accepted flit is discarded and answers with an ACK of e-1. Damage is decided by the testbench
on the wire, either for chosen flits (a new flit or a given retransmission of it) or at random.
Acknowledges leave in the order they were queued, after the rest of the loop, and ACKs that are
due together are merged. While the port has not taken the last ACK and no acknowledge is in
flight, the receiver repeats that ACK every 64 cycles, so a lost ACK costs no timer replay. The
``replay_timeout`` test turns the repeat off.

A test can also place an acknowledge of its own for a chosen cycle: an ACK or NAK of a given flit,
a NAK of a number outside o .. n, which the port counts and logs but ignores, or a damaged
acknowledge. It replaces whatever the receiver would send in that cycle, so these tests hold the
receiver's acknowledges or run without traffic.

Replays are predicted exactly in the directed tests, where each NAK starts one replay. The
``replay`` and ``replay_timeout`` counters are not compared where any acknowledge may be lost,
because the ACK repeat every 64 cycles can come after a replay timeout near its reset value of 96.
The tests that need exact replay counts through long outages raise ``REPLAY_TIMEOUT`` to 256.

After a link event the test waits for 32 accepted new flits in consecutive cycles under a load of
8 flows with 1- to 3-flit packets. The time from the event to the first of those flits is printed
as ``MEASURE recovery <cycles> event <name>`` and must be at most 200 cycles. The event is the
damaged flit for ``nak``, the end of the outage for ``lost_ack`` and ``damaged_ack``, the first
replayed flit for ``timeout`` and ``window_full``, the return of credits for ``nak_during_replay``
and ``credits``, the first stomped flit for ``ecc_double`` and the watchdog flit for
``stall_timeout``. At the proof size four credits cannot carry full rate, so a run there needs
only 32 accepted new flits and the limit is not applied.

.. list-table::
   :header-rows: 1

   * - Event
     - Recovery (full size)
     - Recovery (proof size)
   * - ``nak``
     - 96
     - 26 to 28
   * - ``lost_ack`` (1 to 120 cycles)
     - 1 to 56
     - 15 to 70
   * - ``damaged_ack`` (1 to 120 cycles)
     - 1 to 56
     - 15 to 70
   * - ``timeout``
     - 9 to 18
     - 22
   * - ``nak_during_replay``
     - 50 to 52
     - 23 to 25
   * - ``window_full``
     - 148
     - 162
   * - ``credits``
     - 44 to 45
     - 20
   * - ``ecc_double``
     - 0 to 3
     - 14 to 16
   * - ``stall_timeout`` (16-flit packet cut after 4 flits)
     - 0 to 20
     - 19 to 24

The requirement (README, "Measured results") counts full rate from its event, the error, NAK,
lost or damaged ACK, timer expiry or stall, as a flit in every cycle that the receiver accepts, a
replayed flit that it had discarded included. This measure counts new flits only, so the replayed
flits that the receiver accepts ahead of the run add to its figure. For ``lost_ack``,
``damaged_ack``, ``timeout``, ``window_full``, ``nak_during_replay`` and ``credits`` it starts
after the requirement's event, and the time between the two is not counted.

The ``recovery`` test runs the ``nak``, ``lost_ack``, ``damaged_ack`` (60 cycles), ``ecc_double``
and ``stall_timeout`` events in one simulation. The ``ecc_double`` and ``stall_timeout`` figures
come from it and from ``ecc_double`` over seeds 1 to 8. The replay timer started the replay 100
cycles after the last accepted acknowledge with ``REPLAY_TIMEOUT`` at 96, and 104 to 105 cycles
after it at 100, within the 10 cycles that the test allows for the start and the read pipeline.
With the window full, all 64 flits were resent.

Utilization
~~~~~~~~~~~

The requirement is a flit on the link in at least 99% of the cycles in which a flow is backlogged
and credits are available, for 1- to 128-flit packets from 1 to 512 flows. The test sweeps
flows 1, 2, 8, 64 and 512 against packet lengths of 1, 2 to 3, 1 to 128 (uniform) and 128 flits.
The one-flow 1-flit case is the shape ``flows1_len1``. Packets are given to the flows in turn.
For each shape the link is held until ``xbar_ready`` drops, so the buffer is full. Then the
receiver returns every credit one cycle after its flit and acknowledges every cycle, while the
crossbar sends back to back and keeps the buffer full. A cycle is counted as the reference model
counts it: a stored flit has waited at least the idle-port latency, and a credit and a replay slot
are sure to be visible to the port (returns and acknowledges at least 5 cycles old).
Utilization is the share of counted cycles with ``link_valid`` high, taken from the release of
the link for the measured cycles of the shape. The test prints one ``MEASURE utilization <x>
shape <name>`` line a shape and ``MEASURE utilization_worst <x> shape <name>`` at the end, and
fails if any shape is below 0.99. At the proof size four credits cannot cover the credit loop, so
the link is never saturated and the figures are not meaningful.

Every shape measures 1.000 with both windows.

Fairness
~~~~~~~~

The GRFB is computed by Definition 2 of "Eligibility-Based Round Robin for fair and efficient
packet scheduling in wormhole switching networks" with rho_i/C = phi_i/F, over intervals in
which the second flow has an accepted packet that has not left. The target is 2F + 2L with F the
sum of the workload's quanta and L its longest packet. The paper's Fairness Theorem bounds the
GRFB of a pair by F (1 + (L_i - 1)/phi_i + (L_j - 1)/phi_j), which is largest for the two
smallest quanta.

.. list-table::
   :header-rows: 1

   * - Load
     - F
     - L
     - Target 2F + 2L
     - Theorem bound
     - Measured
   * - section 5, 10 flows at phi 19 and 10 at phi 171, 50 frames
     - 1,900
     - 128
     - 4,056
     - 27,300
     - 22,600
   * - section 5, 2,000 frames
     - 1,900
     - 128
     - 4,056
     - 27,300
     - 25,500
   * - ERR counterexample, 2 flows at phi 19
     - 38
     - 10
     - 96
     - 74
     - 68

The section 5 load misses the target by a factor of five to six, as the design review expected,
because one 41-flit packet of a flow with phi = 19 already scores more than 4,056. The measured
figures stay below the theorem bound. The test fails only when the GRFB exceeds the theorem bound
by more than 5 flits of the smallest quantum's weight (5F/phi_min, 500 for the section 5 load). The
measure is taken at the link, while the scheduler sees a head 2 cycles after its transfer and reads
a tail 3 cycles before it leaves, so the flits of those 5 cycles can add to the link-side figure.
At the proof size the same load (3 flows, phi 7, L = 4) measures 33 to 45 against a theorem bound
of 39.

Long runs
~~~~~~~~~

The runs of ``dv/tests/cases/long.txt`` take minutes and stay outside CI. Their times were taken
with the three runs in parallel on one machine, which took 93 s in all.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time
     - Cycles per second
   * - ``utilization_long``
     - 2,038,000
     - 93 s
     - 22,000
   * - ``fairness_long``
     - 3,802,000
     - 79 s
     - 48,000
   * - ``rc_wrap`` (full size)
     - 939,000
     - 29 s
     - 32,000

The speed of the full design depends on the load, because the testbench and the reference model
do more work per cycle with 1-flit packets than with long ones.

Fault injection
---------------

Buffer faults are placed through a test hook of the RAM models. Each of the four banks is a model
at ``dut.u_fbuf.g_bank[b].u_ram`` (b = 0 to 3) with a function ``flip_bit(index, bit_index)``,
which inverts one stored bit of entry ``index`` (0 to ``BANK_DEPTH`` - 1) until that entry is
written again. The 288-bit word holds the data in bits 255:0, with 64-bit word w in bits
64w+63:64w, and the check byte of word w in bits 256+8w+7:256+8w. A single-bit fault inverts one
of the 72 bits of a code word and a double-bit fault two bits of the same code word.

Replay copies are damaged through the same hook of the replay RAM at
``dut.u_egress.g_data_column[1].u_replay_data``, whose slot is the copy's sequence number modulo
``REPLAY_DEPTH``. ``replay_broken_copy`` inverts bits 3 and 40 of a slot, two bits of one data
word. The hook is reached through one function of the testbench (``flip_replay_bit``), so only
that line follows the instance when the replay store moves.

The flow table's credit words are damaged through the same hook of
``dut.u_flowtab.u_credit_ram``, one entry per flow, whose fault lasts until the flow's credit is
written again.
The phi words are damaged in the same way through ``dut.u_flowtab.u_phi_ram``.

Apart from the far-list tests above, the testbench does not follow which entry holds which flit,
so it picks random entries and reads the effect from the link and the counters. An entry is hit at most once per test, because two faults
in one code word would make a single-bit test uncorrectable. The single-bit faults of
``ecc_single`` are placed only while at least a quarter of the buffer is in use. A double-bit
fault is placed in a buffer filled behind a held link, so that it almost always lands in a
stored flit. When no packet ends early by the time the buffer has drained, the fault is taken to
have landed in a free entry and the test tries again, up to six times. The scrub is switched off
in the double-bit tests, so ``ecc_uncorrectable`` counts the damaged read alone.

``scrub_double`` keeps the scrub on and reads the result from the counter instead. When a pass
after the fault adds no count, the entry was free and another one is damaged, up to eight
times.

The specification does not give the order of banks in a logged buffer address, so every test that
checks one accepts the bank as the high or as the low address bits.

The reference model runs in every test. In the tests that damage the buffer RAM (``ecc_single``,
``scrub``, ``scrub_double``, ``strobe_release``, ``release_meets_requeue``, ``release_postponed``,
``recovery``, ``log_ecc_both``, the far-list tests and the ``ecc_double`` tests) it is told so,
and then accepts an early end that no port event explains. The testbench also checks early ends
itself and accepts them only where
a test expects them. The watchdog flit must follow the last flit that arrived, carry zero data and
leave 32 to 48 cycles after the previous flit of its packet with ``STALL_LIMIT`` at 40. A double-bit
fault ends the packet at flit k with ``tail`` and ``stomp``, or flit k leaves as it is and flit k+1
ends the packet. After an early end the rest of a packet that is still arriving must be discarded at
intake, and the packet is not counted in ``pkt_in``. The intake is cut when the last flit is read, 3
cycles before the link shows the end, so the testbench leaves ``flit_in`` and ``pkt_in`` unchecked
when the packet's last transfer came less than 8 cycles before its end on the link.

Cover points
------------

The cover points are cover properties and covergroups of the checker module ``ro_cover``, which
is bound to ``ro_tm``. They run in every top-level test in both simulators, and Verilator counts
them in ``make coverage`` (see "Cover points" in the coverage notes). Each point must be hit by at least one run of
the unit or regression list, or be listed with its reason in ``dv/coverage/cover_waivers.txt``.
A point is named by its label, or for a covergroup by group, point and bin. The signals are those
of the ``ro_tm`` scope, mostly unit ports, so that a point can be moved to a renamed signal.
``u_ebrr.credit_s2`` (the credit before a charge) and the egress state registers ``credit_q``,
``window_q``, ``next_seq_q``, ``oldest_seq_q``, ``replay_active_q``, ``replay_seq_q`` and
``timer_q`` are the only internal signals used. The list is open for points on the per-flow caps
and the byte strobes.

A charge below is a cycle with ``ebrr_flowtab_charge_valid_s2`` high and no ECC end
(``fbuf_pkt_end_s3.ecc_error`` low), k is ``ebrr_flowtab_charge_ec_s2`` - ``ebrr_flowtab_round``,
an activation is ``ebrr_flowtab_activate_valid_s2``, and an accepted acknowledge follows the
table of "Acknowledges" in the interface specification, from ``ack``, ``oldest_seq_q`` and
``next_seq_q``.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Hit by
   * - ``c_credit_zero``
     - a charge with the credit before it (``u_ebrr.credit_s2``) equal to the length
       (``fbuf_pkt_end_s3.len``), so C becomes exactly 0
     - ``credit_zero`` and others
   * - ``c_credit_long``
     - a charge of an ``MAX_PKT_LEN``-flit packet with C = 1 before it
     - ``credit_long``
   * - ``c_wrap_fresh``
     - an activation with ``flowtab_ebrr_arrival_fresh_s2`` high of a flow whose last charge lies
       2^(``RC_W``-1) or more rounds back, counted from ``ebrr_flowtab_round``, where the serial
       order of RC and EC has turned
     - ``rc_wrap`` and ``registers`` (proof size)
   * - ``c_round_debt_kept``
     - an activation that is not fresh and keeps an EC (``flowtab_ebrr_arrival_ec_s2``) other
       than RC
     - ``rc_wrap``, ``fairness`` and others
   * - ``c_quantum_backlog``
     - ``csr_sched_quantum_write_valid`` for a flow whose ``ebrr_flowtab_flow_idle`` bit is low
     - ``quantum_backlog``, ``random``
   * - ``c_stall_waiting``
     - ``link_valid`` low inside a packet on the link with no link credit (``credit_q`` = 0) and
       no idle flow, that is one flow in service and ``NUM_FLOWS`` - 1 waiting
     - ``stall_waiting``
   * - ``c_meet_arrival_charge_list``
     - ``ebrr_alist_activate_valid_s2`` and ``ebrr_alist_requeue_valid_s2`` for two flows into
       one list
     - ``same_list``, ``fairness_err`` and others
   * - ``c_meet_arrival_charged_flow``
     - ``ing_sched_arrival_valid_s2`` for the flow of a charge in the same cycle
     - ``cut_through`` and others
   * - ``c_meet_arrival_select``
     - an activation and ``ebrr_flowtab_select_valid_s2`` of the same flow
     - ``single_idle`` and others
   * - ``c_meet_charge_select``
     - a charge that requeues its flow while the current list is empty
       (``alist_ebrr_occupied``), and the selection of that flow in the same cycle
     - ``cut_through`` and others
   * - ``c_meet_append_pop``
     - ``sched_fbuf_append_valid_s2`` and ``sched_fbuf_pop_valid_s2`` of the same flow
     - ``cut_through`` and others
   * - ``c_meet_quantum_activate``
     - an activation of a flow with ``csr_sched_quantum_write_valid`` for it in the same or the
       previous cycle
     - ``random`` and ``random_errors`` (proof size)
   * - ``c_meet_counter_clear``
     - an APB write completing to a counter (``paddr`` in 0x0100 .. 0x01FC) while the counter's
       event bit of ``all_events`` is set
     - ``registers``
   * - ``c_meet_irq_clear``
     - an APB write completing to IRQ_STATUS with a 1 in a bit whose event is set in
       ``all_events`` in that cycle
     - ``irq_clear_meet``
   * - ``c_meet_log_pop``
     - ``csr_guard_log_pop`` while a report reaches the error log
     - ``log_pop_meet``
   * - ``c_meet_log_two``
     - two or more reports to the error log in one cycle (the bits of ``ing_guard_err_valid``
       and ``fbuf_guard_err_valid``, ``sched_guard_err_valid``, ``egr_guard_err_valid``, the
       watchdog end, the accounting fault)
     - ``random_errors``
   * - ``c_link_ack_timer``
     - an accepted acknowledge in a cycle in which ``timer_q`` has reached ``REPLAY_TIMEOUT``
     - ``ack_timer``
   * - ``c_link_nak_reading``
     - an accepted NAK that starts a replay while a new flit read in that cycle or the two before
       (``fbuf_egr_read_issue_s3``) has not left
     - ``random_link``, ``nak_limit`` and others
   * - ``c_link_nak_replay``
     - an accepted NAK that starts a replay while ``replay_active_q`` is high
     - ``replay_nak_during``
   * - ``c_link_ack_past_replay``
     - an accepted acknowledge during a replay that acknowledges the flit at ``replay_seq_q``
     - ``ack`` (proof size)
   * - ``c_link_nak_next_replay``
     - an accepted NAK of ``next_seq_q`` during a replay
     - ``nak_next_replay``
   * - ``c_link_window_full``
     - a replay that starts with ``window_q`` at ``REPLAY_DEPTH``
     - ``random_link``
   * - ``c_link_credits_replay``
     - ``replay_active_q`` high with ``credit_q`` at 0
     - ``replay_credits``, ``replay_nak_during``
   * - ``c_link_ack_credit_read``
     - an accepted acknowledge, a credit return and ``fbuf_egr_read_issue_s3`` in one cycle
     - most tests
   * - ``c_replay_nak``, ``c_replay_timer``
     - ``egr_events.replay`` without and with ``egr_events.replay_timeout``
     - ``replay_nak``, ``replay_timeout`` and others
   * - ``c_error_<type>``
     - a report of that type to the error log, one point for each of the 15 types
     - see below
   * - ``c_release_postponed``
     - a release that is due and not applied while ``ebrr_alist_activate_valid_s2`` and
       ``ebrr_alist_requeue_valid_s2`` are both high. The release is due from the second cycle
       after ``csr_sched_release_valid`` for a flow held by an end with ``ecc_error`` under
       CTRL.QUARANTINE_HOLD, until ``ebrr_flowtab_release_valid_s2`` for that flow, and not in
       the cycle after another release
     - ``release_postponed``
   * - ``c_ecc_end_far_list``
     - a packet end with ``ecc_error`` and no read (``fbuf_egr_read_issue_s3``) in the cycle
       before it, whose flow is requeued into the current list and selected in that cycle with no
       activation, while the current list and the next one are empty and a later list is occupied
       (``alist_ebrr_occupied``)
     - ``ecc_end_far_list``
   * - ``c_reset_first_xbar``
     - a crossbar transfer in the first cycle with ``xbar_ready`` high after ``rst_n`` rose
     - ``reset_first``, ``reset_traffic``
   * - ``c_reset_first_apb``
     - the setup phase of an APB access (``psel`` high, ``penable`` low) in that cycle
     - ``reset_first``
   * - ``c_reset_traffic``
     - ``rst_n`` low after a cycle with a packet open on the link, a flit on the link or
       ``xbar_valid`` high
     - ``reset_traffic``, ``headless``
   * - ``cg_charge_k.cp_k.k[i]``
     - a charge with k = i, for i from 0 to q - 1
     - k = 7 by ``credit_long`` and ``fairness``, the others by ``random``
   * - ``cg_current_list.x_list_arrival``
     - a selection from list i (``ebrr_alist_dequeue_list_s2``) without (``arrival[0]``) and
       with (``arrival[1]``) an activation into that list in the same cycle, for each list i
     - ``fairness``, ``random`` and others

``ro_cover`` counts the hits of ``c_release_postponed`` and ``c_ecc_end_far_list`` in
``release_postponed_hits`` and ``ecc_end_far_hits``. The tests that aim at these meetings read
the counts at the end and fail when they are 0, so the meeting is checked in the simulator too.

The error types are reported by ``parity`` (1), ``overlength`` (2), ``missing_tail`` (3),
``headless`` (4), ``ecc_single`` and ``scrub`` (5), the ``ecc_double`` tests (6),
``flowtab_parity`` (8), ``stall_timeout`` (9), ``ack`` and ``random`` (10), ``random_link`` and
``nak_limit`` (11 to 13) and ``xoff`` (15). Type 7 is not used. Type 14 (accounting) is waived
at the top level and reported in the guard unit test (``tb_guard``).

One point is waived, with the test that would hit it:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
     - Test that would hit it
   * - ``c_error_accounting``
     - the balance breaks only after a fault in the buffer's counters or links. The testbench
       places faults only in the buffer data, replay copy and flow table credit and phi RAMs,
       which leave the balance intact. The bounded accounting proof of ``make formal`` shows
       the balance for 18 cycles from reset, and ``tb_guard`` drives an imbalance into the
       guard's count inputs and checks the log entry, the fatal flag and the interrupt
     - a top-level test with a fault hook on the buffer's free count or links

Not covered
-----------

Flowtab parity errors in the EC words and the aging sweep's reports are left to the scheduler
unit testbench, and the top-level tests damage only the credit word and, in ``phi_far_list``, the
phi word of a queued flow. An uncorrectable
error in the stored fields of a replay copy, which sends the stomped tail with ``flow`` and
``head`` as read, is tested only in the egress unit test. The two scrub cases of the specification
that need an intake write of the scrubbed address in a given cycle (a check of that address, and a
report of it waiting for the log) are left to the buffer unit testbench, because the top-level
testbench cannot place a flit at a chosen address.
