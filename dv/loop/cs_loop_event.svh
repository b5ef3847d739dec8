// Packets in flight and the timed events of the loop
class cs_loop_packet;

  int unsigned id;
  int unsigned agg;
  int unsigned flow;
  int unsigned bytes;
  int unsigned ecn;
  int unsigned cap8;
  longint unsigned t_sent;

  // Next link of the path
  int unsigned stage;

  // The block has yet to answer for this packet at the bottleneck
  bit mark_due;

  function new(int unsigned id, int unsigned agg, int unsigned flow, int unsigned bytes,
               longint unsigned t_sent);
    this.id = id;
    this.agg = agg;
    this.flow = flow;
    this.bytes = bytes;
    this.t_sent = t_sent;
    ecn = 0;
    cap8 = 0;
    stage = 0;
    mark_due = 0;
  endfunction

endclass

typedef enum {
  EV_SEND,
  EV_ARRIVE,
  EV_RECEIVE,
  EV_FEEDBACK,
  EV_METER,
  EV_TRACE
} cs_loop_kind_e;

class cs_loop_event;

  longint unsigned t_ns;
  longint unsigned order;
  cs_loop_kind_e kind;
  int unsigned index;
  cs_loop_packet pkt;
  int unsigned ece;
  int unsigned cap8;

  function new(longint unsigned t_ns, cs_loop_kind_e kind, int unsigned index = 0,
               cs_loop_packet pkt = null);
    this.t_ns = t_ns;
    this.kind = kind;
    this.index = index;
    this.pkt = pkt;
    order = 0;
    ece = 0;
    cap8 = 0;
  endfunction

endclass
