Runoff-TM test plan
===================

The top-level testbench (module ``ro_tm_tb``) drives ``ro_tm`` through its ports only. A
crossbar model sends contiguous packets from a pending list with random valid gaps, holds a flit
while ``xbar_ready`` is low and starts a head only if the flow's ``xbar_xoff`` was low
``XOFF_LAG`` cycles earlier. A receiver model returns one credit per flit after a programmable
delay, with hold and stall windows, and acknowledges flits after the rest of the 48-cycle loop.
An APB driver and monitor complete every access and check its single wait state. Every port is
sampled at the falling clock edge and passed to the reference model once per cycle.

The testbench also checks the link on its own, independently of the reference model:

* every flit has the next sequence number and a correct CRC, and the fields are zero while
  ``link_valid`` is low;
* at most ``LINK_CREDITS`` flits are held downstream and at most ``REPLAY_DEPTH`` are
  unacknowledged;
* inside a packet the link idles no more than two cycles in a row while the next flit has been
  stored and a credit and a replay slot have been free for 5 cycles;
* each flow's packets arrive in order with the data, length, head, tail and stomp marks that its
  crossbar transfers call for;
* ``xbar_xoff`` of every flow agrees with that flow's stored and sent flits within the timing
  of the specification;
* ``xbar_ready``, ``link_valid``, ``xbar_xoff``, ``pready`` and ``irq`` are low in reset and in
  the two cycles after it;
* the counters read at the end of each test equal the events that the testbench counted.

Running
-------

A test is selected with ``+TEST=<name>`` and its random stream with ``+SEED=<n>``. It ends with
one line, ``TEST <name> PASSED`` or ``TEST <name> FAILED (<n> errors)``, and a failed test ends
the simulation with a fatal error. Measured figures are printed on lines that begin with
``MEASURE``. Each test has a cycle budget, and a test that exceeds it fails. The list that CI
runs is ``dv/tests/cases/regression.txt``, one test, seed and size (full or proof) a line.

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
     - up to 64 flows, lengths 1 to L, gaps, credit stalls, lost and damaged ACKs, quantum and
       cap writes during traffic, invalid quanta
     - passes
   * - ``random_errors``
     - the random load with long credit stalls, a small cap, a lowered ``MAX_PKT_LEN``, parity
       errors, head-less runs and a crossbar that ignores xoff at times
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
     - passes (proof size only in CI)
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
     - fails in the reference model's cap timing
   * - ``parity``
     - parity errors on head, middle and tail flits, stomp, counter, error log, irq and W1C
     - passes
   * - ``headless``
     - head-less runs at an idle port and after a reset in mid-packet, one log entry per run
     - passes
   * - ``missing_tail``
     - a head while a packet is open ends it with a stomp flit, counter and log
     - fails: ``xbar_ready`` drops for a cycle after the new head
   * - ``overlength``
     - packets over, at and under a lowered ``MAX_PKT_LEN``, including a limit of 1
     - passes
   * - ``ack``
     - damaged, lost and NAK acknowledges, counters, log and irq
     - passes
   * - ``registers``
     - reset values, read and write, read-only writes, out-of-range and unmapped or unaligned
       accesses, counter clear, error log overflow and pop, irq and W1C, cap 0
     - fails in the reference model's cap timing
   * - ``reset_traffic``
     - resets in mid-traffic of 1 to 5 cycles, then traffic again
     - passes
   * - ``reset_first``
     - a held head taken and an APB access started in the first cycle after reset
     - passes
   * - ``utilization``
     - a full buffer of one flow of 1-flit packets, every flow of 1-flit packets and 1 to L
       flits mixed, measured
     - fails: the link idles up to 118 cycles inside a packet while the crossbar writes
   * - ``fairness``
     - the reference paper's 20-flow load with quanta 19 and 171, GRFB measured
     - passes; the GRFB exceeds 2F + 2L (known from the design review)
   * - ``fairness_err``
     - the ERR counterexample, a 9-flit and 10-flit pair after idle gaps against 1-flit packets
     - passes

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
   * - utilization, one flow of 1-flit packets
     - at least 0.99
     - 1.000
   * - utilization, 512 flows of 1-flit packets
     - at least 0.99
     - 1.000
   * - utilization, 1 to 128 flits mixed
     - at least 0.99
     - 0.994
   * - GRFB, 20-flow load, 50 rounds
     - at most 4,056
     - 22,600
   * - GRFB, 20-flow load, 2,000 rounds (``+ROUNDS=2000``, about 3.8 million cycles)
     - at most 4,056
     - 25,500
   * - GRFB, ERR counterexample, 200 pairs
     - at most 96
     - 68

The GRFB is computed by Definition 2 of "Eligibility-Based Round Robin for fair and efficient
packet scheduling in wormhole switching networks" with rho_i/C = phi_i/F, over intervals in
which the second flow has an accepted packet that has not left. The bound is 2F + 2L with F the
sum of the workload's quanta and L its longest packet.

Not covered
-----------

ECC errors in the buffer and the replay buffer, flowtab parity errors, the stall watchdog and
quarantine cannot be reached from the ports and are left to the unit testbenches. The full-width
RC wrap and the 2,000-round fairness run take minutes and run outside CI. The NAK replay is not
built, so the receiver model never expects a replayed flit.
