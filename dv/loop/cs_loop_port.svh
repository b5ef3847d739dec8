// Bottleneck port, whose marking and stamping the block under test does
class cs_loop_port extends cs_loop_link;

  int unsigned port;

  // Observations of arriving packets, and how many found a mark's worth queued
  longint unsigned observed;
  longint unsigned marked;

  function new(string name, int unsigned port, real rate, longint unsigned drained);
    super.new(name, rate, drained);
    this.port = port;
    observed = 0;
    marked = 0;
  endfunction

endclass
