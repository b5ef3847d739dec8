Control and status (cs_bm_csr)
==============================

cs_bm_csr is the buffer manager's software interface. It decodes the AXI4-Lite
registers of :doc:`interface`, holds the staged and active configuration
sets and runs their checks, runs the two commands, makes the soft reset pulse
and ``init_done``, keeps the input enables, the statistics counters and the
error log, and drives the interrupt. The other units see only its outputs
``conf``, ``input_enable``, ``soft_reset`` and ``init_done``.

======================  ===============================================================
Module                  Job
======================  ===============================================================
``cs_bm_csr``           Write decode, the read registers of this module and the read
                        select, IRQ, ``INPUT_ENABLE``, the occupancy and queue views
``cs_bm_csr_axi``       AXI4-Lite channels, one write and one read in flight
``cs_bm_csr_cmd``       ``CMD``, ``CMD_STATUS``, the soft reset pulse and ``init_done``
``cs_bm_csr_config``    Staged and active sets, their read port, CONFIG_APPLY
``cs_bm_csr_stats``     Statistics counters, headroom peaks, RAM error counters
``cs_bm_csr_log``       Staging registers, the log FIFO, ``LOG_DROPPED``
``cs_bm_csr_counter``   One saturating counter with a clear
======================  ===============================================================

Ports
-----

======================================  ====  ===============================================
Port                                    Dir   Meaning
======================================  ====  ===============================================
``s_axi_*``, ``irq_o``                  both  AXI4-Lite slave (``AXI_AW`` at least 13) and
                                              the interrupt
``soft_reset_o``                        out   one-cycle pulse of SOFT_RESET
``init_done_o``                         out   low in reset, after reset and around a soft
                                              reset, as below
``conf_o``                              out   active set (``cs_bm_conf_t``)
``input_enable_o``                      out   ``INPUT_ENABLE``, bits above ``num_input`` 0
``xoff_i``                              in    XOFF state, counted at each rise
``occ_i``                               in    occupancy counters, read and checked
``queue_status_i``                      in    queue cells, packets and frozen bits
``in_event_valid_i``, ``in_event_i``    in    one input event a cycle
``ingress_err_*``, ``free_err_*``,      in    error records, logged in this order
``queue_err_*``
``free_sbe_i``, ``queue_sbe_i``         in    corrected errors: free FIFO, cell link
                                              (``[0]``), packet link (``[1]``)
======================================  ====  ===============================================

Register access
---------------

cs_bm_csr_axi takes the write address and the write data in either order and
holds each until the other arrives. In the cycle after the later of the two
handshakes the write is offered to the register file, and it is applied in
that cycle unless it must wait (below). ``bvalid`` rises in the cycle after
the write is applied. A read address is held for one cycle in which every
part of the register file registers the word it owns, the next cycle selects
the part that owns the address, and ``rvalid`` rises in the cycle after that.
So a write whose address and data arrive together in cycle c is applied in
c+1 and answered in c+2, and a read taken in cycle c is answered in c+3. A
second write or read is not taken until the response of the first has been
accepted. The readies are gated with ``rst_ni`` itself, so they are low in
reset and an access presented in the first cycle after reset is taken in
that cycle.

Every access gets OKAY. The two low address bits are ignored, and an address
with a bit set above bit 12 reads 0 and ignores writes.

==============================================  ============================================
Access                                          Outcome
==============================================  ============================================
Write of the staged set while a command is      waits, with ``awready`` and ``wready`` low
busy                                            for the next access, until the command
                                                completes, then is applied
Write of a staged register with some byte       only the bytes with their strobe are
strobes low                                     written
Write of ``CMD``, ``INPUT_ENABLE``,             needs ``wstrb[0]``, and is ignored without it
``IRQ_ENABLE`` or ``IRQ_STATUS``
Write of ``LOG_POP``                            removes the oldest entry whatever the strobes
                                                and data, and does nothing on an empty log
Write of ``INPUT_MODE(i)`` with lossless bits   those bits are not stored and read 0
at or above ``num_prio``
Write of a read-only or unlisted register       ignored
==============================================  ============================================

The wait keeps the staged set still from the start of CONFIG_APPLY to its
switch, so the set that is checked is the set that is applied. It lasts at
most the command's duration below.

Configuration sets
------------------

Both sets are ``cs_bm_conf_t`` registers. Their reset value is the one the
register map gives, with the divisions taken at elaboration, and entries at
or above the configured counts are never written and stay 0. The active set
drives ``conf_o`` directly. Both read back through one registered read port:
the staged set at 0x100 to 0x6FF and the active set 0x800 above it.

CONFIG_APPLY
~~~~~~~~~~~~

The command runs in four steps. The walk visits the entries
``(i, p)`` with ``i < num_input`` and ``p < num_prio`` in order, one a cycle.
For each it forms the counted cells (``CREDITS`` on a credit input, else
``MIN`` plus ``HEADROOM`` if the priority is lossless) and the per-entry
checks, and a second stage adds the cells to a 21-bit sum and gathers the
check flags. When the sum is complete the scalar checks are taken, the
shared pool size ``S = num_cell - num_input - free_delay - sum`` is formed,
and every input is compared with the active set for a change of its mode,
lossless bits, ``MIN``, ``HEADROOM`` or ``CREDITS``. In the switch cycle the
BUSY check reads ``occ_i`` and ``input_enable`` of that cycle, and if every
check has passed the staged set and ``S`` are copied into the active set at
the end of the cycle.

==============================  =============================================
Cycle                           Step (N = ``num_input * num_prio``)
==============================  =============================================
w                               ``CMD`` write applied
w+1                             ``CMD_STATUS[8]`` high, walk starts
w+2 to w+1+N                    one entry a cycle
w+2+N                           last entry summed
w+3+N                           scalar checks, ``S``, changed inputs
w+4+N                           BUSY check, switch at the end of the cycle
w+5+N                           new active set on ``conf_o``, result returned
w+6+N                           ``CMD_STATUS`` shows the result, busy low
==============================  =============================================

At the default size the command takes 69 cycles from ``CMD_STATUS[8]``
rising to its fall, and 9 at the formal size.

The checks are those of the interface's table. ``S`` is kept signed: when
the counted cells exceed the pool total, ``S`` is negative, so ``T_H <= S``
(bit 20) and ``pool use <= S`` (bit 21) fail along with bit 16. The status
code is always that of the lowest bit set. ``1 <= XOFF(k)`` and ``XON(k) <=
XOFF(k)`` are checked on every configured entry, whatever the input's mode,
and the headroom minimum only on lossless priorities of PFC inputs.

Commands and init
-----------------

A ``CMD`` write is taken only while ``init_done`` is high and no command is
busy, and others are ignored without a trace. An unknown code sets
``BST_BAD_CMD`` in the next cycle and never shows busy. Each command clears
the check bits of ``CMD_STATUS`` when it starts.

SOFT_RESET applied in cycle w pulses ``soft_reset`` in w+1 and holds
``init_done`` low from w+1 to w+1+``INIT_CYCLES``. ``init_done`` rises in
w+2+``INIT_CYCLES`` and the command completes in the same cycle with
``BST_OK``. After reset ``init_done`` rises at the ``INIT_CYCLES``-th rising
edge after ``rst_ni`` rises, so it is low for ``INIT_CYCLES`` cycles.
``INIT_CYCLES`` is ``max(free_delay, num_input + 4)``, 16 at the default size
and 6 at the formal size.

The soft reset clears the statistics counters, the headroom peaks, the
error log and ``LOG_DROPPED`` in this unit. It keeps both sets,
``INPUT_ENABLE``, ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``CMD_STATUS``.

Statistics
----------

Every input is registered once, and the counters count in the next cycle,
so a read that starts two cycles after an event sees it. All counters are 32
bits, saturate and clear at a soft reset. The events of the cycle of the soft
reset pulse are not counted.

==========================  =========================================================
Register                    Counted
==========================  =========================================================
``ADMITTED(k)``             ``IEV_ADMIT`` of input and priority k
``DROPPED(k)``              ``IEV_LOSSY``, ``IEV_HEADROOM`` and ``IEV_CREDIT`` of k
``HEADROOM_OVF(i)``         ``IEV_HEADROOM`` of input i
``CREDIT_VIOL(i)``          ``IEV_CREDIT`` of input i
``MALFORMED(i)``            every event of input i with a malformed kind other than
                            ``MAL_NONE``, and every ``IEV_MALFORMED``
``DISABLED_DROPS(i)``       ``IEV_DISABLED`` of input i
``XOFF_COUNT(k)``           each cycle in which ``xoff_i`` of k rises
``HEADROOM_PEAK(k)``        the largest ``headroom_use`` of k seen
``SBE_LINK``, ``SBE_PKT``   ``queue_sbe_i[0]``, ``queue_sbe_i[1]``
``SBE_FREE``                ``free_sbe_i``
``DBE_LINK``, ``DBE_PKT``   queue error records with ``BERR_LINK_DBE``, ``BERR_PKT_DBE``
``DBE_FREE``                free list error records with ``BERR_FREE_DBE``
``LOST_CELLS``              the ``count`` of each queue record, and 1 for each free
                            list record
==========================  =========================================================

A sop that is admitted and is cut or overlong in the same cell (a sop with
eop for a packet of more than one cell, or a one-cell sop without eop)
arrives as one ``IEV_ADMIT`` with ``MAL_CUT`` or ``MAL_LONG`` in its
malformed field. It counts in both ``ADMITTED`` and ``MALFORMED``, which is
why ``MALFORMED`` looks at the malformed field and not only at the kind.

The XOFF state is followed through a soft reset, so a priority that stays in
XOFF across it is not counted again.

Error log
---------

The three reporters are registered in staging registers. In the next cycle
the staged records are written into the log in the fixed order ingress, free
list, queues, each into the next free entry, and those that find no free
entry are dropped. An entry meeting a full log is dropped even when
``LOG_POP`` frees an entry in the same cycle. The log is a flop FIFO of
``log_depth`` entries of ``cs_bm_err_t`` that takes up to three writes a
cycle. Dropped records are counted in ``LOG_DROPPED`` a cycle later.
``LOG_INFO`` and ``LOG_DATA`` show the oldest entry, and both read 0 when the
log is empty.

Interrupt
---------

``IRQ_STATUS[0]`` is set in the cycle after a record is written to the log,
``IRQ_STATUS[1]`` in the cycle after a record is dropped, and
``IRQ_STATUS[2]`` in the cycle after any configured queue's frozen bit rises.
A set in the same cycle as a write of 1 wins. ``irq_o`` is the OR of the
enabled status bits, formed from the two registers with no further delay.

Assertions
----------

The modules check the AXI handshakes on both sides and that the register
file sees a held write until it takes it, that a read returns only while one
is in flight, that the staged set is never written during CONFIG_APPLY and
that the command ends within 256 cycles, that the active set changes only at
a passing switch, that entries above the configured counts stay 0, that the
log's pointers agree with its level and every staged record is stored or
counted, that records are logged in reporter order, and that every soft
reset pulse is followed by exactly ``INIT_CYCLES`` cycles of ``init_done``
low. The counters check that they never go down and never leave saturation
without a clear.

Testbench
---------

``dv/bm/unit/cs_bm_csr`` drives the unit through its AXI port at the default
and the formal size side by side. A model in the bench keeps both sets and
computes the check bits of every CONFIG_APPLY on its own. Each check is
taken alone at its edge, once passing and once failing by one, followed by
40 random sets around the edges, and after each apply the whole active set
is read back against the model. The bench also covers the reset values, the
writes above the configured counts, byte strobes, unknown codes, SOFT_RESET
and its ``init_done`` window, the statistics counters (with admissions that
carry ``MAL_CUT`` and ``MAL_LONG``), the occupancy and
queue reads (entries above the configured counts must read 0 whatever the
units drive there), a frozen queue with its interrupt, three errors logged in one
cycle and an overflowing log.
