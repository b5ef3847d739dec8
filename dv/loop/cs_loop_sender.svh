// Greedy flow: it always holds a packet and asks for the next deadline as a packet leaves
class cs_loop_sender;

  int unsigned agg;
  int unsigned ctx;
  int unsigned flow;
  int unsigned bytes;
  longint unsigned packets;

  // Bytes of packets that left inside the meter window
  longint unsigned t_from;
  longint unsigned t_to;
  longint unsigned counted;

  function new(int unsigned agg, int unsigned ctx, int unsigned flow, int unsigned bytes);
    this.agg = agg;
    this.ctx = ctx;
    this.flow = flow;
    this.bytes = bytes;
    packets = 0;
    t_from = 0;
    t_to = 0;
    counted = 0;
  endfunction

  function void window(longint unsigned t_from, longint unsigned t_to);
    this.t_from = t_from;
    this.t_to = t_to;
  endfunction

  function void sent(longint unsigned t);
    packets++;
    if (t >= t_from && t < t_to) counted += 64'(bytes);
  endfunction

endclass
