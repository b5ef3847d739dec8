// S lane: acceptance, rows as read, rate law, virtual clock, finish tags and deadline

// Service earned over dt at r_in, in 56.8 bytes
function logic [VT_W-1:0] cs_model::v_increment(logic [RATE_W-1:0] r_in, logic [T_W-1:0] dt_send);
  logic [127:0] r_ns;
  logic [T_W-1:0] dt;
  r_ns = (128'(r_in) * 128'(INV_NS)) >> 24;
  dt = (dt_send > 64'hFF_FFFF_FFFF) ? 64'hFF_FFFF_FFFF : dt_send;
  return VT_W'((r_ns * 128'(dt)) >> 44);
endfunction

// One burst of idle credit: idle_cap of service, at least one packet
function logic [VT_W-1:0] cs_model::v_burst(logic [RATE_W-1:0] r_in, logic [BYTES_W-1:0] bytes);
  logic [127:0] r_ns;
  logic [127:0] service;
  r_ns = (128'(r_in) * 128'(INV_NS)) >> 24;
  service = (r_ns * 128'(active.idle_cap)) >> 44;
  return (service > (128'(bytes) << 8)) ? VT_W'(service) : VT_W'(64'(bytes) << 8);
endfunction

// lead / r' in ns through the narrow reciprocal; bit 64 set when it does not fit
function logic [64:0] cs_model::wait_ns(logic [VT_W-1:0] lead, logic [RATE_W-1:0] rate);
  cs_model_recip_t inverse;
  int unsigned e_lead;
  longint unsigned lead_norm;
  longint unsigned p;
  longint unsigned g;
  int unsigned f;
  int k;
  logic [255:0] w;

  if (lead == '0) return '0;
  if (rate == '0) return {1'b1, 64'd0};
  inverse = cs_model_recip16(64'(rate));
  e_lead = cs_model_log2(lead);
  lead_norm = cs_model_mantissa(lead, e_lead, 16);
  p = 64'(inverse.mant) * 64'd61035;
  f = int'(p[31]);
  g = p >> (14 + f);
  w = 256'(lead_norm * g);
  k = int'(e_lead) + int'(f) - int'(inverse.exp) + 5;
  if (k >= 0) begin
    if (k > 64) return {1'b1, 64'd0};
    w = w << k;
  end else begin
    if (-k > 100) return '0;
    w = ((w << 1) >> (-k)) + 1;
    w = w >> 1;
  end
  if (w[255:64] != '0) return {1'b1, 64'd0};
  return {1'b0, w[63:0]};
endfunction

// Seconds in 12.32 from ns, clipped at 2^40 - 1
function logic [43:0] cs_model::secs(logic [T_W-1:0] ns);
  logic [127:0] wide;
  wide = 128'((ns > 64'hFF_FFFF_FFFF) ? 64'hFF_FFFF_FFFF : ns);
  return 44'((wide * 128'(INV_NS)) >> 28);
endfunction

function logic [T_W-1:0] cs_model::age_of(logic [T_W-1:0] t_now, logic [T_W-1:0] t_then);
  logic [T_W-1:0] age;
  age = cs_elapsed(t_now, t_then);
  return (age > 64'hFF_FFFF_FFFF) ? 64'hFF_FFFF_FFFF : age;
endfunction

// One control step on a row whose signals are already recorded
function void cs_model::control_step(inout cs_srow_t row, input logic [T_W-1:0] t,
                                     input logic [T_W-1:0] t_ctrl_before,
                                     input logic [RATE_W-1:0] r_in);
  logic [T_W-1:0] dt;
  logic [T_W-1:0] dtc;
  logic [43:0] secs_dt;
  logic [43:0] secs_dtc;
  logic [127:0] p;
  logic [127:0] level[3];
  logic [127:0] mark;
  logic [127:0] cp;
  logic [127:0] rise;
  logic [127:0] cut;
  logic [127:0] mult;
  logic [127:0] r_int;
  logic [127:0] slope;
  logic [127:0] add;
  logic [127:0] low;
  logic [127:0] high;
  logic signed [127:0] r1;
  logic signed [127:0] r2;
  logic [127:0] r_next;
  logic [127:0] limit;
  bit slow_start;
  bit fb_stale;
  bit loc_stale;
  bit cap_stale;
  bit defaults;
  bit restart;
  int unsigned pick;

  // Elapsed time and growth
  dt = cs_elapsed(t, t_ctrl_before);
  dtc = (dt < 64'(active.idle_cap)) ? dt : 64'(active.idle_cap);
  secs_dt = secs(dt);
  secs_dtc = secs(dtc);
  slow_start = !row.sig.ss_done;
  p = (128'(dtc) * 128'(slow_start ? derived.inv_ss : derived.inv_probe)) >> 26;
  if (p > 128'hFFFF_FFFF) p = 128'hFFFF_FFFF;

  // Staleness as rate thresholds
  r_int = 128'(r_in) >> 16;
  limit = 128'(derived.k_stale);
  fb_stale = 128'(age_of(t, row.t_fb)) > 128'(active.fb_floor)
      && r_int * 128'(age_of(t, row.t_fb)) > limit;
  loc_stale = 128'(age_of(t, row.t_loc)) > 128'(active.fb_floor)
      && r_int * 128'(age_of(t, row.t_loc)) > limit;
  cap_stale = 128'(age_of(t, row.t_cap)) > 16 * 128'(active.fb_floor)
      && r_int * 128'(age_of(t, row.t_cap)) > 16 * limit;

  // Congestion level: fed-back ece, else the local mark, else none
  level[0] = 128'(row.sig.tx_ece);
  level[1] = 32 * 128'(row.sig.tx_loc);
  level[2] = '0;
  if (row.sig.tx_ece != '0 && !fb_stale) pick = 0;
  else if (row.sig.tx_loc != '0 && !loc_stale) pick = 1;
  else pick = 2;

  mark = (level[pick] < (128'd1 << active.m_shift)) ? level[pick] : (128'd1 << active.m_shift);
  cp = (mark * 128'(secs_dt)) >> (8 + active.m_shift);
  if (cp > (128'd1 << 23)) cp = 128'd1 << 23;
  rise = (level[pick] > 128'(row.sig.m_prev)) ? level[pick] - 128'(row.sig.m_prev) : '0;
  if (rise > (128'd1 << active.m_shift)) rise = 128'd1 << active.m_shift;
  cut = (rise << (22 - active.m_shift)) + cp;
  if (cut > (128'd1 << 23)) cut = 128'd1 << 23;
  if (slow_start) cut = '0;
  mult = (128'd1 << 24) + p - cut;
  row.sig.m_prev = ECE_W'(level[pick]);

  // Slope and floor from the capacity code, or the defaults
  defaults = cap_stale || row.sig.tx_cap == '0;
  slope = defaults ? 128'(active.a_def) << 16 : 128'(row.r_min);
  add = slow_start ? '0 : (slope * 128'(secs_dtc)) >> 32;
  low = defaults ? 128'(active.r_min_def) << 16 : 128'(row.r_min);
  high = 128'(active.r_max) << 16;
  r1 = $signed(((128'(r_in) * mult) >> 24) + add);

  // Washout once per damping bucket
  restart = 1;
  r2 = r1;
  if (!slow_start && dt <= 64'(active.idle_cap)) begin
    if (cs_elapsed(t, row.t_bkt) >= 64'(active.bucket))
      r2 = r1 + (($signed(128'(row.r_bkt)) - r1) >>> 2);
    else restart = 0;
  end

  // Clamp
  r_next = 128'(r2);
  if (r2 < $signed(low)) r_next = low;
  if (r_next > high) r_next = high;
  row.r = RATE_W'(r_next);
  if (restart) begin
    row.r_bkt = row.r;
    row.t_bkt = t;
  end
  row.t_ctrl = t;
endfunction

// Stage 4 of a send or fb_in on an open row: seed, record, decide and run the step
function void cs_model::rate_timed(inout cs_srow_t row, input logic [T_W-1:0] t,
                                   input bit is_send, input logic [ECN_W-1:0] mark,
                                   input logic [ECE_IN_W-1:0] ece, input logic [CAP_W-1:0] cap8,
                                   output logic [RATE_W-1:0] r_in,
                                   output logic [T_W-1:0] dt_send, output bit advance);
  logic [T_W-1:0] t_ctrl_before;
  logic [T_W-1:0] t_send_before;
  logic [127:0] target;
  bit seeded_before;

  seeded_before = row.cfg.seeded;
  if (!seeded_before) begin
    row.cfg.seeded = 1'b1;
    row.cfg_copy = row.cfg;
    row.t_send = t;
    row.t_ctrl = t;
    row.t_fb = t;
    row.t_loc = t;
    row.t_cap = t;
    row.t_bkt = t;
  end
  t_ctrl_before = row.t_ctrl;
  t_send_before = row.t_send;

  // Record
  advance = 0;
  dt_send = '0;
  if (is_send) begin
    if (mark != '0) begin
      row.sig.tx_loc = mark;
      row.t_loc = t;
      row.sig.ss_done = 1'b1;
    end
    if (row.cfg.mode == MODE_MBECN || row.cfg.mode == MODE_FIXED) begin
      advance = 1;
      dt_send = seeded_before ? cs_elapsed(t, t_send_before) : '0;
      row.t_send = t;
    end
  end else begin
    row.sig.tx_ece = ECE_W'(ece);
    row.t_fb = t;
    if (ece != '0) row.sig.ss_done = 1'b1;
    if (cap8 != '0) begin
      target = 128'(cap_decode(cap8)) >> 5;
      if (target < 128'(active.r_min_def)) target = 128'(active.r_min_def);
      if (target > 128'(active.r_min_ceil)) target = 128'(active.r_min_ceil);
      row.r_min = RATE_W'((128'(row.r_min) + (target << 16)) >> 1);
      row.sig.tx_cap = cap8;
      row.t_cap = t;
    end
  end

  // Step decision
  r_in = row.r;
  if (row.cfg.mode == MODE_MBECN && seeded_before
      && cs_elapsed(t, t_ctrl_before) >= 64'(active.ctrl_interval))
    control_step(row, t, t_ctrl_before, r_in);
endfunction

function void cs_model::raise_slane(cs_s_mem_t mem, cs_cause_e other, cs_source_e source,
                                    int unsigned ctx, int unsigned flow, logic [T_W-1:0] t_ns);
  if (mem.send_poison || mem.cfg_lost) raise(ERR_DBE, SRC_SLANE, ctx, t_ns);
  else if (mem.flow_dbe) raise(ERR_DBE, SRC_SLANE, flow, t_ns);
  else if (other != ERR_NONE) raise(other, source, (other == ERR_UNBOUND) ? flow : ctx, t_ns);
endfunction

// F is ahead of V when F - V on the extended values lies in [0, 2^63)
function bit cs_model::ahead(logic [VT_EXT_W-1:0] finish, logic [VT_EXT_W-1:0] vt);
  return finish >= vt && finish - vt < (VT_EXT_W'(1) << 63);
endfunction

function cs_send_rsp_t cs_model::send(cs_send_req_t req, cs_mark_vec_t port_mark,
                                      logic [NUM_PORT_MAX-1:0][T_W-1:0] port_mark_t);
  cs_send_rsp_t rsp;
  cs_srow_t row;
  cs_frow_t flow_row;
  cs_s_mem_t mem;
  cs_cause_e cause;
  logic [ECN_W-1:0] marks[NUM_PORT_MAX];
  logic [RATE_W-1:0] r_in;
  logic [T_W-1:0] dt_send;
  logic [VT_EXT_W-1:0] vt;
  logic [VT_EXT_W-1:0] finish;
  logic [VT_W-1:0] inc;
  logic [VT_W-1:0] lead;
  logic [VT_EXT_W-1:0] start;
  logic [64:0] wait_value;
  logic [64:0] deadline;
  bit advance;
  bit finish_valid;
  bit take_binding;
  int unsigned ctx;
  int unsigned flow;

  ctx = 32'(req.ctx);
  flow = 32'(req.flow);
  rsp = '0;
  rsp.status = ST_OK;
  rsp.ctx = req.ctx;
  rsp.flow = req.flow;
  rsp.deadline_ns = req.t_ns;

  // Acceptance checks; a failed send is answered in order as a skip
  if (ctx >= cfg.num_ctx) begin
    rsp.status = ST_RANGE;
    raise(ERR_RANGE, SRC_SEND, ctx, req.t_ns);
  end else if (flow >= cfg.num_flow) begin
    rsp.status = ST_RANGE;
    raise(ERR_RANGE, SRC_SEND, flow, req.t_ns);
  end else if (req.t_ns < last_t_send) begin
    rsp.status = ST_REGRESS;
    raise(ERR_REGRESS, SRC_SEND, ctx, req.t_ns);
  end
  if (req.t_ns > last_t_send) last_t_send = req.t_ns;
  if (req.t_ns > newest_t_slane) newest_t_slane = req.t_ns;
  if (rsp.status != ST_OK) return rsp;

  // First-hop marks older than fb_floor read as zero
  foreach (marks[p])
    marks[p] = (p < cfg.num_port
                && 65'(req.t_ns) <= 65'(port_mark_t[p]) + 65'(active.fb_floor)) ? port_mark[p]
                                                                                  : '0;

  row = s_hold(ctx, mem);
  flow_row = f_read(flow, mem);
  cause = ERR_NONE;

  if (!row.cfg.open) begin
    rsp.status = ST_CLOSED;
    cause = ERR_CLOSED;
    srows[ctx] = row;
    frows[flow] = flow_row;
    raise_slane(mem, cause, SRC_SEND, ctx, flow, req.t_ns);
    return rsp;
  end

  // Rate unit
  rsp.first_hop_mark = marks[row.cfg.port];
  rate_timed(row, req.t_ns, 1, rsp.first_hop_mark, '0, '0, r_in, dt_send, advance);

  // Binding
  finish_valid = flow_row.binding.bound && flow_row.binding.ctx == req.ctx
      && flow_row.binding.epoch == row.cfg.epoch && !flow_row.binding.lost;
  take_binding = !flow_row.binding.bound && flow_row.binding.lost;
  if (!(flow_row.binding.bound && flow_row.binding.ctx == req.ctx) && !take_binding) begin
    rsp.status = ST_UNBOUND;
    cause = ERR_UNBOUND;
  end

  // Virtual clock, with the idle credit past idle_cap
  finish = {flow_row.binding.finish_high, flow_row.finish};
  vt = {row.sig.vt_high, row.vt};
  if (advance) begin
    inc = v_increment(r_in, dt_send);
    if (dt_send <= 64'(active.idle_cap)) begin
      vt = vt + VT_EXT_W'(inc);
    end else begin
      lead = (finish_valid && ahead(finish, vt)) ? VT_W'(finish - vt) : '0;
      lead = lead + v_burst(r_in, req.bytes);
      vt = vt + VT_EXT_W'((lead < inc) ? lead : inc);
    end
    {row.sig.vt_high, row.vt} = vt;
  end
  srows[ctx] = row;

  // Finish tag, wait and the per-flow clamp
  if (rsp.status == ST_OK && advance) begin
    start = (finish_valid && ahead(finish, vt)) ? finish : vt;
    lead = VT_W'(start - vt);
    {flow_row.binding.finish_high, flow_row.finish} = start + (VT_EXT_W'(req.bytes) << 8);
    flow_row.binding.bound = 1'b1;
    flow_row.binding.lost = 1'b0;
    flow_row.binding.ctx = req.ctx;
    flow_row.binding.epoch = row.cfg.epoch;
    wait_value = wait_ns(lead, row.r);
    last_wait_exact_ns = real'(lead) / 256.0 / (real'(row.r) / 65536.0) * 1.0e9;
    deadline = 65'(req.t_ns) + wait_value;
    if (wait_value[64] || deadline[64]) deadline = 65'(64'hFFFF_FFFF_FFFF_FFFF);
    if (deadline[63:0] < flow_row.last_deadline) deadline = 65'(flow_row.last_deadline);
    flow_row.last_deadline = deadline[63:0];
    rsp.deadline_ns = deadline[63:0];
  end
  frows[flow] = flow_row;
  raise_slane(mem, cause, SRC_SEND, ctx, flow, req.t_ns);
  return rsp;
endfunction

function void cs_model::fb_in(cs_fb_in_t fb);
  cs_srow_t row;
  cs_s_mem_t mem;
  logic [RATE_W-1:0] r_in;
  logic [T_W-1:0] dt_send;
  bit advance;
  int unsigned ctx;

  ctx = 32'(fb.ctx);

  // Acceptance checks; a failed fb_in is discarded
  if (ctx >= cfg.num_ctx) begin
    raise(ERR_RANGE, SRC_FB, ctx, fb.t_ns);
    if (fb.t_ns > last_t_fb) last_t_fb = fb.t_ns;
    return;
  end
  if (fb.ece > ECE_IN_W'(ECE_MAX)) begin
    raise(ERR_ECE_RANGE, SRC_FB, ctx, fb.t_ns);
    if (fb.t_ns > last_t_fb) last_t_fb = fb.t_ns;
    return;
  end
  if (fb.t_ns < last_t_fb) begin
    raise(ERR_REGRESS, SRC_FB, ctx, fb.t_ns);
    return;
  end
  last_t_fb = fb.t_ns;
  if (fb.t_ns > newest_t_slane) newest_t_slane = fb.t_ns;

  row = s_hold(ctx, mem);
  if (!row.cfg.open) begin
    srows[ctx] = row;
    raise_slane(mem, ERR_CLOSED, SRC_FB, ctx, 0, fb.t_ns);
    return;
  end
  rate_timed(row, fb.t_ns, 0, '0, fb.ece, fb.cap8, r_in, dt_send, advance);
  srows[ctx] = row;
  raise_slane(mem, ERR_NONE, SRC_FB, ctx, 0, fb.t_ns);
endfunction

// Scrub slots, for a testbench that follows them. A scrub rewrites the rows as it
// read them, so only a pending RAM error has a visible effect.
function void cs_model::scrub_send(int unsigned ctx, int unsigned flow);
  cs_s_mem_t mem;
  srows[ctx] = s_hold(ctx, mem, 1);
  frows[flow] = f_read(flow, mem);
  raise_slane(mem, ERR_NONE, SRC_SLANE, ctx, flow, '0);
endfunction

function void cs_model::scrub_recv(int unsigned ctx);
  bit fresh;
  rrows[ctx] = rx_read(ctx, '0, fresh);
endfunction
