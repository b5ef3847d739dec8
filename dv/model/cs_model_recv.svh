// R lane: boxcar estimator, window resize and fb_out

// 32 * A / E through the wide reciprocal, with the exact zero test
function logic [ECE_W-1:0] cs_model::rx_mean(logic [INTEG_W-1:0] integ, logic [40:0] elapsed);
  cs_model_recip_t inverse;
  int unsigned e;
  logic [127:0] scaled;
  logic [127:0] quotient;
  bit flagged;

  if (128'(integ) * 64 < 128'(elapsed)) return '0;
  e = cs_model_log2(64'(elapsed));
  scaled = (e <= 23) ? 128'(integ) << (23 - e) : 128'(integ) >> (e - 23);
  flagged = scaled >= (128'd1 << 32);
  inverse = cs_model_recip24(64'(elapsed));
  quotient = (scaled[31:0] * 128'(inverse.mant) + (128'd1 << 41)) >> 42;
  if (flagged || quotient > 128'(ECE_MAX)) return ECE_W'(ECE_MAX);
  return (quotient == 0) ? ECE_W'(1) : ECE_W'(quotient);
endfunction

// W moved a quarter of the way toward b_target * E / B, then clamped
function logic [WIN_W-1:0] cs_model::rx_resize(logic [WIN_W-1:0] win, logic [40:0] elapsed,
                                               logic [RX_BYTES_W-1:0] bytes);
  logic [127:0] product;
  logic [127:0] normal;
  logic [127:0] target;
  logic signed [63:0] next;
  logic signed [63:0] step;
  cs_model_recip_t inverse;
  int unsigned e_product;
  int shift;

  product = 128'(active.b_target) * 128'(elapsed);
  if (product == 0) begin
    normal = '0;
    e_product = 0;
  end else begin
    e_product = cs_model_log2(64'(product));
    normal = (e_product <= 15) ? product << (15 - e_product) : product >> (e_product - 15);
  end
  if (bytes == '0) begin
    target = (128'd1 << 35) - 1;
  end else begin
    inverse = cs_model_recip16(64'(bytes));
    target = normal * 128'(inverse.mant);
    shift = int'(e_product) - int'(inverse.exp) - 31;
    target = (shift >= 0) ? target << shift : target >> (-shift);
    if (target > (128'd1 << 35) - 1) target = (128'd1 << 35) - 1;
  end
  step = $signed(64'(target)) - $signed(64'(win));
  next = $signed(64'(win)) + (step >>> 2);
  if (next < 64'(active.w_min)) next = 64'(active.w_min);
  if (next > 64'(active.w_max)) next = 64'(active.w_max);
  return WIN_W'(next);
endfunction

function logic [WIN_W-1:0] cs_model::clamp_win(logic [WIN_W-1:0] win);
  if (win < active.w_min) return active.w_min;
  if (win > active.w_max) return active.w_max;
  return win;
endfunction

// Row as the R lane reads it: pending uncorrectable errors repaired, W clamped
function cs_rrow_t cs_model::rx_read(int unsigned ctx, logic [T_W-1:0] t_ns, output bit fresh);
  cs_rrow_t row;
  bit open_bit;

  row = rrows[ctx];
  fresh = 0;
  if (recv_sbe[ctx] != '0) begin
    sbe_count[RAM_RECV]++;
    recv_sbe[ctx] = '0;
  end
  if (recv_bad[ctx] != '0) begin
    if (!recv_bad[ctx][0]) open_bit = row.state.open;
    else if (!recv_bad[ctx][2]) open_bit = row.open_copy;
    else open_bit = 1'b0;
    row = '0;
    row.win = active.w_init;
    row.state.open = open_bit;
    row.open_copy = open_bit;
    recv_bad[ctx] = '0;
    fresh = 1;
    dbe_count[RAM_RECV]++;
    raise(ERR_DBE, SRC_RLANE, ctx, t_ns);
  end
  row.win = clamp_win(row.win);
  return row;
endfunction

function bit cs_model::rx_pkt(cs_rx_pkt_t pkt, output cs_fb_out_t fb);
  cs_rrow_t row;
  bit fresh;
  logic [T_W-1:0] dt;
  logic [T_W-1:0] dwell;
  logic [T_W-1:0] elapsed;
  logic [40:0] e41;
  logic [RX_BYTES_W:0] byte_sum;
  bit quiet;
  int unsigned ctx;

  fb = '0;
  ctx = 32'(pkt.ctx);

  // Acceptance checks
  if (ctx >= cfg.num_ctx) begin
    raise(ERR_RANGE, SRC_RX, ctx, pkt.t_ns);
    if (pkt.t_ns > last_t_rx) last_t_rx = pkt.t_ns;
    return 0;
  end
  if (pkt.t_ns < last_t_rx) begin
    raise(ERR_REGRESS, SRC_RX, ctx, pkt.t_ns);
    return 0;
  end
  last_t_rx = pkt.t_ns;

  row = rx_read(ctx, pkt.t_ns, fresh);
  if (!row.state.open) begin
    if (!fresh) raise(ERR_CLOSED, SRC_RX, ctx, pkt.t_ns);
    rrows[ctx] = row;
    return 0;
  end

  // Arrival
  if (!row.state.seeded) begin
    row.state.seeded = 1'b1;
    row.t_start = pkt.t_ns;
    row.t_last = pkt.t_ns;
  end
  dt = cs_elapsed(pkt.t_ns, row.t_last);
  row.t_last = pkt.t_ns;
  quiet = row.state.rx_ece == '0 && row.integ == '0;

  // Idle, onset, gap or normal
  if (quiet && pkt.ecn == '0) begin
    rrows[ctx] = row;
    return 0;
  end
  if (quiet || dt > (64'(row.win) << active.gap_shift)) begin
    row.t_start = pkt.t_ns;
    row.integ = '0;
    row.bytes = RX_BYTES_W'(pkt.bytes);
    row.state.wmin = pkt.cap8;
    row.state.rx_ece = ECE_W'(32 * int'(pkt.ecn));
    rrows[ctx] = row;
    fb.ctx = pkt.ctx;
    fb.ece = row.state.rx_ece;
    fb.cap8 = pkt.cap8;
    return 1;
  end

  dwell = (dt < 64'(row.win)) ? dt : 64'(row.win);
  row.integ = row.integ + 64'(pkt.ecn) * dwell;
  byte_sum = (RX_BYTES_W + 1)'(row.bytes) + (RX_BYTES_W + 1)'(pkt.bytes);
  row.bytes = byte_sum[RX_BYTES_W] ? '1 : byte_sum[RX_BYTES_W-1:0];
  if (pkt.cap8 != '0 && (row.state.wmin == '0 || pkt.cap8 < row.state.wmin))
    row.state.wmin = pkt.cap8;
  elapsed = cs_elapsed(pkt.t_ns, row.t_start);
  e41 = (elapsed > 64'h1FF_FFFF_FFFF) ? 41'h1FF_FFFF_FFFF : elapsed[40:0];

  if (64'(e41) >= 64'(row.win)
      || (64'(byte_sum) >= 64'(2 * active.b_target) && 64'(e41) >= 64'(active.w_min))) begin
    last_ece_exact = 32.0 * real'(row.integ) / real'(e41);
    fb.ctx = pkt.ctx;
    fb.ece = rx_mean(row.integ, e41);
    fb.cap8 = row.state.wmin;
    row.state.rx_ece = fb.ece;
    row.win = rx_resize(row.win, e41, row.bytes);
    row.integ = '0;
    row.bytes = '0;
    row.state.wmin = '0;
    row.t_start = pkt.t_ns;
    rrows[ctx] = row;
    return 1;
  end
  rrows[ctx] = row;
  return 0;
endfunction

// R-lane halves of the context commands

function void cs_model::rx_open(int unsigned ctx);
  cs_rrow_t row;
  bit fresh;
  row = rx_read(ctx, '0, fresh);
  row.state.open = 1'b1;
  row.open_copy = 1'b1;
  row.state.seeded = 1'b0;
  row.state.rx_ece = '0;
  row.state.wmin = '0;
  row.integ = '0;
  row.bytes = '0;
  row.win = clamp_win(active.w_init);
  row.t_start = '0;
  row.t_last = '0;
  rrows[ctx] = row;
endfunction

function void cs_model::rx_close(int unsigned ctx);
  cs_rrow_t row;
  bit fresh;
  row = rx_read(ctx, '0, fresh);
  row.state.open = 1'b0;
  row.open_copy = 1'b0;
  rrows[ctx] = row;
endfunction

function cs_r_done_t cs_model::rx_read_cmd(int unsigned ctx);
  cs_rrow_t row;
  cs_r_done_t done;
  bit fresh;
  row = rx_read(ctx, '0, fresh);
  rrows[ctx] = row;
  done.rx_ece = row.state.rx_ece;
  done.status = row.state.open ? CST_OK : CST_NOT_OPEN;
  return done;
endfunction
