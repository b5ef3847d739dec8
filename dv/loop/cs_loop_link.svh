// A link with a FIFO in front: packets queue and leave one after another at the link rate
class cs_loop_link;

  string name;
  real rate;

  // Packets in the queue, the head on the wire
  longint unsigned depart[$];
  int unsigned sizes[$];
  longint unsigned busy_until;
  longint unsigned drained;
  longint unsigned packets;
  int unsigned peak;

  // Time integrals of the occupancy in packets times ns, from the meter start and from zero
  bit metering;
  longint unsigned t_meter;
  longint unsigned t_last;
  real area;
  real area_total;

  function new(string name, real rate, longint unsigned drained = 0);
    this.name = name;
    this.rate = rate;
    this.drained = drained;
    busy_until = 0;
    packets = 0;
    peak = 0;
    metering = 0;
    t_meter = 0;
    t_last = 0;
    area = 0.0;
    area_total = 0.0;
  endfunction

  function longint unsigned service_ns(int unsigned bytes);
    return longint'($floor(real'(bytes) * 1.0e9 / rate + 0.5));
  endfunction

  function void integrate(longint unsigned t);
    if (t <= t_last) return;
    if (metering) area += real'(depart.size()) * real'(t - t_last);
    area_total += real'(depart.size()) * real'(t - t_last);
    t_last = t;
  endfunction

  // Take off the packets that have left by t
  function void advance(longint unsigned t);
    while (depart.size() > 0 && depart[0] <= t) begin
      integrate(depart[0]);
      drained += 64'(sizes[0]);
      void'(depart.pop_front());
      void'(sizes.pop_front());
    end
    integrate(t);
  endfunction

  function int unsigned occupancy(longint unsigned t);
    advance(t);
    return depart.size();
  endfunction

  // Byte counter of the transmitter, the packet on the wire counted as far as it has gone
  function longint unsigned drained_at(longint unsigned t);
    longint unsigned start;
    advance(t);
    if (depart.size() == 0) return drained;
    start = depart[0] - service_ns(sizes[0]);
    if (t <= start) return drained;
    return drained + longint'($floor(real'(t - start) * rate / 1.0e9));
  endfunction

  // A packet arrives at t: the packets it finds, and when it will have left
  function int unsigned enqueue(longint unsigned t, int unsigned bytes,
                                output longint unsigned t_depart);
    int unsigned found;
    advance(t);
    found = depart.size();
    t_depart = (busy_until > t ? busy_until : t) + service_ns(bytes);
    busy_until = t_depart;
    depart.push_back(t_depart);
    sizes.push_back(bytes);
    packets++;
    if (found + 1 > peak) peak = found + 1;
    return found;
  endfunction

  function void start_meter(longint unsigned t);
    advance(t);
    metering = 1;
    t_meter = t;
    area = 0.0;
  endfunction

  function real mean_occupancy(longint unsigned t);
    advance(t);
    return t > t_meter ? area / real'(t - t_meter) : 0.0;
  endfunction

endclass
