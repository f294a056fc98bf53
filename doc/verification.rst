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
packet carries the expected link content of every flit and arrives at the scheduler two cycles
after its head was transferred.

The scheduler is EBRR as the specification states it, with the four steps of a scheduler cycle
applied in order. The new-round step leaves RC unchanged while a packet is in service, as
Figure 3 of the EBRR paper does, because the flow in service may still return to the current
list. The model places each scheduler cycle from the link stream, because a tail is
read three cycles before it leaves on the link. It runs three cycles behind the ports for that
reason. A quantum write that completes one cycle before an activation or in the same cycle may
or may not be seen. In that case the model keeps both scheduler states and drops the one that
the next link heads contradict.

.. list-table::
   :header-rows: 1

   * - Area
     - Checked
   * - Scheduling
     - the flow of every packet that starts on the link, and its head at least 4 cycles after
       the selection
   * - Link flits
     - data, flow, ``head``, ``tail``, ``stomp``, ``seq`` and ``crc``, in order with no gap or
       extra flit, zero fields while ``link_valid`` is low, no flit of an open packet earlier
       than 5 cycles after its transfer
   * - Credits and window
     - no flit without a credit or with ``REPLAY_DEPTH`` flits unacknowledged, and returns
       that never exceed ``LINK_CREDITS``
   * - ``xbar_ready``
     - high while a stored packet has been open for 2 cycles, and while at least
       ``MAX_PKT_LEN`` + 1 entries are free counting only entries read 5 or more cycles earlier
   * - Latency
     - exactly 6 cycles for a head at an idle port
   * - ``xbar_xoff``
     - high whenever the flow surely holds its cap, low whenever it surely does not, outside
       the ``NUM_FLOWS`` + 4 cycles after a ``FLOW_CAP`` write
   * - Reset
     - outputs low during reset and the two cycles after it, and all state dropped
   * - Registers
     - read values, ``pslverr``, counters and the predicted IRQ_STATUS bits
       (INGRESS, STALL, LINK, FATAL), ``irq`` when those bits decide it
   * - Drain
     - that every accepted packet has left on the link when the run ends

Counters and IRQ_STATUS are compared only when no flit has crossed the crossbar or the link and
no acknowledge has arrived in the last 8 cycles, because events in flight can fall either side
of a read. An event within 8 cycles of a clear by APB may or may not be counted, and the model
accepts both values.

The model does not predict ECC errors, flowtab parity errors or the error log, so it does not
compare ``ecc_corrected``, ``ecc_uncorrectable``, ``flowtab_parity``, ERRLOG_ENTRY, the log
fields of STATUS or the IRQ_STATUS bits that follow them.

A head that follows a missing tail, or that arrives while the rest of a cut or discarded packet
is being dropped, is admitted only with ``MAX_PKT_LEN`` free entries. The interface does not say
when a read entry counts as free. The model counts the entries read up to the cycle before the
head and flags a head that a read two cycles earlier or later would decide the other way. Such a
head may or may not count as a missing tail, and the model accepts both counts.

Measurements
------------

The idle-port latency is the number of cycles from the transfer of a head to its flit on the
link, taken only for a head that finds no other accepted packet in the port and a credit and a
replay slot free.

Utilization is the fraction of counted cycles that carry a flit on the link. A cycle is counted
when a stored flit has waited at least 6 cycles (the idle-port latency) and a credit and a replay
slot are free by returns and acknowledges at least 5 cycles old, which the port must have seen.

The Generalized Relative Fairness Bound follows Definition 2 of "Eligibility-Based Round Robin
for fair and efficient packet scheduling in wormhole switching networks", section 4.2, with
rho_i/C = phi_i/F. W_i counts the flits of flow i as they leave on the link. phi_i is the
configured quantum of flow i when its first packet is accepted, and F is the sum of these quanta
over the flows that carried traffic. Flow j is continuously backlogged from the arrival of a
packet at the scheduler while it was idle until the tail of its last waiting packet leaves on
the link. For each pair the model keeps the running minimum of W_i/phi_i - W_j/phi_j since the
start of the current backlogged period of j, so the bound is found in one pass. Pairs can be
restricted to a list of flows to keep long runs cheap.
