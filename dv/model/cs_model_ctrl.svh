// Construction, reset, commands, parameter sets and the error record

function cs_model::new(cs_cfg_t cfg);
  this.cfg = cfg;
  srows = new[cfg.num_ctx];
  frows = new[cfg.num_flow];
  rrows = new[cfg.num_ctx];
  send_bad = new[cfg.num_ctx];
  flow_bad = new[cfg.num_flow];
  recv_bad = new[cfg.num_ctx];
  send_sbe = new[cfg.num_ctx];
  flow_sbe = new[cfg.num_flow];
  recv_sbe = new[cfg.num_ctx];
  reset();
endfunction

function void cs_model::reset();
  foreach (srows[i]) srows[i] = '0;
  foreach (frows[i]) frows[i] = '0;
  foreach (rrows[i]) rrows[i] = '0;
  foreach (send_bad[i]) send_bad[i] = '0;
  foreach (flow_bad[i]) flow_bad[i] = '0;
  foreach (recv_bad[i]) recv_bad[i] = '0;
  foreach (send_sbe[i]) send_sbe[i] = '0;
  foreach (flow_sbe[i]) flow_sbe[i] = '0;
  foreach (recv_sbe[i]) recv_sbe[i] = '0;
  sbe_count = '{default: 0};
  dbe_count = '{default: 0};
  active = CS_PARAM_DEFAULT;
  derived = derive(active);
  mark_en = '1;
  stamp_en = '1;
  last_t_send = '0;
  last_t_fb = '0;
  last_t_rx = '0;
  last_t_egress = '0;
  newest_t_slane = '0;
  stamp_now = '0;
  visit_flow = 0;
  foreach (ports[p]) ports[p] = '0;
  foreach (err_count[s, c]) err_count[s][c] = 0;
  err_q.delete();
  last_wait_exact_ns = 0.0;
  last_ece_exact = 0.0;
endfunction

function void cs_model::set_enables(logic [NUM_PORT_MAX-1:0] mark_en,
                                    logic [NUM_PORT_MAX-1:0] stamp_en);
  this.mark_en = mark_en;
  this.stamp_en = stamp_en;
endfunction

// Commands, each returning the status the block reports once every lane is done

function cs_cmd_status_e cs_model::ctx_open(int unsigned ctx, cs_mode_e mode, int unsigned port,
                                            logic [RATE_INT_W-1:0] rate);
  cs_srow_t row;
  cs_s_mem_t mem;
  logic [RATE_INT_W-1:0] initial_rate;
  cs_epoch_t epoch;

  if (ctx >= cfg.num_ctx || port >= cfg.num_port) return CST_BAD_INDEX;
  if (mode == 2'd3) return CST_BAD_MODE;

  if (mode == MODE_NOP) initial_rate = active.r_seed;
  else initial_rate = (mode == MODE_MBECN && rate == '0) ? active.r_seed : rate;
  if (mode != MODE_NOP) begin
    if (initial_rate < active.r_min_def) initial_rate = active.r_min_def;
    if (initial_rate > active.r_max) initial_rate = active.r_max;
  end

  row = s_read(ctx, mem);
  stamp_now = cs_stamp_next(stamp_now, cfg.stamp_w);
  epoch = '{stamp: stamp_now, poisons: '0};
  visit(ctx, epoch, mem);
  row = '0;
  row.cfg.open = 1'b1;
  row.cfg.mode = mode;
  row.cfg.port = PORT_W'(port);
  row.cfg.epoch = epoch;
  row.cfg_copy = row.cfg;
  row.r = RATE_W'(initial_rate) << RATE_FRAC_W;
  row.r_bkt = row.r;
  row.r_min = RATE_W'(active.r_min_def) << RATE_FRAC_W;
  srows[ctx] = row;

  rx_open(ctx);
  return CST_OK;
endfunction

function cs_cmd_status_e cs_model::ctx_close(int unsigned ctx);
  cs_srow_t row;
  cs_s_mem_t mem;

  if (ctx >= cfg.num_ctx) return CST_BAD_INDEX;
  row = s_hold(ctx, mem);
  raise_slane(mem, ERR_NONE, SRC_SLANE, ctx, 0, '0);
  row.cfg.open = 1'b0;
  row.cfg_copy = row.cfg;
  srows[ctx] = row;
  rx_close(ctx);
  return CST_OK;
endfunction

function cs_cmd_status_e cs_model::flow_join(int unsigned ctx, int unsigned flow);
  cs_srow_t row;
  cs_frow_t flow_row;
  cs_s_mem_t mem;
  cs_cmd_status_e status;

  if (ctx >= cfg.num_ctx || flow >= cfg.num_flow) return CST_BAD_INDEX;
  row = s_hold(ctx, mem);
  flow_row = f_read(flow, mem);
  raise_slane(mem, ERR_NONE, SRC_SLANE, ctx, flow, '0);
  status = CST_NOT_OPEN;
  if (row.cfg.open) begin
    flow_row.binding = '0;
    flow_row.binding.bound = 1'b1;
    flow_row.binding.ctx = CTX_W'(ctx);
    flow_row.binding.epoch = row.cfg.epoch;
    flow_row.binding.finish_high = row.sig.vt_high;
    flow_row.finish = row.vt;
    status = CST_OK;
  end
  srows[ctx] = row;
  frows[flow] = flow_row;
  return status;
endfunction

function cs_cmd_status_e cs_model::ctx_read(int unsigned ctx, output cs_s_done_t s,
                                            output cs_r_done_t r);
  cs_srow_t row;
  cs_s_mem_t mem;
  logic [T_W-1:0] t;

  s = '0;
  r = '0;
  if (ctx >= cfg.num_ctx) begin
    s.status = CST_BAD_INDEX;
    r.status = CST_BAD_INDEX;
    return CST_BAD_INDEX;
  end

  t = newest_t_slane;
  row = s_hold(ctx, mem);
  raise_slane(mem, ERR_NONE, SRC_SLANE, ctx, 0, t);
  srows[ctx] = row;
  s.status = CST_OK;
  s.r = row.r;
  s.tx_ece = row.sig.tx_ece;
  if (!row.cfg.open) s.regime = REGIME_CLOSED;
  else if (row.cfg.mode != MODE_MBECN) s.regime = REGIME_UNPACED;
  else s.regime = row.sig.ss_done ? REGIME_AVOIDANCE : REGIME_SLOW_START;
  s.age_fb = cs_elapsed(t, row.t_fb);
  s.age_loc = cs_elapsed(t, row.t_loc);
  s.age_cap = cs_elapsed(t, row.t_cap);
  s.age_ctrl = cs_elapsed(t, row.t_ctrl);

  r = rx_read_cmd(ctx);
  return (s.status != CST_OK) ? s.status : r.status;
endfunction

// Error record and counters

function void cs_model::raise(cs_cause_e cause, cs_source_e source, int unsigned index,
                              logic [T_W-1:0] t_ns);
  cs_err_t err;
  err.cause = cause;
  err.source = source;
  err.index = FLOW_W'(index);
  err.t_ns = t_ns;
  err_q.push_back(err);
  if (err_count[source][cause] != 32'hFFFF_FFFF) err_count[source][cause]++;
endfunction

// Parameter set

function cs_derived_t cs_model::derive(cs_param_t p);
  cs_derived_t d;
  logic [63:0] inv_ss;
  logic [63:0] inv_probe;

  // Only t = 2^18 gives 2^32, which is clamped to fit the field
  inv_ss = (64'd1 << 50) / 64'(p.t_ss);
  inv_probe = (64'd1 << 50) / 64'(p.t_probe);
  d.inv_ss = (inv_ss > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : inv_ss[31:0];
  d.inv_probe = (inv_probe > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : inv_probe[31:0];
  d.k_stale = 56'(64'd4 * 64'(p.b_target) * 64'd1_000_000_000);
  return d;
endfunction

function logic [15:0] cs_model::check_param(cs_param_t p);
  logic [15:0] bad = '0;
  logic [127:0] gap_horizon;
  logic [127:0] one_packet;
  logic [127:0] target_window;
  logic [127:0] ceiling_window;

  // Coupling relations of the algorithm
  gap_horizon = (128'(p.w_init) << p.gap_shift) * 128'(p.r_min_def);
  one_packet = 128'(p.mtu) * 128'd1_000_000_000;
  bad[0] = !(gap_horizon > one_packet);
  target_window = 128'(p.b_target) * 128'd1_000_000_000;
  ceiling_window = 128'(p.w_max) * 128'(p.r_min_def);
  bad[1] = !(target_window <= ceiling_window);
  bad[2] = !(p.ctrl_interval < p.bucket && p.bucket < p.idle_cap);
  bad[3] = !(p.r_min_def <= p.r_seed);
  bad[4] = !(p.r_min_ceil < p.r_max);
  // Both clamp ranges of the floor must be non-empty
  bad[5] = !(p.r_min_def <= p.r_min_ceil);
  bad[6] = !(p.r_min_def <= p.r_max);

  // Format limits
  bad[8] = !(p.q_shift <= 4'd8);
  bad[9] = !(p.ctrl_interval >= 32'd1_000_000);
  bad[10] = !(p.w_min <= p.w_init && p.w_init <= p.w_max && 64'(p.w_max) <= 64'd1 << 32
              && p.w_min >= 1);
  bad[11] = !(p.r_min_def >= 1 && 64'(p.r_max) <= 64'd1 << 37);
  bad[12] = !(p.m_shift >= 4'd5 && p.m_shift <= 4'd13);
  bad[13] = !(64'(p.t_ss) >= 64'd1 << 18 && 64'(p.t_probe) >= 64'd1 << 18);
  bad[14] = !(p.est_pkts >= 1 && p.fold_spacing >= 1 && p.b_target >= 1);
  return bad;
endfunction

function cs_cmd_status_e cs_model::param_load(cs_param_t staged, output logic [15:0] violations);
  violations = check_param(staged);
  if (violations != '0) return CST_PARAM;
  active = staged;
  derived = derive(staged);
  return CST_OK;
endfunction

// Quarter-log2 capacity code, an integer in B/s, 0 = unknown
function logic [63:0] cs_model::cap_decode(logic [CAP_W-1:0] code);
  logic [127:0] wide;
  if (code == '0) return '0;
  wide = (128'(CAP_MANT[code[1:0]]) << code[7:2]) >> 14;
  return wide[63:0];
endfunction
