Buffer manager specification
============================

The buffer manager (``cs_bm``, top ``cs_bm_top``) looks after a shared packet
buffer in front of the egress ports of a DPU. It decides for every packet
that an input delivers whether it is stored, hands out the cell addresses,
links the stored packets into one queue per egress port and priority, and
gives them to the ports in order. It also tells the link partners of its
inputs when to stop, through 802.1Qbb PFC on Ethernet inputs and through
buffer credits on credit-based inputs, so that lossless priorities never
drop a packet. The block stores no packet data. The datapath writes and
reads each cell in its own memory at the address that the block gives out.

There is one clock (``clk_i``, 400 MHz) and one active-low asynchronous reset
(``rst_ni``). The ports, registers, codes and the outcome of every pair of
requests that meet are specified in :doc:`interface`. This chapter explains
how the inside is put together, and the unit chapters give the pipelines of
the units that have one:

* :doc:`ingress` (cs_bm_ingress)
* :doc:`account` (cs_bm_account)
* :doc:`freelist` (cs_bm_freelist)
* :doc:`queue` (cs_bm_queue)
* :doc:`egress` (cs_bm_egress and its pause timers)
* :doc:`linkfc` (cs_bm_linkfc)
* :doc:`control` (cs_bm_csr)

The test plan is :doc:`test_plan`.

Block diagram
-------------

::

     cell_i --> cs_bm_ingress ---- link_wr, append ----> cs_bm_queue <--> cs_bm_egress --> deq_o
  enq_rsp_o <--   |        ^                                                |     ^
                  | sop    | address                                   free |     port_credit_i,
                  v        |                                                |     pfc_rx_i
           cs_bm_account  cs_bm_freelist <----------------------------------+
                  |  ^                                                      |
                  |  +------------------------ free ------------------------+
  xoff, credit_ret|                                                         |
                  v                                                         |
           cs_bm_linkfc <--------------------- free ------------------------+
                  |
                  +--> pfc_tx_o, credit_tx_o

     cs_bm_csr (AXI4-Lite, irq_o): conf, input_enable, soft_reset and init_done to
     every unit, and occupancy, queue status, events and errors back from them

A cell enters through its input's cell queue. The ingress unit takes one cell
a cycle from all inputs, asks the accounting unit to admit the packet at its
sop, takes an address from the free list for every stored cell and answers on
``enq_rsp``. The cell's link word goes to the queue unit as the cell arrives,
and the packet joins its queue at its last cell. The egress unit picks a port
and a queue, the queue unit walks the packet's cells, and each cell leaves on
``deq``. The cell's address then goes back to the free list (after
``free_delay`` cycles), its cell back to the accounting, and its credit, on a
credit input, to the link flow control unit.

Units
-----

==================  ======================================================================
Unit                Job
==================  ======================================================================
cs_bm_ingress       Cell queues of the inputs with their credits, round robin among the
                    inputs, the packet state of each input, the malformed-sequence checks
                    and ``enq_rsp``
cs_bm_account       Occupancy counters, the admission decision at sop, releases at
                    ``deq``, and the XOFF state of every input and priority
cs_bm_freelist      Never-used addresses from a counter, the FIFO of freed addresses, the
                    address ready for the next cell, the ``free_delay`` line
cs_bm_queue         Cell link and packet link RAMs, the state of the 64 queues, append at
                    the last cell, the walk of each port's packet
cs_bm_egress        Port credits, pause timers, the choice of queue at a packet boundary,
                    round robin among ports, ``deq``
cs_bm_linkfc        PFC requests with refresh, credit returns and set transfers
cs_bm_csr           AXI4-Lite registers, configuration sets and CONFIG_APPLY, commands,
                    soft reset and ``init_done``, statistics, error log, interrupt
cs_bm_top           Wiring
==================  ======================================================================

The block shares the engine's RAM wrapper (``cs_ram_1r1w``, read latency 2),
its (72,64) SECDED encoder and decoder and its credit FIFO, and nothing else
of the engine. ``cs_bm_pkg`` holds the configuration struct, the port structs,
the records between units and the codes.

Sizes and rates
---------------

``cs_bm_cfg_t`` carries every size. Arrays inside the units are sized from it,
and the structs between units keep the widths of the largest build (8 inputs,
8 ports, 8 priorities, 13-bit addresses), with the entries above the
configured counts held at zero.

==================  =========  ========  ========
Field               Default    Formal    Layout
==================  =========  ========  ========
``num_input``       8          2         8
``num_port``        8          2         8
``num_prio``        8          2         8
``num_cell``        8,192      32        1,024
``free_delay``      16         4         16
``in_depth``        4          2         4
``max_len``         9,216      512       9,216
``log_depth``       16         4         16
``stall_cycles``    1,024      8         1,024
==================  =========  ========  ========

A cell is 128 bytes, so the default buffer is 1 MiB and a maximum packet
takes 72 cells. The inputs together and the ports together carry at most
200 Gb/s each way. The worst case for the cell rate is a stream of 129-byte
frames, each taking two cells and 149 bytes on the wire, which at 200 Gb/s is
335.6 million cells a second or 0.84 cells a cycle. The block takes one cell
in and sends one cell out every cycle, so it keeps up with every mix of packet
sizes. One port walks its queue at one cell every two cycles, because the
next cell's address comes out of a RAM read with a latency of two, and that
is above the 0.42 cells a cycle of a 100 Gb/s port.

Admission and pools
-------------------

A packet is admitted or dropped once, at its sop, for all of its
``ceil(L / 128)`` cells, so its later cells are never dropped and the
accounting never races the packet's own arrival. The buffer is split by
configuration into:

* reserved cells per input and priority (``MIN``);
* headroom per lossless priority of a PFC input (``HEADROOM``);
* credits per priority of a credit input (``CREDITS``);
* the shared pool, which is what remains of
  ``S = num_cell - num_input - free_delay`` once the others are taken.

The inputs and ``free_delay`` are taken off because each input holds one
address allocated ahead of its next cell and the delay line holds the
addresses of cells just sent. At the default size with the reset
configuration, every input is a PFC input with lossy priorities, so all
8,168 cells of S form the shared pool.

On a PFC input a packet takes its cells from its reserved cells first, then
from the shared pool as long as the pool stays within ``T_H`` and the input's
shared use within ``T_H_N``, and then, for a lossless priority, from its
headroom. ``T_H_N`` is the partition limit of one input: it keeps any input
from holding more than its share of the shared pool, which is what breaks the
circular wait of two buffers that feed each other ("Solution to Defeat this
Deadlock: Partitioning" in the flow-control tutorial). Software sets it,
typically to ``T_H`` divided by the number of PFC inputs, so the block has no
divider. A cell that leaves is released in the opposite order, headroom
first. On a credit input the packet is admitted while the occupancy of its
input and priority stays within ``CREDITS``, and a packet beyond it is a
credit violation.

For example, an 8-cell packet arrives on input 2, priority 3, which is
lossless, with 5 of its 16 reserved cells in use. It takes the 11 free
reserved cells and needs none of the shared pool. Had only 2 reserved cells
been free, the other 6 would have come from the shared pool if it had room,
or else all 6 from headroom, never split between the two.

Queues and RAMs
---------------

Three RAMs sit behind the RAM wrapper, each word protected by SECDED and
each seeing at most one read and one write a cycle. Above 4,096 bits the
wrapper maps a RAM to ASAP7 register-file macros, so at the formal size every
RAM is in flops.

==============  ===================  ============================================
RAM             Index                Word
==============  ===================  ============================================
Free FIFO       FIFO slot            a freed cell address
Cell link       cell address         the address of the packet's next cell
Packet link     first cell address   first cell, cell count, length, input and
                                     bad flag of the queue's next packet
==============  ===================  ============================================

A packet joins the tail of its queue only after its last cell
(:doc:`interface`, "Queues and egress"), so a port never sees part of a
packet and a dropped packet never touches the queues.
The queue state (head, tail, packets, cells) of all 64 queues is in flops.
The walk of a packet reads the cell link of each cell to find the next one,
and a write to a word that the walk is about to read is forwarded to it.

Egress and pause
----------------

Each port holds a credit count for its transmit FIFO. A port with a credit
and a nonempty, unpaused, unfrozen queue is eligible, and the egress unit
sends round robin among eligible ports, one cell a cycle. At a packet
boundary a port starts the packet at the head of its highest such queue and
stays with it to its eop. A ``pfc_rx`` transfer sets the pause of each
enabled priority of its port to end at ``t_ns_i + pause_time * PORT_QUANTUM``,
where ``PORT_QUANTUM`` is the time of 512 bits at the port's rate in whole ns
(6 for 100 Gb/s, rounded up from 5.12). A pause stops the next packet of that
priority from starting and lets a started packet finish.

Link flow control
-----------------

The accounting unit keeps the XOFF state of every lossless priority of every
PFC input, with hysteresis. A priority goes to XOFF when its shared use, its
input's shared use or the pool reaches its level, and back to XON when all
three are at or below their XON levels and its headroom is empty. The
headroom term matters when one priority of an input is paused at its port
while the others drain: without it the input would send XON while the
paused priority's headroom is still full.

The link flow control unit turns that state into one PFC request per input,
raised at every change and repeated every ``REFRESH_NS`` while any priority
stays in XOFF, so the partner's pause never runs out while the condition
holds. The headroom of a lossless priority must cover what arrives after
XOFF is decided. Following "PFC Max Total Delay Calculations" in the
flow-control tutorial, that is two maximum frames, one PFC frame, twice the
cable delay and twice the interface delay, plus the block's own XOFF latency
of at most 8 cycles (20 ns). As an example, a 100 Gb/s link over 100 m of
fiber (about 500 ns each way) gives 2 x 9,216 + 64 + 2 x 6,250 + 250 =
31,246 bytes before the interface delays, which is 245 cells of jumbo frames.
Small frames use cells less well (a 129-byte frame takes two cells), so
software sizes ``HEADROOM`` for the frame mix it expects.

On a credit input the unit returns one credit for every cell of that input
that leaves on ``deq`` and for every cell that is discarded without a credit
violation, summed per priority while the channel is busy. When a credit
input is enabled, and for every enabled credit input after a soft reset, it
first sends one ``set`` transfer per priority with ``CREDITS``, which
replaces whatever the sender held. A sender must hold credits for all the
cells of a packet before it starts it, because admission reserves them all at
sop, so ``CREDITS`` is at least a maximum packet (72 cells).

Configuration
-------------

Software writes a staged set of registers and makes it active with
``CONFIG_APPLY``. The command walks the staged set one entry a cycle,
checking every coupling relation (the pools add up to at most the buffer,
credits cover a maximum packet, every XON level is reachable, lossless
headroom meets its minimum, ``T_H`` fits in the shared pool), and in the
cycle of the switch it checks that no input whose pools or mode change is
enabled or holds a cell and that the pool's use fits the new shared pool. A
set that fails any check is not applied, and the status names the first
failed check. Thresholds and levels may change while traffic runs, so a
typical change of ``T_H_N`` applies at once. A change of an input's pools
needs the input disabled and drained first.

Errors
------

Every taken cell gets its ``enq_rsp``, so nothing is lost silently at the
inputs. Malformed sequences are dropped before admission where possible, and
an admitted packet that is cut short or runs long leaves as a packet marked
``bad`` with the rest of its reservation released, so every address comes
back. A single-bit RAM error is corrected and counted. A double-bit error in
a link word freezes its queue: the packet on the port ends at once with
``eop`` and ``bad``, the port goes on with its other queues, and the cells
left in the broken chain are counted as lost. A double-bit error in the free
FIFO drops that address. Errors go into a 16-entry log with an interrupt.

Reset and soft reset
--------------------

``init_done_o`` is low in reset and for ``INIT_CYCLES = max(free_delay,
num_input + 4)`` cycles after it (16 at the default size). No cell is taken
and no ``deq`` is sent while it is low, and the inputs get their first cell
queue credits after it rises. The free list needs no sweep, because
never-used addresses come from a counter.

``SOFT_RESET`` pulses ``soft_reset`` for one cycle, on which every unit
clears its state as after reset, and holds ``init_done_o`` low in that cycle
and the ``INIT_CYCLES`` cycles after it, long enough that a cell just sent is
no longer being read when its address could be handed out again. It keeps
both configuration sets, the input enables, the pauses, the port credits and
the cells waiting in the input cell queues. The link flow control unit keeps
its PFC state through it, so the XON that follows the emptied buffer goes out
as a change.
