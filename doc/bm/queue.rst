Queues and dequeue walk (cs_bm_queue)
=====================================

cs_bm_queue keeps one queue per egress port and priority, 64 at the full
size, and walks them for the egress scheduler. A queue is a chain of packets
and each packet a chain of cells. Two RAMs hold the chains, both behind
``cs_ram_1r1w`` and both read two cycles after the address goes in. The cell
link RAM holds, at each cell's address, the address of the next cell of its
packet. The packet link RAM holds, at the first cell of each packet, the
record of the packet queued behind it. Everything else, the head record, the
tail and the counts of every queue, sits in flops.

Each port has a walk of its own. It loads the packet it will send next,
reads the link word of each cell before that cell leaves, and, while the
loaded packet still waits for its sop, fetches the record of the packet
behind it. The scheduler (:doc:`egress`) grants one port a step per cycle,
and a step sends at most one cell. Because every step of a port issues its
reads in the same cycle and the data lands two cycles later, exactly when
the port may step again, one port sends a cell every two cycles, and two or
more ports together fill every cycle.

Ports
-----

======================  ====  ===============================================
Port                    Dir   Meaning
======================  ====  ===============================================
``soft_reset_i``        in    Clears every queue, walk and read in flight.
``link_wr_valid_i``,    in    Cell link write from the ingress. ``addr`` gets
``link_wr_i``                 the link word ``next``.
``append_valid_i``,     in    A stored packet joins queue {port, prio}.
``append_i``
``step_i``              in    One-hot: the port that steps this cycle.
``pick_i``              in    Per port, the scheduler's decision for the step
                              (``cs_bm_pick_t``).
``walk_o``              out   Per port, the walk state the scheduler reads
                              (``cs_bm_walk_t``), from registers.
``queue_ready_o``       out   Per queue q = 8 * port + prio, a packet waits
                              that has not started, and the queue is not
                              frozen.
``cell_o``,             out   The cell of the stepping port, valid when its
``cell_input_o``              step sends. The scheduler registers it onto
                              deq.
``queue_status_o``      out   Cells, packets and frozen flag of every queue.
``queue_err_valid_o``,  out   A double-bit error froze a queue.
``queue_err_o``
``queue_sbe_o``         out   Pulses for a corrected single-bit error, bit 0
                              in the cell link RAM, bit 1 in the packet link
                              RAM.
======================  ====  ===============================================

State
-----

=============  ===========  ===================================================
Where          Field        Meaning
=============  ===========  ===================================================
queue          ``head``     record of the oldest packet whose sop has not
                            gone (input, first cell, cells, length, bad)
queue          ``tail``     first cell of the newest packet
queue          ``packets``  packets appended whose eop has not gone
queue          ``cells``    cells appended and not yet sent
queue          ``frozen``   set by a double-bit error, cleared by a soft reset
walk           ``loaded``   a packet is loaded
walk           ``sop``      its sop has not gone, so it is still the head of
                            its queue
walk           ``addr``,    cell to send next and the cells left with it
               ``left``
walk           link word    successor and double-bit flag of that cell, once
                            read
walk           ``next``     record of the packet behind a loaded packet whose
                            sop has not gone, once fetched or captured
=============  ===========  ===================================================

A packet that has started but not ended is counted in ``packets`` and left
out of the waiting count. So the walk tests the queue's waiting packets as
``packets`` less one while its port is inside a packet of that queue.

RAM words
---------

Both RAMs use the (72,64) SECDED code with the unused data bits at zero, and
store only the live bits and the eight check bits.

============  ======  =============================  ========================
RAM           Word    Written                        Read
============  ======  =============================  ========================
cell link     21 bit  at every ``link_wr``           when the walk loads a
                                                     packet of two cells or
                                                     more (its first cell),
                                                     and when it sends a cell
                                                     whose successor is not
                                                     the last
packet link   46 bit  at an append to a queue with   when the walk loads a
                      a waiting packet, at the       packet with another
                      tail's first cell              waiting behind it
============  ======  =============================  ========================

The link word of a packet's last cell is written (it points at the address
the input allocated ahead) but never read. Neither RAM is ever read at a word
that was not written for the packet being walked, so the words need no
initialization after reset.

Append
------

An append in cycle a updates its queue at the end of a. If the queue has no
packet waiting once this cycle's take is counted, the record becomes the
head. Otherwise it is written into the packet link word at the tail's first
cell. In both cases the tail becomes the new packet, and ``packets`` and
``cells`` grow. A frozen queue takes appends in the same way, and they stay
in it until a soft reset.

Walk steps
----------

A port may step when its previous step was at least two cycles ago and the
reads it issued have landed. The scheduler marks the step ``send`` when the
port's loaded cell may leave. A step then does the following:

==================================  ========================================
Step                                Work
==================================  ========================================
send, not the last cell             The cell leaves. The walk moves to its
                                    successor and reads the successor's link
                                    word, unless the successor is the last
                                    cell. A sop takes the head.
send, last cell                     The cell leaves with eop. A sop takes the
                                    head. The walk loads the next packet.
no send (port empty, or its loaded  The walk loads the next packet.
packet may not start)
==================================  ========================================

To load, the walk takes the queue the scheduler chose (the best queue other
than the loaded one) or, after an eop, the queue it was just in, when that
queue still has a packet waiting and is higher. It copies the head record,
reads the link word of its first cell when it has two cells or more, and
fetches the next record from the packet link RAM when another packet waits
behind it. A take moves that next record into the head.

Timing
------

An append in cycle a makes the queue ready in a+1. An idle port with a
credit loads the packet in a+1, its reads land in a+3, the sop step is in
a+3 and the sop is on deq in a+4. The ingress appends a packet three or four
cycles after its eop was presented, so its sop leaves by c+8 for an eop
presented in cycle c, one cycle inside the bound of c+9.

A queue of two-cell packets on one port runs like this, with P1 loaded in
cycle t:

=====  ======================================================================
Cycle  Port
=====  ======================================================================
t      load P1: read link(P1.first), fetch the record of P2
t+2    P1 sop: take (head = P2), cell 1 is the last, no read
t+4    P1 eop: load P2 from the head: read link(P2.first), fetch P3
t+6    P2 sop
=====  ======================================================================

One-cell packets go at the same rate. The sop step of P1 takes the head and,
being P1's eop as well, loads P2 from the record that the fetch of cycle
t-2 has just landed, and issues P2's fetch in the same cycle. That is the
one loop through a RAM in the block: from the packet link read data through
the decoder to both read addresses in one cycle.

Hazards
-------

**A packet appended behind the loaded one.** The walk reads a packet link
word only when the packet behind it had been appended by the end of the
previous cycle, so the word is always written before it is read (asserted).
When the loaded packet is the only one waiting, nothing is fetched and the
walk watches the appends instead:

* An append to the queue in the cycle the packet is loaded, with no other
  packet waiting, goes straight into the walk's next record.
* An append in any later cycle while the sop waits goes there too.
* An append in the sop cycle itself, with nothing else waiting, finds the
  queue empty after the take and becomes the head.

In every case the append also writes the packet link word, so a load that is
dropped and redone later (a pause or a higher queue, see :doc:`egress`)
fetches the same record from the RAM.

**A cell link written as it is read.** The RAM returns the old word when a
read and a write meet in one cycle. The walk therefore compares the address
of each link read with the link write of the read cycle and of the cycle
after, and a match replaces the read data (the newer write wins). The
earliest read of a packet's links is the load in a+1 for an append in a, so
the walk sees every link word written up to a+2. The ingress writes a cell's
link when the cell gets its address, before the packet's last cell and so
before its append, and needs none of this. The testbench writes links up to
three cycles after the append's stage to exercise it.

**A take and an append in one queue and cycle.** The head takes the fetched
record if another packet waited, or the appended one if none did.

**Cell count.** A sent cell leaves ``cells`` a cycle after its step, from a
register, so the late end of the step only reaches a flop. No step of the
same port sees the count in that cycle (asserted), and the status lags by
one cycle.

**Packet count and head.** The grant of the scheduler arrives late in the
cycle, so a step writes only a few flops of the queue it ends or starts
(``ended_q``, ``take_q`` and the record ``taken_q``). A packet that ends
leaves ``packets`` a cycle later, and a take writes the head a cycle later.
In that cycle the port cannot step, nobody else reads its heads, and the
waiting test, the capture of an append and the status read ``packets`` with
the pending end taken off, so neither the scheduler nor the status sees the
delay. An append to the loaded queue in the cycle of its sop, with no other
packet waiting, goes into ``taken_q`` and becomes the head a cycle later.
The walk also keeps its priority decoded, and each queue keeps flags of one,
two and three packets beside ``packets``, because these lead the
scheduler's choice at the start of every cycle.

Errors
------

A single-bit error is corrected in the decoder and pulses ``queue_sbe_o``
one cycle after the read lands. A word that is read twice (a load dropped
and redone) counts twice.

A double-bit error freezes the queue. The error record leaves on
``queue_err_o`` in the cycle after the step, together with the cell on deq:

==================  ===============================  ==========================
Word                Outcome                          Record
==================  ===============================  ==========================
link of cell k      cell k leaves with eop and bad,  ``BERR_LINK_DBE``, port,
                    the queue freezes                prio, address of cell k,
                                                     cells left in the queue
packet link at P    P is sent whole, the queue       ``BERR_PKT_DBE``, port,
                    freezes at P's eop, before its   prio, P's first cell,
                    next packet starts               cells left in the queue
==================  ===============================  ==========================

"Cells left" is ``cells`` less the cell of the step, so it counts the rest
of a cut packet and every packet behind it that was appended by the cycle
before the step. Those cells stay in ``cells`` and their packets in
``packets``. Later appends to the frozen queue add to both and to no error
record. When both words of one packet fail in one step, only the link record
is sent.

The choice of the next packet in a step is made as if the words landing in
that cycle were clean, because the decoder's flags come too late to steer
the next reads. A double-bit error in such a word drops the choice, and the
port loads from its other queues in its next step.

Soft reset
----------

``soft_reset_i`` clears every queue, every walk and the reads in flight in
one cycle. A port that was inside a packet sends no eop for it, and its
next cell on deq is a sop.

Choices the interface leaves open
---------------------------------

* ``QUEUE_PACKETS`` counts a packet until its eop has left, and
  ``QUEUE_CELLS`` a cell until it has left, so a packet being sent still
  counts.
* ``length`` on deq is zero on every cell but the sop.
* A frozen queue keeps, in ``QUEUE_CELLS`` and ``QUEUE_PACKETS``, the unsent
  cells of a cut packet and every packet appended after the freeze. The error
  record, and with it ``LOST_CELLS``, counts only the cells in the queue at
  the freeze.
* When the link word and the next record of one packet both fail in one
  step, only ``BERR_LINK_DBE`` is reported.
* ``queue_sbe_o[0]`` is the cell link RAM and ``queue_sbe_o[1]`` the packet
  link RAM.
* After a soft reset a port that was inside a packet sends no eop for it.

Assertions
----------

* At most one port steps per cycle, only when ready, and a send step only
  with a loaded packet.
* A load takes a queue with a packet waiting, and a take has the next record
  when another packet waits.
* Counts never go negative, ``cells`` covers ``packets`` and stays within
  the buffer, and no step meets a cell count that has not settled.
* A frozen queue sends nothing.
* A packet link word is never read in the cycle it is written.
* Appends carry cells and name a configured queue, and link writes stay in
  the buffer.

Verification
------------

``dv/bm/unit/cs_bm_queue`` runs the unit with the egress scheduler at the
full size and at the formal size, against a model of every queue that the
bench builds from its own ingress (address allocation ahead per input, link
writes at several lags around the append, cut packets). Every cell on deq is
checked for address, sop, eop, length, bad and its free record. It also
checks the credits, strict priority, pauses, the start latency of a packet
on an idle port, and the error records after single-bit and double-bit
errors that it plants in the register file models of both RAMs. One phase
makes a packet link word with a single-bit error the last word read before a
soft reset, and checks that the word, which the RAM still holds on its output,
is not reported again after the reset. A directed
phase ends a pause, by its time and by a frame with a time of 0, at every
offset from two cycles before to six after the start of a lower packet on
the same port, and checks that the released queue goes first from four
cycles on. The same bench measures the throughput in :doc:`egress`.
