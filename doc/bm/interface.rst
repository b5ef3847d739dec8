Buffer manager interface
========================

This chapter specifies what is seen at the pins of ``cs_bm_top``: the
channels and their credits, the cell sequence rules, admission, the queues
and the egress, link flow control, reset, the registers and the commands. It
is written to verify from. Every count is in cells of 128 bytes unless it
says otherwise, and cycle numbers refer to rising edges of ``clk_i``.

Ports
-----

Sizes come from ``CFG`` (``cs_bm_cfg_t`` in ``rtl/bm/cs_bm_pkg.sv``). NI,
NP and NQ below are ``CFG.num_input``, ``CFG.num_port`` and
``CFG.num_prio``.

========================= ====  ==========================  ==========================================
Port                      Dir   Type                        Meaning
========================= ====  ==========================  ==========================================
``clk_i``                 in    logic                       clock, 400 MHz
``rst_ni``                in    logic                       asynchronous reset, active low
``init_done_o``           out   logic                       low in reset, at start-up and after a soft
                                                            reset
``cell_valid_i[NI]``      in    logic                       cell transfer of input i
``cell_i[NI]``            in    ``cell_t``                  the cell
``cell_credit_o[NI]``     out   logic                       one entry of input i's cell queue freed
``enq_rsp_valid_o``       out   logic                       answer to one taken cell
``enq_rsp_o``             out   ``enq_rsp_t``               input, address, drop flag
``deq_valid_o``           out   logic                       one cell leaves for a port
``deq_o``                 out   ``deq_t``                   the cell
``port_credit_i[NP]``     in    logic                       port p freed one entry of its transmit FIFO
``pfc_rx_valid_i[NP]``    in    logic                       PFC frame received on port p
``pfc_rx_i[NP]``          in    ``pfc_t``                   its class-enable vector and pause times
``pfc_tx_valid_o[NI]``    out   logic                       PFC request for the MAC of input i
``pfc_tx_o[NI]``          out   ``pfc_t``                   its class-enable vector and pause times
``pfc_tx_ready_i[NI]``    in    logic                       the MAC takes the request
``credit_tx_valid_o[NI]`` out   logic                       buffer credits for the sender of input i
``credit_tx_o[NI]``       out   ``credit_t``                priority, count, set
``credit_tx_ready_i[NI]`` in    logic                       the sender's link takes them
``t_ns_i``                in    logic [63:0]                time in ns, never decreasing
``s_axi_*``               --    AXI4-Lite                   32-bit data, 13-bit byte address
``irq_o``                 out   logic                       interrupt, active high, level
========================= ====  ==========================  ==========================================

Structs
-------

===================  ==================  ====  =====================================================
Struct               Field               Bits  Meaning
===================  ==================  ====  =====================================================
``cs_bm_cell_t``     ``sop``             1     first cell of a packet
                     ``eop``             1     last cell of a packet
                     ``prio``            3     priority of the packet, on every cell
                     ``port``            3     egress port of the packet, on every cell
                     ``length``          14    packet length in bytes, read on sop only
``cs_bm_enq_rsp_t``  ``input_idx``       3     input of the cell
                     ``addr``            13    cell address, valid when ``drop`` is low
                     ``drop``            1     the cell was discarded and holds no address
``cs_bm_deq_t``      ``port``            3     egress port
                     ``prio``            3     priority
                     ``addr``            13    cell address
                     ``sop``             1     first cell of the packet
                     ``eop``             1     last cell of the packet
                     ``length``          14    packet length in bytes, on sop (as the input gave it)
                     ``bad``             1     the packet is damaged and the port must drop it
``cs_bm_pfc_t``      ``class_enable``    8     priorities the request speaks for
                     ``pause_time[8]``   16    pause per priority in quanta of 512 bit times
``cs_bm_credit_t``   ``prio``            3     priority
                     ``count``           14    cells
                     ``set``             1     the count replaces the sender's count
===================  ==================  ====  =====================================================

Channels and credits
--------------------

Each input channel is a valid bit and a struct, with a credit pulse going the
other way, as on the engine. A sender may present a transfer only while it
holds a credit, and it spends one per transfer. The block returns a one-cycle
credit pulse for each entry it frees in the input's cell queue. After reset
and after a soft reset the sender holds zero credits. In the cycles after
``init_done_o`` rises the block grants ``CFG.in_depth`` (4) credits on every
input, one pulse per cycle. The credit round trip is four cycles, as on the
engine ("Queue depth" in :doc:`../interface`), so four entries sustain one
cell per cycle on one input.

``enq_rsp``, ``deq`` and ``port_credit`` are valid-only and never
back-pressured, and their payload is defined only in a cycle in which valid
is high. ``pfc_tx`` and ``credit_tx`` are valid/ready. Unlike a
stream, their payload may change while valid is high and ready is low,
because each holds the newest state for its input. The receiver takes the
payload of the cycle in which valid and ready are both high.

Cells, packets and their answers
--------------------------------

The block takes at most one cell per cycle from all inputs, round robin
among the inputs with a queued cell, and keeps each input's cells in order.
After a reset or a soft reset the round robin may start at any input. Each
taken cell gets exactly one ``enq_rsp``, in the order the cells were taken,
three cycles after it was taken. A cell presented in cycle c on an input
whose queue is empty, while no other input has a cell queued, is taken in
cycle c+1 and answered in cycle c+4, unless a stall end (below) is served in
cycle c+1. A cell counts as queued up to and
including the cycle in which it is taken.

A packet is a sop cell, further cells, and an eop cell. A packet of L bytes
has ``ceil(L / 128)`` cells, and L must be 64 to ``CFG.max_len`` (9,216).
Priority and port must be below ``CFG.num_prio`` and ``CFG.num_port``, and
they must stay the same on every cell of a packet. The block takes them, and
the length, from the sop cell.

Each input is in one of three states: between packets, inside a stored
packet, or inside a dropped packet. A cell does the following:

=======================  ================================= ================================================
State                    Cell                              Outcome
=======================  ================================= ================================================
between packets          sop, input disabled               discarded, counted as a disabled drop
between packets          sop, length or index out of range discarded, malformed (``MAL_LENGTH``,
                                                           ``MAL_INDEX``, and a sop with both is
                                                           ``MAL_LENGTH``), and the input discards up
                                                           to the next sop
between packets          sop, in range                     admission (below): stored, or discarded as a
                                                           dropped packet
between packets          sop with eop, in range, more      admission for all its cells: stored and
                         than one cell                     appended as bad at once, the rest released
                                                           (``MAL_CUT``), or discarded as a dropped
                                                           packet, which is not malformed
between packets          sop without eop, in range, one    admission: stored and appended as bad at
                         cell                              once, later cells up to the next sop are
                                                           discarded (``MAL_LONG``), or discarded as a
                                                           dropped packet
between packets          no sop, input disabled            discarded, counted as a disabled drop
between packets          no sop                            discarded, malformed (``MAL_NO_SOP``)
inside a stored packet   not sop, not its last cell        stored
inside a stored packet   eop at its last cell              stored, the packet is appended
inside a stored packet   eop before its last cell          stored, the packet is appended as bad and
                                                           the rest of its reservation is released
                                                           (``MAL_CUT``)
inside a stored packet   its last cell without eop         stored, the packet is appended as bad, later
                                                           cells up to the next sop are discarded
                                                           (``MAL_LONG``)
inside a stored packet   sop                               discarded; the stored cells are appended as a
                                                           bad packet, the rest of the reservation is
                                                           released, and the input discards up to the
                                                           next sop (``MAL_SOP_INSIDE``)
inside a stored packet   none for ``STALL`` cycles         the stored cells are appended as a bad
                                                           packet, the rest of the reservation is
                                                           released, and the input discards up to the
                                                           next sop (``MAL_STALL``, below)
inside a dropped packet  not sop                           discarded, the packet ends at its eop
inside a dropped packet  sop                               discarded, malformed (``MAL_SOP_INSIDE``), and
                                                           the input discards up to the next sop
=======================  ================================= ================================================

A sop with eop on the same cell of a packet of one cell is a whole packet.
The last cell is the ``ceil(L / 128)``-th. "Discards up to the next sop" leaves the input between
packets, except that the non-sop cells on the way are not counted again. The
enable of an input is sampled at each sop, so a packet that was admitted
finishes even if the input is disabled on the way. Cells discarded after a
soft reset, until each input's next sop, are not counted as malformed.

A sender must present each cell of a packet within ``STALL`` =
``CFG.stall_cycles`` cycles (1,024, and 8 at the formal size) of the cell
before it. A partner that keeps to its line rate does so by far: at 25 Gb/s
a cell of 128 bytes takes about 16 cycles. A packet whose sender breaks off
would otherwise stay open until the input's next cell, holding its
reservation. On a PFC input that reservation can keep the input, or through
the pool every input, in XOFF, so the partner would never send that cell.
The block therefore ends a stored packet whose input has had no cell for
``STALL`` cycles, on every input. The count starts in the cycle after the
take of the input's last cell (three cycles before that cell's
``enq_rsp``), advances in every cycle in which the input is inside a stored
packet and its cell queue is empty, and starts again at the next take. When
it reaches ``STALL`` the packet ends as stalled (``MAL_STALL``), with no cell
and no ``enq_rsp``: its stored cells are appended as a bad packet, the rest
of its reservation is released as for any cut, ``MALFORMED`` is counted, and
the error is logged with the packet's priority. With E the cycle of the last
cell's ``enq_rsp``, a cell of the input presented in cycle E + ``STALL`` - 4
or earlier is handled as usual, and one presented later finds the input
discarding up to the next sop, silently and with credit returns on a credit
input. A stall end is served in a cycle in which no cell is taken, from
E + ``STALL`` - 2 on, and several that are due together are served one per
cycle, in any order. The append and the release take effect by E +
``STALL`` + 8 + ``num_input``, and a sop taken after them is decided with
the release counted. For example, a partner sends the sop of a three-cell lossless
packet into headroom and then breaks off. The packet's headroom raises XOFF,
and about ``STALL`` cycles later the packet ends as stalled. Its two unstored
cells come back then, and the stored sop, in headroom, when its bad packet
leaves on ``deq``, which lets the XON request go out.

Every stored cell gets the address in its ``enq_rsp`` and every discarded
cell gets ``drop`` high. A packet joins its queue after its last stored cell
(see "Queues and egress"), so a port never sees part of a packet, and a
dropped packet never touches the queues.

Admission
~~~~~~~~~

Admission is decided once per packet, at its sop, for all of its n =
``ceil(L / 128)`` cells. The block keeps, per input i and priority p, the
occupancy ``occ(i,p)``, the shared use ``shared(i,p)`` and the headroom use
``hdr(i,p)``; per input the shared use ``in_shared(i)``; and the use of the
shared pool ``pool``. The cells taken from the reserved pool are
``occ - shared - hdr``.

On a credit input (``INPUT_MODE[0]`` set) the packet is admitted when
``occ(i,p) + n <= CREDITS(i,p)``, and every cell counts in ``occ`` only.
Otherwise it is dropped and logged as a credit violation (``BERR_CREDIT``).

On a PFC input the cells are taken in this order:

#. ``a = min(n, MIN(i,p) - (occ - shared - hdr))`` cells from the reserved
   pool;
#. the remaining ``r = n - a`` from the shared pool, when ``pool + r <= T_H``
   and ``in_shared(i) + r <= T_H_N``;
#. otherwise, for a lossless priority (``INPUT_MODE[8+p]`` set), the ``r``
   from headroom, when ``hdr(i,p) + r <= HEADROOM(i,p)``;
#. otherwise the packet is dropped: a lossy priority counts a lossy drop,
   and a lossless one also logs a headroom overflow (``BERR_HEADROOM``).

The remainder is never split between the shared pool and headroom. When a
cell leaves on ``deq`` it is released in the opposite order: from headroom
while ``hdr(i,p) > 0``, else from the shared pool while ``shared(i,p) > 0``,
else from the reserved pool. A cut packet releases the cells it did not
store, in the same order, when it is appended. A packet cut at its own sop
(a sop with eop and more than one cell) is decided for all of its n cells,
and then counts only its stored cell, in one update: in the reserved pool if
the decision took any cell from there (a > 0), and otherwise in the pool
that its remainder went to. No counter, read, peak or XOFF condition ever
sees the n - 1 cells that were not stored. For example, with m cells in the
input's shared use and no reserved cells, a 20-cell packet cut at its sop
and admitted to the shared pool raises ``in_shared(i)`` from m to m + 1, and
passes ``T_H_N`` = m + 20. A free whose ``deq`` falls in the window below
applies wholly before or wholly after the sop's update, and both end states
are allowed.

The decision for a sop counts every cell whose ``deq`` came 2 or more cycles
before the sop's ``enq_rsp``, and no cell whose ``deq`` came after it. A cell
that left in between may count either way. One admission and one release on
the same counters in one cycle both take effect, so back-to-back packets of
one input and priority are decided at full rate with no hold.

Queues and egress
-----------------

Queue q = 8 * port + priority keeps its packets in the order they were
appended, and each packet's cells in the order they were taken. A packet
joins its queue in the cycle of the ``enq_rsp`` of its last stored cell. A
port holds a credit count, zero after reset and unchanged by a soft reset,
which each ``port_credit_i`` pulse raises by one and each ``deq`` to the port
lowers by one. The port must never return more than 255 credits beyond what
it has received.

A port is eligible when it holds a credit and either is inside a packet or
has a nonempty queue that is not paused and not frozen. At a packet boundary
a port starts the packet at the head of its highest nonempty, unpaused and
unfrozen queue, priority 7 being the highest, and stays with it to its eop.
A packet that joined a higher queue two or more cycles before a lower
packet's sop is sent first, and one that joined later may go either way.
Among eligible ports the block sends round robin, at most one cell per cycle
in all, and one cell per two cycles on one port. A packet whose eop cell was
presented in cycle c, uncontended as above, on an idle port with a credit and
no other packet queued, sends its sop on ``deq`` by cycle c+9.

``bad`` is set on every cell of a packet that was appended as bad. A packet
cut by a double-bit error in its cell link (below) ends with ``eop`` and
``bad`` on the cell whose link word failed. ``length`` is given on sop and is
the length of the sop cell, also for a cut packet.

Pause
~~~~~

A ``pfc_rx`` transfer on port p sets, for every priority q with
``class_enable[q]``, the pause of queue (p, q) to end at ``t_ns_i +
pause_time[q] * PORT_QUANTUM(p)``, with ``t_ns_i`` of the same cycle. A
pause time of 0 ends the pause. Priorities without their enable bit are left
as they are. A queue is paused while ``t_ns_i`` is below its end. A transfer
in cycle c stops packets of the paused queues from starting in cycle c+2 and
later; a packet already started completes. A pause that ends by time lets
its queue start a packet on ``deq`` from 4 cycles after the first cycle in
which ``t_ns_i`` reaches its end, and one ended by a pause time of 0 from
cycle c+2.

Address lifetime
~~~~~~~~~~~~~~~~

An address is freed by its cell's ``deq`` and handed out again no earlier
than ``CFG.free_delay`` (16) cycles later, so the datapath's read of a cell
ends before the address is reused. An address is never handed out twice
while it is in use. At most ``num_cell - num_input - free_delay`` cells are
in the pools at once, because each input holds one address allocated ahead
of its next cell and the delay line holds the rest.

Link flow control
-----------------

PFC
~~~

XOFF and XON apply to the lossless priorities of PFC inputs. Priority p of
input i goes to XOFF when any of these holds:

* ``hdr(i,p) > 0``
* ``shared(i,p) >= XOFF(i,p)``
* ``in_shared(i) >= T_H_N``
* ``pool >= T_H``

and back to XON when all of these hold:

* ``hdr(i,p) = 0``
* ``shared(i,p) <= XON(i,p)``
* ``in_shared(i) <= T_H_N - HYST_INPUT``
* ``pool <= T_H - HYST_POOL``

The headroom terms keep a priority in XOFF while any of its cells sit in
headroom. A packet can go to headroom without any other XOFF term holding
(the pool just below ``T_H`` and the packet larger than the room left), and
the XOFF it then raises stops the partner before the headroom overflows.
When the XOFF and the XON conditions hold at once, for example with
``XON(k) = XOFF(k)`` at that level, the priority stays in XOFF.

Each PFC input has one request, which always holds the current state of its
lossless priorities: ``class_enable`` is the input's lossless mask, and
``pause_time[p]`` is ``PAUSE_QUANTA`` for a priority in XOFF and 0 for every
other. ``pfc_tx_valid_o`` rises when the state of any lossless priority
changes, and again every ``REFRESH_NS`` of ``t_ns_i`` after the last taken
request while any priority is in XOFF. A change while a request waits
updates the waiting request. A packet that its sender leaves open ends as
stalled (see "Cells, packets and their answers"), and its stored cells
then leave as a bad packet by the usual rules. The XOFF latency is bounded: with the channel
ready, ``pfc_tx_valid_o`` rises at most 6 cycles after the ``enq_rsp`` of the
sop whose admission made the XOFF condition true, which is at most 8 cycles
after the admission itself. XON has no stated bound, because nothing is sized
by it: the request follows the ``deq`` that made every XON condition true
within a few cycles, as the XOFF request does.

Credits
~~~~~~~

On a credit input the block returns one credit per cell of that input and
priority that leaves on ``deq``, and one per cell that it discards without a
credit violation (malformed, cut or overlong). Returns are summed per
priority while the channel is busy, and the waiting transfer's count may grow
until it is taken. Priorities with a sum take turns.

When a credit input is enabled (its ``INPUT_ENABLE`` bit goes from 0 to 1),
and for every enabled credit input after a soft reset (possibly while
``init_done_o`` is still low), the block sends one
transfer with ``set`` high for each priority below ``num_prio``, priorities
in increasing order, carrying ``CREDITS(i,p)``. These replace whatever the
sender holds. Increments summed before a set are dropped, and no increment
is sent while the input is disabled. The sender must stop sending while its
input is disabled, and must send a packet only when it holds credits for all
of its cells.

Reset and soft reset
--------------------

There is one clock domain. While ``rst_ni`` is low and until
``init_done_o`` rises, no input is granted a credit and no cell is taken.
``init_done_o`` rises at most 64 cycles after ``rst_ni`` rises. Register
reads and writes are taken once ``rst_ni`` is high. ``rst_ni`` may be
asserted at any time and must be released synchronously to ``clk_i``, for
example by the integrator's reset synchronizer, as AXI already asks of its
reset. A reset clears every queue, counter, pause, port credit and the error
log, returns the staged and active configuration sets to their reset values
(below) and disables every input.

The ``SOFT_RESET`` command clears the queues, the occupancy counters, the
statistics counters, the error log and the free list, restarts the credits of
the enabled credit inputs with ``set`` and keeps ``init_done_o`` low for at
least ``CFG.free_delay`` cycles and at most 64. It keeps both configuration
sets, the input enables, the pauses and the port credits, and it keeps the
cells waiting in the input cell queues and their credits, so the senders
need not restart. Each input discards cells up to its next sop. No cell is
taken and no ``deq`` is sent while ``init_done_o`` is low. A cell taken in
the three cycles before the soft reset still gets its ``enq_rsp``, whose
``drop`` may then be either value, and any address it got is reclaimed with
the free list. ``IRQ_STATUS`` and ``IRQ_ENABLE`` are kept.

The cells that an input discards after a soft reset, up to its next sop,
return no credit, because the ``set`` already gives the sender its whole
allocation. The block cannot tell the other cells that a credit input sent
before it received the ``set`` from later ones, and returns their credits by
the usual rules, so a sender that keeps sending across a soft reset can end
up holding more than ``CREDITS``. Senders are expected to stop before
software issues a soft reset and to wait for the ``set``. A credit sender
then begins again with a sop.

Register map
------------

Every register is 32 bits. An address that is not listed reads 0 and
ignores writes, and every access gets an OKAY response. Table registers are
indexed by ``k = 8 * i + p`` (input, priority) or ``q = 8 * port + p``;
entries at an index at or above the configured count read 0 and ignore
writes. Counters are 32 bits, saturate at 2^32 - 1 and are cleared by reset
and by a soft reset.

=========  =====================  ====  ============================================================
Offset     Name                   Acc   Contents
=========  =====================  ====  ============================================================
0x000      ``ID``                 RO    0x43420100
0x004      ``SIZES``              RO    [7:0] inputs, [15:8] ports, [23:16] priorities
0x008      ``CELLS``              RO    [15:0] cells of the buffer, [23:16] ``free_delay``
0x00C      ``STATUS``             RO    [0] init done, [1] command busy, [2] log not empty,
                                        [3] a queue is frozen
0x010      ``IRQ_STATUS``         W1C   [0] an error was logged, [1] the log dropped an entry,
                                        [2] a queue was frozen
0x014      ``IRQ_ENABLE``         RW    enables of IRQ_STATUS, reset 0
0x018      ``INPUT_ENABLE``       RW    [7:0] input enabled, reset 0, in force at once
0x01C      ``CMD``                WO    [7:0] command code; the write starts the command
0x020      ``CMD_STATUS``         RO    [7:0] status of the last command, [8] busy,
                                        [21:16] CONFIG_APPLY check bits
0x024      ``SHARED_SIZE``        RO    [13:0] shared pool size of the active set
0x028      ``POOL_USE``           RO    [13:0] cells in the shared pool
0x02C      ``FROZEN_LO``          RO    frozen queues 0 to 31
0x030      ``FROZEN_HI``          RO    frozen queues 32 to 63
0x034      ``LOG_LEVEL``          RO    entries in the error log
0x038      ``LOG_DROPPED``        RO    errors dropped because the log was full
0x040      ``LOG_INFO``           RO    oldest entry: [31] valid, [27:24] code, [22:20] malformed
                                        kind, [18:16] input or port, [14:12] priority
0x044      ``LOG_DATA``           RO    oldest entry: [12:0] address or slot, [29:16] cells lost
0x048      ``LOG_POP``            WO    any write removes the oldest entry
0x050      ``SBE_LINK``           RO    corrected single-bit errors, cell link RAM
0x054      ``SBE_PKT``            RO    packet link RAM
0x058      ``SBE_FREE``           RO    free FIFO
0x05C      ``DBE_LINK``           RO    double-bit errors, cell link RAM
0x060      ``DBE_PKT``            RO    packet link RAM
0x064      ``DBE_FREE``           RO    free FIFO
0x068      ``LOST_CELLS``         RO    addresses lost to double-bit errors
0x100      ``T_H``                RW    [13:0] shared pool threshold
0x104      ``T_H_N``              RW    [13:0] partition limit of one input's shared use
0x108      ``HYST_POOL``          RW    [13:0] XON hysteresis of the pool
0x10C      ``HYST_INPUT``         RW    [13:0] XON hysteresis of an input's shared use
0x110      ``HEADROOM_MIN``       RW    [13:0] least headroom of a lossless PFC priority
0x114      ``PAUSE_QUANTA``       RW    [15:0] pause time sent for XOFF
0x118      ``REFRESH_NS``         RW    PFC refresh interval, ns
0x120+4i   ``INPUT_MODE(i)``      RW    [0] credit input, [15:8] lossless priorities
0x140+4p   ``PORT_QUANTUM(p)``    RW    [7:0] ns per pause quantum of port p, rounded up
0x200+4k   ``MIN(k)``             RW    [13:0] reserved cells
0x300+4k   ``HEADROOM(k)``        RW    [13:0] headroom cells
0x400+4k   ``CREDITS(k)``         RW    [13:0] credits of a credit input
0x500+4k   ``XOFF(k)``            RW    [13:0] XOFF level of the shared use
0x600+4k   ``XON(k)``             RW    [13:0] XON level of the shared use
0x900      active set             RO    the registers 0x100 to 0x6FF of the set in force, at
                                        their offset plus 0x800
0x1000+4k  ``ADMITTED(k)``        RO    packets admitted
0x1100+4k  ``DROPPED(k)``         RO    packets dropped at admission (lossy, headroom, credit)
0x1200+4k  ``XOFF_COUNT(k)``      RO    transitions to XOFF
0x1300+4k  ``HEADROOM_PEAK(k)``   RO    [13:0] highest headroom use
0x1400+4k  ``OCCUPANCY(k)``       RO    [13:0] ``occ(i,p)``
0x1500+4k  ``SHARED_USE(k)``      RO    [13:0] ``shared(i,p)``
0x1600+4k  ``HEADROOM_USE(k)``    RO    [13:0] ``hdr(i,p)``
0x1700+4q  ``QUEUE_CELLS(q)``     RO    [13:0] cells in queue q
0x1800+4q  ``QUEUE_PACKETS(q)``   RO    [13:0] packets in queue q
0x1900+4i  ``INPUT_SHARED(i)``    RO    [13:0] ``in_shared(i)``
0x1940+4i  ``HEADROOM_OVF(i)``    RO    headroom overflows
0x1980+4i  ``CREDIT_VIOL(i)``     RO    credit violations
0x19C0+4i  ``MALFORMED(i)``       RO    malformed events
0x1A00+4i  ``DISABLED_DROPS(i)``  RO    cells discarded at a disabled input
=========  =====================  ====  ============================================================

Registers 0x100 to 0x6FF form the staged set, which software writes freely
and ``CONFIG_APPLY`` makes active. Their reset values, which are also the
active set after reset, make every input a PFC input with every priority
lossy and every pool but the shared one empty: ``MIN``, ``HEADROOM``,
``CREDITS``, ``HYST_POOL``, ``HYST_INPUT`` and ``HEADROOM_MIN`` are 0,
``T_H`` is the shared pool size S = ``num_cell - num_input - free_delay``
(8,168 at the default size), ``T_H_N`` and every ``XOFF`` are
``floor(S / num_input)``, every ``XON`` is half that (rounded down),
``PAUSE_QUANTA`` is 0xFFFF, ``REFRESH_NS`` 100,000 and every
``PORT_QUANTUM`` 6.

Commands
--------

Software writes the command code to ``CMD``. ``CMD_STATUS[8]`` is high
until the command completes. A write to ``CMD`` while a command is busy or
while ``init_done_o`` is low is ignored. An unknown code completes at once
with ``BST_BAD_CMD``.

=====  ====================  ================================================================
Code   Command               Effect
=====  ====================  ================================================================
1      ``CONFIG_APPLY``      Checks the staged set and, if every check passes, makes it
                             active in one cycle. Takes at most 256 cycles.
2      ``SOFT_RESET``        As in "Reset and soft reset". Completes when ``init_done_o``
                             rises again, with ``BST_OK``.
=====  ====================  ================================================================

CONFIG_APPLY
~~~~~~~~~~~~

Each failed check sets its bit in ``CMD_STATUS[21:16]`` and the status code
is that of the lowest bit set, or ``BST_OK``. A set that fails any check is
not applied. Sums run over the inputs and priorities below the configured
counts. On a credit input only ``CREDITS`` count, and on a PFC input only
``MIN`` and the ``HEADROOM`` of lossless priorities.

====  ====  =================  ====================================================================
Bit   Code  Name               Check that must hold
====  ====  =================  ====================================================================
16    1     ``BST_POOLS``      the sum of the counted ``MIN``, ``HEADROOM`` and ``CREDITS`` is at
                               most ``num_cell - num_input - free_delay``; the rest is the new
                               shared pool size S
17    2     ``BST_CREDITS``    every ``CREDITS(i,p)`` of a credit input is at least the cells of a
                               maximum packet, ``ceil(max_len / 128)`` (72)
18    3     ``BST_XON``        every XON level is reachable: ``1 <= XOFF(k)`` and ``XON(k) <=
                               XOFF(k)`` for every k below the configured counts (credit
                               inputs too), ``1 <= T_H_N``, ``HYST_INPUT <= T_H_N`` and
                               ``HYST_POOL <= T_H``
19    4     ``BST_HEADROOM``   every lossless priority of a PFC input has ``HEADROOM(k) >=
                               HEADROOM_MIN``
20    5     ``BST_THRESHOLD``  ``T_H <= S`` and ``T_H_N <= T_H``
21    6     ``BST_BUSY``       at the cycle of the switch: every input whose mode, lossless bits,
                               ``MIN``, ``HEADROOM`` or ``CREDITS`` change is disabled and has
                               ``occ`` 0 on every priority, and the pool use is at most S
====  ====  =================  ====================================================================

Thresholds and levels (``T_H``, ``T_H_N``, the hysteresis values,
``XOFF``, ``XON``, ``PAUSE_QUANTA``, ``REFRESH_NS``, ``PORT_QUANTUM`` and
``HEADROOM_MIN``) may change while traffic runs. Sops decided while
``CONFIG_APPLY`` is busy may see either set; once ``CMD_STATUS[8]`` is low
the new set is in force.

Errors
------

=========================================  ===============================================================
Event                                      Outcome
=========================================  ===============================================================
lossy drop                                 packet discarded, ``DROPPED`` counted
headroom overflow                          packet discarded, ``DROPPED`` and ``HEADROOM_OVF`` counted,
                                           logged ``BERR_HEADROOM``
credit violation                           packet discarded, ``DROPPED`` and ``CREDIT_VIOL`` counted,
                                           logged ``BERR_CREDIT``
malformed sequence                         as in the table of cell outcomes, ``MALFORMED`` counted,
                                           logged ``BERR_MALFORMED`` with its kind
cell at a disabled input                   discarded, ``DISABLED_DROPS`` counted, not logged
single-bit RAM error                       corrected, counted in ``SBE_*``
double-bit error in a cell link word       the packet on the port ends at that cell with ``eop`` and
                                           ``bad``; the queue is frozen; its remaining cells are added
                                           to ``LOST_CELLS``; ``DBE_LINK`` counted; logged
                                           ``BERR_LINK_DBE`` with port, priority and cells lost;
                                           ``IRQ_STATUS[2]``
double-bit error in a packet link word     the queue is frozen before the next packet starts; its
                                           remaining cells are added to ``LOST_CELLS``; ``DBE_PKT``;
                                           logged ``BERR_PKT_DBE``; ``IRQ_STATUS[2]``
double-bit error in the free FIFO          the address is dropped from the list, ``LOST_CELLS`` +1,
                                           ``DBE_FREE``, logged ``BERR_FREE_DBE`` with the slot
``pfc_rx`` for a priority without enable   ignored
=========================================  ===============================================================

A frozen queue sends nothing until a soft reset. Its cells stay counted in
the occupancy of their inputs, so a soft reset is the way back. Its
``QUEUE_CELLS`` and ``QUEUE_PACKETS`` are not specified while it is frozen.

In a log entry of an input error (``BERR_HEADROOM``, ``BERR_CREDIT``,
``BERR_MALFORMED``), ``LOG_INFO[14:12]`` is the priority field of the cell
that caused it and ``LOG_DATA`` is 0. In a ``BERR_FREE_DBE`` entry the input
or port field, the priority and ``LOG_DATA[29:16]`` are 0 and
``LOG_DATA[12:0]`` is the slot. The log
holds ``CFG.log_depth`` (16) entries. An error that finds it full is
counted in ``LOG_DROPPED`` and sets ``IRQ_STATUS[1]``. ``IRQ_STATUS[0]`` is
set at every logged error. ``irq_o`` is high while any enabled
``IRQ_STATUS`` bit is set.

When requests meet
------------------

=============================================  ===================================================
Requests                                       Outcome
=============================================  ===================================================
a sop admission and a release on one counter   both apply in the same cycle
a sop admission and a deq free nearby          the window in "Admission"
``CONFIG_APPLY`` and sops                      sops decided while it is busy see either set
two inputs with a cell queued                  round robin, one cell per cycle
two ports eligible                             round robin, one cell per cycle
a packet appended to the queue being read      the walk sees it; nothing is lost or reordered
a cell link written as its cell is read        the walk sees the written value
a free and a fresh address in one cycle        both; the freed address waits ``free_delay`` cycles
``pfc_rx`` and a packet start on the queue     the start wins in cycles c and c+1 (see "Pause")
a change of XOFF and a waiting PFC request     the waiting request takes the new state
a credit return and a waiting credit transfer  the waiting transfer's count grows
``INPUT_ENABLE`` cleared inside a packet       the packet completes if its sender goes on, or
                                               ends as stalled if it stops; later cells are
                                               discarded
stall ends of several inputs in one cycle      one per cycle, in any order, each in place of
                                               one take, all within the bound of the rule
a stall end and a cell of the same input       the rule's window decides
a stall end and ``SOFT_RESET``                 a stall end not yet applied when the soft reset
                                               starts is dropped with the packet
an ``INPUT_ENABLE`` write and a sop            the sop sees the new value if it is taken in or
                                               after the cycle in which the write is applied
                                               (its ``enq_rsp`` comes three or more cycles
                                               after that cycle), and the old value otherwise
``LOG_POP`` and an entry into an empty log     in the same cycle, the pop does nothing and the
                                               entry stays
``SOFT_RESET`` in mid-traffic                  as in "Reset and soft reset"
=============================================  ===================================================
