// Behavioral network of the closed-loop tests
package cs_loop_pkg;

  `include "cs_loop_event.svh"
  `include "cs_loop_calendar.svh"
  `include "cs_loop_link.svh"
  `include "cs_loop_hop.svh"
  `include "cs_loop_port.svh"
  `include "cs_loop_sender.svh"
  `include "cs_loop_delay.svh"

endpackage
