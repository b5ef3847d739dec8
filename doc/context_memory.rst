Context memory (cs_ctxmem)
==========================

cs_ctxmem holds the state rows of the S and R lanes: the sender RAM and the
flow RAM of the S lane and the receiver RAM of the R lane. A lane reads the
rows of an operation when it issues the operation (stage 0) and gets them back
at the end of the merge stage (stage 3), corrected, with every retired
write-back applied, and with match flags that tell which older operations of
the same row are still in flight. The lane writes each row back at a fixed
stage, and cs_ctxmem keeps the last write-backs in a history that the lane's
forwarding views read. cs_ctxmem also runs the init sweep after reset and
keeps the scrub pointers.

Every 64-bit word of a row has its own (72,64) SECDED code (cs_secded_enc and
cs_secded_dec), so a row of *n* words is stored as *n* * 72 bits in one
cs_ram_1r1w.

=========  ====================  =====  ==========  ===================  ===================
RAM        Rows                  Words  RAM width   Macros, default      Macros, layout
=========  ====================  =====  ==========  ===================  ===================
sender     ``num_ctx``           13     936         480 (32 x 15)        60 (4 x 15)
flow       ``num_flow``          3      216         512 (128 x 4)        64 (16 x 4)
receiver   ``num_ctx``           5      360         192 (32 x 6)         24 (4 x 6)
=========  ====================  =====  ==========  ===================  ===================

The macro counts are banks in depth times slices in width of
``fakeregfile_128x64``. At the formal size (8 contexts, 16 flows) the sender
RAM takes 15 macros and the flow and receiver RAMs are flops, because they
hold 4,096 bits or fewer.

Pipeline
--------

===========  ==============================================================
Stage        Work
===========  ==============================================================
0            read address of every row the operation takes part in
1            RAM macro (or first flop stage)
2            RAM output register, SECDED decode of every word
3            bypass, match flags, repair of uncorrectable rows
4 (input)    registered result on ``s_*_o`` and ``r_*_o``
===========  ==============================================================

The RAM data arrives in stage 2, which is a full cycle on the RAM's own
output register, so we decode there and register the corrected words. The
merge stage then has only compares and multiplexers.

Which rows an operation takes part in is fixed by its code. Every S-lane
operation except ``SOP_NONE`` and ``SOP_SKIP`` reads and writes back its
sender row. ``SOP_SEND``, ``SOP_JOIN``, ``SOP_SCRUB`` and ``SOP_OPEN`` also
read and write back a flow row. An open takes the row that it visits, which
we pick at issue from the visit pointer and hand on in ``s_issue_o.flow``
(:doc:`specification`, "Visited row"). Every R-lane operation except ``ROP_NONE`` reads and
writes back its receiver row. An operation that does not take part in a row
gets that row as all zeros with clear flags, never reads the RAM, and its
index fields are ignored (they may be out of range).

Write-back and bypass
~~~~~~~~~~~~~~~~~~~~~

A write-back presented in cycle *w* is stored in history entry 1 at the end
of *w*. In cycle *w* + 1 that entry is encoded and written into the RAM, so a
read issued in cycle *c* sees every write-back up to cycle *c* - 2. We take
this extra cycle so that the encoders sit behind a register and not behind
the lane's write-back logic.

At the merge of an operation issued in cycle *c* (cycle *c* + 3) the
write-backs of cycles *c* - 1 to *c* + 2 are history entries 4 to 1. If one
of them wrote the same row, the newest one replaces the RAM data whole. A
write-back in the merge cycle itself belongs to the operation at distance
``S_FWD_SEND`` (or ``S_FWD_FLOW``, ``R_FWD``), which is still in flight, so
its match bit covers it. For example, with a send to context 5 issued in cycle
100 and an older send to context 5 issued in cycle 88, the older one writes
back in cycle 101, the RAM read of cycle 100 misses it, and the merge in cycle
103 takes the row from history entry 2.

Match flags
~~~~~~~~~~~

``s_match_send_o[k]`` is set when the operation *k* positions ahead in the
lane (at stage 3 + *k* while this one merges) takes part in the sender row and
has the same context, for *k* = 1 to ``S_FWD_SEND`` (10).
``s_match_flow_o[k]`` is the same for the flow row, *k* = 1 to ``S_FWD_FLOW``
(15), and ``r_match_o[k]`` for the receiver row, *k* = 1 to ``R_FWD`` (11).
Both operations must take part in the row, so ``SOP_SKIP`` and ``SOP_NONE``
never match and never cause a match, and neither does the flow index of an
operation without a flow row. The flags are computed from a shift register
that follows every issued operation from issue to its last write-back, and
they travel with the operation unchanged because there are no stalls after
issue.

For the first stage of cs_rxest the receiver flags are also given as one-hot
picks, registered beside them: ``r_near_o`` is the lowest set flag, the
nearest older operation of the row, and ``r_near_start_o`` the lowest set
flag at *k* = 3 or more, where t_start is final (:doc:`receive_lane`). This
keeps the priority and its fan-out off the elapsed times of that stage.

History
~~~~~~~

``s_send_hist_o[j]`` is the sender row written back *j* cycles ago, which is
view position ``S_WB_SEND`` + *j*. ``s_flow_hist_o[j]`` (view position
``S_WB_FLOW`` + *j*) and ``r_hist_o[j]`` (view position ``R_WB`` + *j*) do
the same for the other two RAMs. A cycle without a write-back shifts in a row
of zeros. The consumers read an entry only when the matching flag is set.

Uncorrectable errors
--------------------

A word with a single-bit error is corrected in stage 2 and counted. A row
with an uncorrectable word is superseded when the bypass hits or any match
flag of that row is set, because newer data then replaces the whole row at
its home stage. A superseded row is passed on as decoded, with the bad word
as read, and is only counted. One consumer reads a field before its home: the
idle branch of the pacer reads F at stage 12, and when the operation one
position ahead repaired the row it reads F as V (pacer, "Virtual clock"). A row that is not superseded is repaired
as follows.

===========================  ================================================================
Bad words                    Merged row
===========================  ================================================================
sender word 0 or 1 only      Both configuration words are taken from the good copy. Nothing
                             else changes.
sender words 0 and 1         The row is all zeros, so the aggregate is closed (``cfg_lost``).
sender, any of words 2-12    Poisoned: ``cfg`` is the good configuration copy with the poison
                             count of the epoch plus one (modulo 256) and ``seeded`` clear,
                             ``cfg_copy`` equals it, ``ss_done`` is set and the rest of
                             ``sig`` is zero, ``r``,
                             ``r_min`` and ``r_bkt`` are ``r_min_def`` B/s, V and every
                             timestamp are zero (``send_poison``).
flow word 0 (binding)        ``binding`` becomes {bound 0, lost 1, ctx 0, epoch 0}.
flow word 1 (finish)         ``finish`` becomes zero and ``binding.lost`` is set, the binding
                             is kept.
flow word 2 (last deadline)  ``last_deadline`` becomes zero.
receiver, any word           Fresh estimator: every field zero except ``win`` = ``w_init``,
                             and ``open`` and ``open_copy`` both set from the open bit of
                             word 0, or from ``open_copy`` in word 2 if word 0 is bad. With
                             both words bad the context is closed.
===========================  ================================================================

The flow rules combine when several words are bad. A poison outranks a
configuration repair, and ``cfg_lost`` outranks both. Poisoning clears
``seeded``, so the operation that found the error (or the next timed event)
seeds every timestamp with its own t_ns, and a corrupted last-control time
can never freeze the rate. The poison count in the epoch makes every flow's
finish tag read as V, and a count that wraps to 0 gets the aggregate a fresh
stamp at stage 4 (:doc:`specification`, "Finish-tag validity"). A flow whose last deadline was lost restarts its deadline clamp at zero,
so its next deadline can be earlier than the last one returned. This is
listed in :doc:`known_issues`.

The memory flags travel with the operation to stage 4:

=================  ===============================================================
Flag               Set when
=================  ===============================================================
``send_sbe``       a word of the sender row had a single-bit error
``send_dbe``       a word of the sender row was uncorrectable, superseded or not
``send_poison``    the sender row was replaced by the poisoned row
``cfg_lost``       both configuration copies were bad and the row was closed
``flow_sbe``       a word of the flow row had a single-bit error
``flow_dbe``       a word of the flow row was uncorrectable, superseded or not
``flow_lost``      the flow row was repaired by the rules above
``recv_sbe``       a word of the receiver row had a single-bit error
``recv_dbe``       a word of the receiver row was uncorrectable, superseded or not
``recv_reset``     the receiver row was replaced by a fresh estimator
=================  ===============================================================

``ecc_sbe_o`` and ``ecc_dbe_o`` (indexed by ``cs_ram_e``) pulse for one cycle
together with ``s_valid_o`` or ``r_valid_o`` and repeat the ``*_sbe`` and
``*_dbe`` flags, one pulse per RAM and operation. A row read by several
operations before it is rewritten is counted once per read.

Init sweep and scrub pointers
-----------------------------

After reset, the sweep writes one row of every RAM per cycle, rows 0 upward,
each as all-zero words. An all-zero word is a valid codeword of the Hsiao code,
so the rows are closed, unbound and zero with correct check bits, and a
receiver row has a window of zero until CTX_OPEN sets it. ``init_done_o``
rises at the edge that writes the last row (:doc:`interface`, "Reset") and
stays high until the next reset. No operation may issue while it is low.

==========  ==============  ==================
Size        Sweep, cycles   At 400 MHz
==========  ==============  ==================
default     16,384          41 us
layout      2,048           5.1 us
formal      16              40 ns
==========  ==============  ==================

The scrub pointers ``scrub_send_idx_o``, ``scrub_flow_idx_o`` and
``scrub_recv_idx_o`` start at 0 and advance by one, wrapping at ``num_ctx``
or ``num_flow``, each time an ``SOP_SCRUB`` (sender and flow) or
``ROP_SCRUB`` (receiver) issues. cs_evq builds the scrub operation from the
pointers, and the operation reads and writes back its rows like any other,
which rewrites a corrected row and so removes a single-bit error from the
RAM. A double-bit error found by a scrub is repaired or poisoned by the rules
under "Uncorrectable errors" and written back with good check bits.

Scrub operations take only the lane cycles that nothing else may use
(:doc:`event_queues`, "Scrub slots"), so the scrubber's progress is this.
The S lane scrubs one sender row and one flow row, and the R lane one
receiver row, in every cycle in which scrubbing is enabled and the lane has
no operation it may issue. A full pass takes ``num_ctx`` such cycles for the
sender and receiver RAMs and ``num_flow`` for the flow RAM (4,096 and 16,384
at the default size). Under traffic that fills every cycle of a lane the
scrubber of that lane stops, however long the traffic lasts, and no single-bit
error is removed from those RAMs meanwhile, although every operation still
corrects what it reads. Scrubbing is also suspended during a PARAM_LOAD
quiesce. For example, a lane that is busy three cycles in four completes a
flow pass in about 65,536 cycles (164 us at 400 MHz). Software sees a
starved lane in ``STATUS``.

Ports
-----

The unit has the parameter ``CFG`` (``cs_cfg_t``) and the clock, reset and
``params_i`` inputs common to the lane units. Of the parameter set only
``r_min_def`` and ``w_init`` are used, for the poisoned and fresh rows.

========================  ===  ======================  ===============================================
Port                      Dir  Type                    Meaning
========================  ===  ======================  ===============================================
``init_done_o``           out  logic                   init sweep finished
``s_valid_i``             in   logic                   S-lane operation issued (stage 0)
``s_issue_i``             in   ``cs_s_issue_t``        the operation
``s_valid_o``             out  logic                   merged operation, stage 4 input
``s_issue_o``             out  ``cs_s_issue_t``        the operation, unchanged
``s_srow_o``              out  ``cs_srow_t``           merged sender row
``s_frow_o``              out  ``cs_frow_t``           merged flow row
``s_mem_o``               out  ``cs_s_mem_t``          memory flags
``s_match_send_o``        out  [S_FWD_SEND:1]          sender-row match flags
``s_match_flow_o``        out  [S_FWD_FLOW:1]          flow-row match flags
``s_wb_send_valid_i``     in   logic                   sender write-back, stage ``S_WB_SEND``
``s_wb_send_ctx_i``       in   [CTX_W-1:0]             its context
``s_wb_send_row_i``       in   ``cs_srow_t``           its row
``s_wb_flow_valid_i``     in   logic                   flow write-back, stage ``S_WB_FLOW``
``s_wb_flow_idx_i``       in   [FLOW_W-1:0]            its flow
``s_wb_flow_row_i``       in   ``cs_frow_t``           its row
``s_send_hist_o``         out  ``cs_srow_t`` [10:1]    sender rows written back 1 to 10 cycles ago
``s_flow_hist_o``         out  ``cs_frow_t`` [15:1]    flow rows written back 1 to 15 cycles ago
``r_valid_i``             in   logic                   R-lane operation issued (stage 0)
``r_issue_i``             in   ``cs_r_issue_t``        the operation
``r_valid_o``             out  logic                   merged operation, stage ``R_EST`` input
``r_issue_o``             out  ``cs_r_issue_t``        the operation, unchanged
``r_rrow_o``              out  ``cs_rrow_t``           merged receiver row
``r_mem_o``               out  ``cs_r_mem_t``          memory flags
``r_match_o``             out  [R_FWD:1]               receiver-row match flags
``r_near_o``              out  [R_FWD:1]               lowest set flag of ``r_match_o``
``r_near_start_o``        out  [R_FWD:1]               lowest set flag at *k* >= 3
``r_wb_valid_i``          in   logic                   receiver write-back, stage ``R_WB``
``r_wb_ctx_i``            in   [CTX_W-1:0]             its context
``r_wb_row_i``            in   ``cs_rrow_t``           its row
``r_hist_o``              out  ``cs_rrow_t`` [11:1]    receiver rows written back 1 to 11 cycles ago
``scrub_send_idx_o``      out  [CTX_W-1:0]             next sender row to scrub
``scrub_flow_idx_o``      out  [FLOW_W-1:0]            next flow row to scrub
``scrub_recv_idx_o``      out  [CTX_W-1:0]             next receiver row to scrub
``ecc_sbe_o``             out  [2:0]                   corrected error seen, per RAM
``ecc_dbe_o``             out  [2:0]                   uncorrectable error seen, per RAM
========================  ===  ======================  ===============================================

The lanes must keep these rules, and assertions in the unit check them:

* No operation issues while ``init_done_o`` is low.
* Every operation that reads a row writes it back at exactly its fixed stage,
  with the same index, and no other write-back happens.
* A row that is read or written back has an index below ``num_ctx`` or
  ``num_flow``, and a written-back row holds no unknown bits.
* A scrub operation carries the current scrub pointers as its indices.

Verification
------------

The unit testbench (``dv/unit/cs_ctxmem``) runs random S-lane and R-lane
operations of every code at 6 contexts and 12 flows, so that the pointers
wrap at counts that are not powers of two. It writes back rows of random
content at the fixed stages and keeps its own model of the rows as written,
of the RAM contents one cycle behind them, and of the operations in flight.
At every merge it checks the row, the flags and the match vectors, and every
cycle it checks the history and the scrub pointers.

Errors are injected by flipping stored codeword bits through hierarchical
references into the RAM arrays (``u_regfile.memory`` of the sender macros,
``g_flops.memory`` of the flop RAMs), one or two bits in each chosen word, and
only into rows with no write-back pending. The testbench predicts the outcome
from the number of flips in each word, without a decoder of its own. Each
run covers corrections in all three RAMs, poisoning, a closed sender row, a
configuration copy repair, flow repairs, receiver restarts (closed and open),
superseded errors, bypass hits and matches in every RAM, a reset in
mid-traffic, and operations in the first cycle after the sweep. The sweep
length is checked against the table above.

Error injection
---------------

Tests inject RAM errors by flipping stored bits through hierarchical
references, so the place of every stored bit is part of this specification.
The three RAMs are ``u_ctxmem.u_send_store.u_ram``,
``u_ctxmem.u_flow_store.u_ram`` and ``u_ctxmem.u_recv_store.u_ram`` inside
``cs_top``. A row of *W* words is stored as one codeword row of 72 * *W* bits,
word *w* in bits 72 *w* to 72 *w* + 71, with its data bits 63 to 0 first and
its eight check bits above them.

A RAM of more than 4,096 bits is built from macro tiles. Row *r* sits in bank
*r* / 128 at address *r* mod 128, and codeword bit *b* in slice *b* / 64 at
bit *b* mod 64, so the bit is
``u_ram.g_macro.g_bank[r / 128].g_slice[b / 64].u_regfile.memory[r mod 128][b mod 64]``.
A smaller RAM (the receiver RAM at the formal size) is flops, and its bit is
``u_ram.g_flops.memory[r][b]``. A flop RAM is written by the wrapper's own
process, so tests flip bits in macro tiles only. Flip bits only in a row with no write-back
pending, because a write-back replaces the whole row.
