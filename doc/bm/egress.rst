Egress scheduler (cs_bm_egress)
===============================

cs_bm_egress decides, in every cycle, which port's walk steps in the queue
unit (:doc:`queue`), and puts the cell of that step on deq. It keeps a
credit count per port and the pause of every queue, picks the highest queue
of a port that may start at a packet boundary, and goes round robin among
the ports that can step. The decision is made from registers in the cycle of
the step, and the cell leaves from the deq register in the next cycle,
together with its free record.

The pause timers are a unit of their own, ``cs_bm_pause``.

Ports
-----

=====================  ====  ================================================
Port                   Dir   Meaning
=====================  ====  ================================================
``soft_reset_i``       in    Restarts the round robin. Credits and pauses
                             stay.
``init_done_i``        in    No step while low, and no deq leaves.
``quantum_i``          in    ``PORT_QUANTUM`` of every port, ns per quantum.
``port_credit_i``      in    One credit back from port p.
``pfc_rx_valid_i``,    in    PFC frame received on port p.
``pfc_rx_i``
``t_ns_i``             in    Time, never decreasing.
``queue_ready_i``,     in    From the queue unit (:doc:`queue`).
``walk_i``
``step_o``,            out   The stepping port (one-hot) and the decision for
``pick_o``                   every port.
``cell_i``,            in    The cell of the step.
``cell_input_i``
``deq_valid_o``,       out   The cell, one cycle after its step.
``deq_o``
``free_valid_o``,      out   Its address, input and priority, in the same
``free_o``                   cycle as deq.
=====================  ====  ================================================

Choice within a port
--------------------

A queue may start when it has a packet waiting, is not frozen and is not
paused. For every port the scheduler takes the highest such queue, priority
7 first, leaving out the queue of the packet the port has loaded. The walk
puts that queue back in when the loaded packet ends and its queue still has
a packet, because only the walk knows that in time.

A loaded packet whose sop has not gone starts only while its queue is not
paused and no higher queue may start. Otherwise, if some queue may start,
the port steps without sending and loads that queue's head instead. The
decision is made at the packet boundary, when the previous packet's eop
leaves, and is looked at again in the cycle of the sop. So a packet never
starts on a paused queue, and a packet that joins a higher queue early
enough is sent first (:doc:`interface`, "Queues and egress", gives the
window).

A port can step when its walk is ready (:doc:`queue`, "Walk steps"), it
holds a credit, and it either has a cell to send or a queue it may load.
Among those ports the grant goes to the first one after the last grant, in
port order. A step that loads without sending takes no credit.

Credits
-------

A port's count is 8 bits, zero after reset and kept through a soft reset. A
pulse on ``port_credit_i`` adds one at the end of its cycle, and a sending
step takes one at the end of the step. A cell stepped in the last cycle
before ``init_done_i`` falls is withdrawn from deq and its credit given back,
so nothing leaves while ``init_done_i`` is low. Its queue is cleared by the
soft reset that lowers ``init_done_i``.

Pause
-----

A ``pfc_rx`` transfer on port p in cycle c pauses queue (p, q), for every q
with ``class_enable[q]``, until t_ns reaches t(c) + ``pause_time[q]`` *
``PORT_QUANTUM(p)``. The timer holds the ns left, at most 65,535 * 255 =
16,711,425, so 24 bits. It counts down by the steps of t_ns and stops at
zero, since t_ns never goes back.

=====  =====================================================================
Cycle  Work
=====  =====================================================================
c      frame in
c+1    frame registered; from here to c+3 the newest frame decides, so the
       queue is paused if its time and the port's quantum are nonzero, and
       released otherwise
c+2    the time times the low and the high half of the quantum
c+3    the two products added
c+4    the timer holds the product, end - t(c), and counts down from here
=====  =====================================================================

The time steps come from three registers of t_ns. Only the low 24 bits are
subtracted, and the upper 40 bits are compared for equal, or one apart when
the subtraction borrows, which keeps each step to one cycle. A step of 2^24
ns or more is clipped, since it ends every pause. The timer in cycle x holds
end - t(x-4), and the queue stays paused while the timer holds more than
t(x-2) - t(x-4), or in c+3 while the product is more than t(c+1) - t(c). The
compare thus looks one step past the count, and a queue whose pause runs out is released three cycles after the first cycle e in
which t_ns is at or above its end. A packet may start from it on deq in e+4.
Each port keeps its own copies of the steps, and each timer its own copy of
the quantum, for the fan-out.

For example, a frame in cycle 100 at t_ns 5,000 with 40 quanta of 1 ns ends
at 5,040. If t_ns is 5,040 first in cycle 140, the scheduler sees the queue
released in cycle 143 and its packet can leave on deq in 144.

A later frame for the same queue replaces the timer. A transfer in cycle c
stops packets from starting on deq in c+2 and later, because the sop step
for c+2 is in c+1 and sees the frame's own register. In the same way a frame
with a time of 0 in cycle c lets packets start on deq from c+2. A packet that
started before a pause goes on to its eop.

Rates and latency
-----------------

The scheduler steps at most one port per cycle, and a port at most every
two cycles. With every step of a busy port sending a cell, two busy ports
fill every cycle. The only step that sends nothing is a load on an idle port
(or after a pause or a higher queue cancels a load). The unit testbench
measured, with queues filled behind a pause and then released, ports
returning a credit in the cycle after each deq:

=====================================  ============================
Traffic                                Cells per cycle
=====================================  ============================
8 ports, 64 to 9,216 bytes             1.000
2 ports, 129 to 256 bytes              1.000
2 ports, 64 to 128 bytes               1.000
1 port, 64 to 9,216 bytes              0.500
1 port, 64 to 128 bytes                0.500
=====================================  ============================

The figure for several ports counts the cycles while at least two of them
still hold cells. An idle port with a credit sends the sop of a packet
appended in cycle a in cycle a+4.

Choices the interface leaves open
---------------------------------

* A queue whose pause runs out may start a packet on deq four cycles after
  the first cycle in which t_ns is at or above its end. A pause never ends
  early, so no packet starts while t_ns is below its end.
* A frame with a time of 0 releases its queues at once, and a packet may
  start from them on deq two cycles after the frame, as a pause takes hold.
* A frame for a port whose quantum is 0 pauses nothing.
* A packet appended to a higher queue in the cycle of a lower packet's sop
  step does not stop that sop, because the queue counts are registered.
* A cell stepped just before ``init_done_i`` falls is withdrawn and its
  credit given back.

Assertions
----------

* At most one grant per cycle, and no deq while ``init_done_i`` is low.
* No port sends without a credit, or gets more than 255 back.
* No packet starts on a paused queue.
* A port never sends in two cycles in a row.
* On every port a sop comes only outside a packet and every other cell only
  inside one, with the priority of its sop.
* t_ns never decreases.
