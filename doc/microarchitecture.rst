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
     - arrival, charge, new round and selection; packet-queue append and pop; grant registered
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
skid register in the same way. Per-flow flit counts are flop arrays,
updated by the packet length when a tail is written and when a tail is read. ``xbar_xoff`` is a
register compared against the cap for the flows whose counts change, and a sweep of one flow per
cycle applies a new cap to every flow. The xoff discard rule needs, for the presented head, whether
its flow's xoff was high in each of the last ``XOFF_LAG`` cycles before the head was first
presented.

Buffer
------

Each of the four banks is a single-port RAM of ``BANK_DEPTH`` words of 288 bits (256 data bits and
four (72,64) SECDED check bytes), behind the ``ro_ram_sp`` wrapper. In a cycle the read engine
reads one bank and the ingress writes another. The allocator keeps a free bitmap and a registered
first-free index per bank and writes to a bank other than the one being read. When every free
entry is in the bank being read, the read goes ahead and the write waits in the ingress. A read is
never delayed by a write, and a read engine that waits for a flit still held in the ingress issues
no read, so the write always proceeds. The free count is kept
apart from the bitmaps, so the guard's accounting check compares independent bookkeeping.

.. list-table::
   :header-rows: 1

   * - Structure
     - Entries
     - Indexed by
     - Written by
   * - data RAM
     - 1,024 x 288
     - address
     - ingress
   * - flit link (next, next is tail, next valid, marks)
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
     - allocation, free at read

The packet queues change only on the scheduler's commands. An append and a pop of one flow in one
cycle apply the append first, so a pop of an empty queue returns the appended packet. The read
engine follows the flit links and knows that a flit is the tail one read ahead, because the tail
mark is stored with the link that points to it. It waits when the next flit has not been written
yet, which gives cut-through. A flit's entry is freed in the cycle of its read.

Scheduler
---------

The scheduler applies, in one cycle, the arrival, the charge of the packet whose tail is read in
that cycle, the new-round step and the selection, in that order. When an arrival and a charge both
enqueue into one list, the arriving flow goes first. An enqueue into the empty current list and the
selection in the same cycle pass the flow straight through, which gives the idle-port latency.

The read engine asks for a new packet when it has none or reads its tail in the cycle. The charge
k = 1 + floor(-C/phi) is found by comparing -C against phi, 2 phi, up to (q-2) phi of the flow in
service, which are registered at its selection. The new round is a priority encoder over the
occupancy vector rotated by RC. A lone flow sending 1-flit packets is charged and selected again in
every cycle, with its credit and EC forwarded from the charge rather than read back.

.. list-table::
   :header-rows: 1

   * - Table
     - Reads
     - Writes
   * - credit C
     - selection
     - charge
   * - phi
     - selection
     - activation (copy of the configured quantum)
   * - EC
     - activation (address from the ingress in s1)
     - charge
   * - configured quanta (flops)
     - activation, APB read
     - APB write
   * - flow state, stale and fresh flags (flop vectors)
     - any
     - arrival, charge, selection
   * - active-list next pointers (flops)
     - dequeue
     - two enqueues

Every table read returns the value as written up to and including the cycle of the read, through
forwarding. Each stored word has a parity bit, checked only on values that are used. After reset
every flow is stale, so its first activation takes a fresh quantum and no table needs an
initialization pass. The phi of a flow is copied from the configured quantum at activation, so a
quantum written while the flow is backlogged takes effect only at its next activation.

Egress
------

The egress counts link credits (``LINK_CREDITS`` after reset, one taken per read issued, returns
added) and unacknowledged flits (one reserved per read issued, freed by ACKs). Its read permission
is high while both a credit and a window slot are free, and is computed from registers only. The
CRC of the specification is computed in the egress cycle as one XOR tree. Acknowledges are checked
against their CRC-8, and a damaged one is dropped.

Guard and registers
-------------------

The guard adds the packet length of every stored tail to a total and subtracts it at every tail
read. It checks in every cycle that the free count plus that total plus the flits of the open
packet, less the flits already read of the packet in service, equals ``BUF_FLITS``. Error reports
from the units enter a 16-entry log in a fixed order, and an error that finds the log full sets the
overflow flag. The registers answer APB4 with one wait state and count 20 events in 32-bit
counters.
