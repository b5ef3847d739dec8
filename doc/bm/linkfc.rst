Link flow control (cs_bm_linkfc)
================================

cs_bm_linkfc talks to the link partners of the inputs. For each PFC input it
keeps one PFC request that always holds the current XOFF state of the input's
lossless priorities, and for each credit input it returns the credits of the
cells that left or were discarded, after first replacing the sender's count
with the configured credits whenever the input starts. The XOFF state itself
comes from the accounting unit, and the unit reads only the active set, the
input enables and ``t_ns_i``. Everything is per input, so the inputs never
share a register.

Ports
-----

==========================================  ====  ==============================================
Port                                        Dir   Meaning
==========================================  ====  ==============================================
``soft_reset_i``                            in    restarts the credits of enabled credit inputs
``conf_i``                                  in    active set: modes, lossless bits, ``CREDITS``,
                                                  ``PAUSE_QUANTA``, ``REFRESH_NS``
``input_enable_i``                          in    ``INPUT_ENABLE``
``t_ns_i``                                  in    time, for the refresh
``xoff_i``                                  in    registered XOFF state per input and priority
``free_valid_i``, ``free_i``                in    a cell sent on ``deq``, with its input and
                                                  priority
``credit_ret_valid_i``, ``credit_ret_i``    in    a discarded cell of a credit input whose
                                                  credit goes back
``pfc_tx_*``                                both  PFC requests, valid/ready
``credit_tx_*``                             both  credit transfers, valid/ready
==========================================  ====  ==============================================

PFC
---

The state of input i is ``xoff_i[i]`` masked with the input's lossless bits,
and all zero on a credit input. The request's payload is formed from it in
the same cycle: ``class_enable`` is the lossless mask (0 on a credit input),
and ``pause_time[p]`` is ``PAUSE_QUANTA`` for a priority in XOFF and 0
elsewhere. The state is also registered, and ``pfc_tx_valid_o`` is high in
any cycle whose state differs from the registered one, or while a request
is pending. So a change of ``xoff_i`` in cycle c shows in cycle c as a raised
request with the new payload, and since ``xoff_i`` comes from a register of
the accounting unit, the path to the pins is short. A request that is not
taken stays pending and takes every later change into its payload. A change
in the cycle after a take raises the request again in that cycle.

The refresh counts from the last taken request. A take in cycle T stores the
deadline, the take's ``t_ns_i`` plus ``REFRESH_NS`` as it stands in T+1, in
cycle T+1. From T+2 the unit compares ``t_ns_i`` with it each cycle, and when
``t_ns_i`` has reached it while no request is offered and some priority is
in XOFF, the request is raised in the next cycle with the payload of that
cycle. A
refresh is therefore raised no sooner than T+3, and one cycle after ``t_ns_i``
reaches the deadline. To avoid a 64-bit adder the low 32 bits of the deadline
are added with their carry, and the high half of ``t_ns_i`` is compared for
equality with the take's high half and with that plus one.

The unit adds no cycle to the XOFF latency. The interface bounds the rise
of the request at six cycles after the ``enq_rsp`` of the sop that crossed
the level, and that whole budget is the accounting unit's, from the
``enq_rsp`` to its registered XOFF.

A soft reset leaves the PFC registers alone. The accounting unit's XOFF state
falls when it clears, and that change goes out as an XON, so no partner is
left paused by a buffer that has been emptied.

Credits
-------

Each credit input keeps a 15-bit sum per priority. A cell of that input and
priority that leaves on ``deq``, and a cell returned on ``credit_ret``, each
add one, so a priority can gain two in one cycle. A return in cycle c is in
the sum in cycle c+1, and on an idle channel the transfer that carries it is
offered in c+1.

The transfer register holds valid, priority and the set flag, and its count
is taken from the sum of its priority each cycle, capped at 2^14 - 1. So the
count grows while the transfer waits, and what is above the cap stays in the
sum for a later transfer. A take subtracts the count from the sum in the same
cycle as that cycle's returns are added. After a take, or when the channel is
idle, the next transfer goes to the first priority after the one just taken,
in cyclic order, that has a sum, so priorities with credits to return take
turns.

When the input becomes an enabled credit input, and for an enabled credit
input in the cycle of ``soft_reset_i``, the unit clears the sums and marks a
set transfer pending for every priority below ``num_prio``. Pending sets go
out first, in increasing priority, each carrying ``CREDITS(i,p)`` of the
active set. The returns of a priority are dropped until its set has been
taken (the cycle of the take included), because the set replaces the
sender's count. An ``INPUT_ENABLE`` write applied in cycle w shows on
``input_enable_i`` in w+1, and the first set is offered in w+2. After a soft
reset pulse in cycle s the first set is offered in s+1.

While the input is disabled or is a PFC input, the sums are held at zero and
the transfer is withdrawn in the same cycle, even if it was waiting for
ready. This is the one case in which a valid falls without a take, and it
keeps the rule that nothing is sent to a disabled input.

Assertions
----------

Each input checks that a PFC request is held until it is taken and is raised
only for a new state or a due refresh, that a credit transfer is offered
only on an enabled credit input and keeps its priority and kind while it
waits, that a waiting count never goes down and is never zero, that set
transfers go in priority order, that the quick test for a remaining sum
agrees with the sums, and that no sum reaches the top of its range, which
would lose credits. The returns are checked to be in range and
``credit_ret`` to come only for credit inputs.

Testbench
---------

``dv/bm/unit/cs_bm_linkfc`` runs the unit at the default and the formal size
for 20,000 cycles of random XOFF changes, returns, enables, mode changes of
disabled inputs, soft resets, time jumps across 32-bit boundaries and
random readies, then stalls one sender for 9,000 cycles at two returns a
cycle so that its sum passes 2^14 - 1, then drains. The bench's own rules
check the payload and the valid of every PFC request against the state of
the same cycle, every refresh against its deadline (neither early nor late),
the order and counts of the set transfers, the turn of the priorities, and
that the credits sent never exceed the credits returned and equal them once
the channels drain.
