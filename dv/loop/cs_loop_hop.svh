// Quarter-log2 capacity code of a rate in B/s, 4 * log2 rounded down
function automatic int unsigned cap_code(real rate);
  real code = $floor(4.0 * $ln(rate) / $ln(2.0));
  if (code < 1.0) return 1;
  if (code > 255.0) return 255;
  return int'(code);
endfunction

// Forwarder hop that marks and stamps by itself
class cs_loop_hop extends cs_loop_link;

  int unsigned q_shift;
  int unsigned code;

  // A hop that has never been backlogged stamps nothing
  bit backlogged;

  function new(string name, real rate, int unsigned q_shift = 2);
    super.new(name, rate);
    this.q_shift = q_shift;
    code = cap_code(rate);
    backlogged = 0;
  endfunction

  // MAX-combine the mark, MIN-stamp the code; returns when the packet has left
  function longint unsigned forward(cs_loop_packet pkt, longint unsigned t);
    longint unsigned t_depart;
    int unsigned found;
    int unsigned mark;
    found = enqueue(t, pkt.bytes, t_depart);
    mark = found >> q_shift;
    if (mark > 255) mark = 255;
    if (mark > pkt.ecn) pkt.ecn = mark;
    if (found > 0) backlogged = 1;
    if (backlogged && (pkt.cap8 == 0 || code < pkt.cap8)) pkt.cap8 = code;
    return t_depart;
  endfunction

endclass
