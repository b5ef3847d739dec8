// Reverse path of one aggregate: an fb_out comes back as fb_in a fixed delay later
class cs_loop_delay;

  int unsigned agg;
  longint unsigned delay_ns;
  longint unsigned carried;
  int unsigned last_ece;
  int unsigned last_cap8;

  function new(int unsigned agg, longint unsigned delay_ns);
    this.agg = agg;
    this.delay_ns = delay_ns;
    carried = 0;
    last_ece = 0;
    last_cap8 = 0;
  endfunction

  function cs_loop_event carry(longint unsigned t, int unsigned ece, int unsigned cap8);
    cs_loop_event ev = new(t + delay_ns, EV_FEEDBACK, agg);
    ev.ece = ece;
    ev.cap8 = cap8;
    carried++;
    last_ece = ece;
    last_cap8 = cap8;
    return ev;
  endfunction

endclass
