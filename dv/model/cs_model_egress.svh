// E lane: port mark, busy-period capacity estimator and the stamp

function void cs_model::port_count(int unsigned port, logic [QUEUED_W-1:0] queued);
  if (ports[port].fill == 32'hFFFF_FFFF) return;
  ports[port].fill++;
  ports[port].balance += (queued == '0) ? -36'sd7 : 36'sd1;
endfunction

function void cs_model::port_reopen(int unsigned port, cs_egress_obs_t obs);
  ports[port].open = 1'b1;
  ports[port].busy = (obs.queued != '0);
  ports[port].fill = 32'(obs.queued);
  ports[port].balance = '0;
  ports[port].start = obs.t_ns;
  ports[port].bytes = obs.drained_bytes;
endfunction

// delta * 10^9 / length through the narrow reciprocal
function logic [39:0] cs_model::drain_rate(logic [DRAIN_W-1:0] delta, logic [39:0] length);
  cs_model_recip_t inverse;
  int unsigned lead;
  int shift;
  longint unsigned mantissa;
  longint unsigned scaled;
  logic [127:0] product;

  if (delta == '0) return '0;
  lead = cs_model_log2(64'(delta));
  mantissa = cs_model_mantissa(64'(delta), lead, 16);
  scaled = (mantissa * 64'd61035) >> 16;
  inverse = cs_model_recip16(64'(length[35:0]));
  product = 128'(scaled * 64'(inverse.mant));
  shift = int'(lead) - int'(inverse.exp) - 1;
  product = (shift >= 0) ? product << shift : product >> (-shift);
  return (product > 128'(40'hFF_FFFF_FFFF)) ? 40'hFF_FFFF_FFFF : product[39:0];
endfunction

// 4 * log2(est) rounded down, at least 1
function logic [CAP_W-1:0] cs_model::cap_encode(logic [39:0] est);
  int unsigned lead;
  longint unsigned mantissa;
  int unsigned step;
  int unsigned code;

  lead = cs_model_log2(64'(est));
  mantissa = cs_model_mantissa(64'(est), lead, 15);
  step = int'(mantissa >= 64'(CAP_MANT[1])) + int'(mantissa >= 64'(CAP_MANT[2]))
      + int'(mantissa >= 64'(CAP_MANT[3]));
  code = 4 * lead + step;
  return CAP_W'((code < 1) ? 1 : code);
endfunction

function bit cs_model::egress(cs_egress_obs_t obs, output cs_egress_rsp_t rsp);
  int unsigned port;
  logic [ECN_W-1:0] mark;
  logic [CAP_W-1:0] code;
  logic [T_W-1:0] length;
  logic [T_W-1:0] gap;
  logic [DRAIN_W-1:0] delta;
  logic [39:0] rate;
  bit both_busy;

  rsp = '0;
  port = 32'(obs.port);

  // Acceptance checks
  if (port >= cfg.num_port) begin
    raise(ERR_RANGE, SRC_EGRESS, port, obs.t_ns);
    if (obs.t_ns > last_t_egress) last_t_egress = obs.t_ns;
    return 0;
  end
  if (obs.t_ns < last_t_egress) begin
    raise(ERR_REGRESS, SRC_EGRESS, port, obs.t_ns);
    return 0;
  end
  last_t_egress = obs.t_ns;

  // Mark, and the response from the code of older observations
  mark = mark_en[port] ? ((obs.queued >> active.q_shift) > 255 ? 8'd255
                                                               : 8'(obs.queued >> active.q_shift))
                       : 8'd0;
  ports[port].mark = mark;
  ports[port].mark_t = obs.t_ns;
  code = ports[port].code;
  rsp.port = obs.port;
  rsp.mark = mark;
  rsp.ecn_out = (obs.pkt_ecn > mark) ? obs.pkt_ecn : mark;
  rsp.cap8 = stamp_en[port] ? code : '0;
  rsp.cap8_out = (stamp_en[port] && code != '0 && (obs.pkt_cap8 == '0 || code < obs.pkt_cap8))
      ? code : obs.pkt_cap8;

  // Window
  length = cs_elapsed(obs.t_ns, ports[port].start);
  if (length > 64'hFF_FFFF_FFFF) length = 64'hFF_FFFF_FFFF;
  gap = cs_elapsed(obs.t_ns, ports[port].fold);
  if (gap > 64'hFF_FFFF_FFFF) gap = 64'hFF_FFFF_FFFF;
  delta = obs.drained_bytes - ports[port].bytes;

  if (ports[port].open && gap < 64'(active.fold_spacing)) begin
    port_count(port, obs.queued);
    return 1;
  end
  ports[port].fold = obs.t_ns;
  if (!ports[port].open || length > 64'(active.est_stale)) begin
    port_reopen(port, obs);
    return 1;
  end
  port_count(port, obs.queued);
  if (64'(ports[port].fill) < 64'(obs.queued) + 64'(active.est_pkts)) return 1;
  if (ports[port].balance < 0 || length == '0) begin
    port_reopen(port, obs);
    return 1;
  end

  // Close: drain rate into the max filter with slow decay
  rate = drain_rate(delta, length[39:0]);
  both_busy = ports[port].busy && obs.queued != '0;
  if (!ports[port].est_valid || rate > ports[port].est) begin
    if (both_busy) begin
      ports[port].est = rate;
      ports[port].est_valid = 1'b1;
    end
  end else begin
    ports[port].est = ports[port].est - (ports[port].est >> 4) + (rate >> 4);
  end
  ports[port].code = ports[port].est_valid ? cap_encode(ports[port].est) : '0;
  port_reopen(port, obs);
  return 1;
endfunction

function void cs_model::port_mark(int unsigned port, output logic [ECN_W-1:0] mark,
                                  output logic [T_W-1:0] t_ns);
  mark = ports[port].mark;
  t_ns = ports[port].mark_t;
endfunction
