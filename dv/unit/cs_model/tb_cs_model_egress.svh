// E lane: marks, the worked window, rejection, decay and the code

function automatic cs_egress_obs_t observation(int unsigned port, int unsigned queued,
                                               longint unsigned drained, longint unsigned t_ns,
                                               int unsigned pkt_ecn = 0,
                                               int unsigned pkt_cap8 = 0);
  cs_egress_obs_t obs;
  obs.port = PORT_W'(port);
  obs.queued = QUEUED_W'(queued);
  obs.drained_bytes = DRAIN_W'(drained);
  obs.pkt_ecn = ECN_W'(pkt_ecn);
  obs.pkt_cap8 = CAP_W'(pkt_cap8);
  obs.t_ns = t_ns;
  return obs;
endfunction

// The worked window: opens with 10 queued, then 15 observations 10 ns apart with
// the given number of empty ones, and a 16th at t0 + 2,000 ns with 16,000 bytes drained
task automatic run_window(cs_model model, int unsigned port, longint unsigned t0,
                          longint unsigned d0, int unsigned empty,
                          output cs_egress_rsp_t last);
  cs_egress_rsp_t rsp;
  void'(model.egress(observation(port, 10, d0, t0), rsp));
  for (int k = 1; k <= 15; k++)
    void'(model.egress(observation(port, (k <= empty) ? 0 : 10, d0 + 500 * k, t0 + 10 * k),
                       rsp));
  void'(model.egress(observation(port, 10, d0 + 16000, t0 + 2000), last));
endtask

task automatic test_egress();
  cs_model model;
  cs_egress_rsp_t rsp;
  cs_param_t p;
  logic [15:0] bad;
  logic [ECN_W-1:0] mark;
  logic [T_W-1:0] mark_t;
  logic [39:0] rate;
  logic [39:0] est;
  real exact;
  real low;
  real high;
  bit answered;

  model = new(CS_CFG_DEFAULT);
  p = CS_PARAM_DEFAULT;
  p.fold_spacing = 32'd1000;
  void'(model.param_load(p, bad));

  // Mark = min(queued / 4, 255), MAX-combined into the packet
  answered = model.egress(observation(3, 9, 0, 100, 1), rsp);
  expect_eq("egress answered", answered, 1);
  expect_eq("mark of 9 queued", rsp.mark, 2);
  expect_eq("ecn_out of 9 queued", rsp.ecn_out, 2);
  model.port_mark(3, mark, mark_t);
  expect_eq("port mark", mark, 2);
  expect_eq("port mark time", mark_t, 100);
  void'(model.egress(observation(3, 1100, 0, 110, 7), rsp));
  expect_eq("mark of 1,100 queued", rsp.mark, 255);
  void'(model.egress(observation(3, 30, 0, 120, 9), rsp));
  expect_eq("ecn_out keeps the larger packet mark", rsp.ecn_out, 9);
  model.set_enables(8'hF7, 8'hFF);
  void'(model.egress(observation(3, 30, 0, 130, 1), rsp));
  expect_eq("mark with marking off", rsp.mark, 0);
  expect_eq("ecn_out with marking off", rsp.ecn_out, 1);
  model.set_enables(8'hFF, 8'hFF);

  // Range and regression are discarded and logged
  model.err_q.delete();
  answered = model.egress(observation(3, 0, 0, 50), rsp);
  expect_eq("regressed observation answered", answered, 0);
  expect_eq("regression logged", model.err_q.size(), 1);
  if (model.err_q.size() == 1) begin
    expect_eq("regression cause", model.err_q[0].cause, ERR_REGRESS);
    expect_eq("regression source", model.err_q[0].source, SRC_EGRESS);
    expect_eq("regression index", model.err_q[0].index, 3);
  end

  // Worked window of 16 packets with two empty observations closes at 8 * 10^9 B/s
  run_window(model, 1, 1000, 5000, 2, rsp);
  expect_eq("code before the close shows", rsp.cap8, 0);
  expect_eq("estimate valid", model.ports[1].est_valid, 1);
  rate = model.ports[1].est;
  exact = 16000.0 * 1.0e9 / 2000.0;
  low = exact * (1.0 - 1.1e-4 - 2.0 ** -14.6) - 1.0;
  high = exact * (1.0 + 2.0 ** -14.6);
  $display("egress: worked window rate %0d, exact %0.0f", rate, exact);
  expect_true("worked window rate outside its bound", real'(rate) >= low && real'(rate) <= high);
  expect_eq("code of 8e9 B/s", model.ports[1].code, 131);
  void'(model.egress(observation(1, 4, 30000, 3100, 0, 200), rsp));
  expect_eq("published code", rsp.cap8, 131);
  expect_eq("MIN stamp over a larger code", rsp.cap8_out, 131);
  void'(model.egress(observation(1, 4, 30000, 3110, 0, 100), rsp));
  expect_eq("MIN stamp keeps the smaller code", rsp.cap8_out, 100);
  void'(model.egress(observation(1, 4, 30000, 3120, 0, 0), rsp));
  expect_eq("unknown code takes the port code", rsp.cap8_out, 131);
  model.set_enables(8'hFF, 8'hFD);
  void'(model.egress(observation(1, 4, 30000, 3130, 0, 0), rsp));
  expect_eq("stamping off cap8", rsp.cap8, 0);
  expect_eq("stamping off cap8_out", rsp.cap8_out, 0);
  model.set_enables(8'hFF, 8'hFF);

  // A third empty observation discards the window
  run_window(model, 2, 1000, 0, 3, rsp);
  expect_eq("discarded window leaves no estimate", model.ports[2].est_valid, 0);
  expect_eq("discarded window leaves no code", model.ports[2].code, 0);

  // A window that opened on an empty queue may not raise the estimate
  void'(model.egress(observation(4, 0, 0, 1000), rsp));
  for (int k = 1; k <= 16; k++) void'(model.egress(observation(4, 1, 100 * k, 1000 + 10 * k), rsp));
  void'(model.egress(observation(4, 1, 3000, 5000), rsp));
  expect_eq("empty opening edge cannot set the estimate", model.ports[4].est_valid, 0);

  // Decay: a lower rate pulls the estimate down by 1/16 of the gap
  model.ports[1].est = 40'd1_250_000_000;
  model.ports[1].open = 1'b0;
  run_window(model, 1, 10000, 100000, 0, rsp);
  rate = cs_model::drain_rate(48'd16000, 40'd2000);
  est = 40'd1_250_000_000;
  if (rate > est) begin
    expect_eq("rise with both edges busy", model.ports[1].est, rate);
  end else begin
    expect_eq("1/16 decay", model.ports[1].est, est - (est >> 4) + (rate >> 4));
  end
  model.ports[2] = model.ports[1];
  model.ports[2].est = 40'd1_250_000_000;
  model.ports[2].est_valid = 1'b1;
  model.ports[2].open = 1'b0;
  void'(model.egress(observation(2, 10, 0, 100000), rsp));
  for (int k = 1; k <= 15; k++) void'(model.egress(observation(2, 10, 625 * k, 100000 + 10 * k), rsp));
  void'(model.egress(observation(2, 10, 25000, 162500), rsp));
  rate = cs_model::drain_rate(48'd25000, 40'd62500);
  exact = 25000.0 * 1.0e9 / 62500.0;
  expect_true("400 MB/s window rate outside its bound",
              real'(rate) >= exact * (1.0 - 1.1e-4 - 2.0 ** -14.6) - 1.0
              && real'(rate) <= exact * (1.0 + 2.0 ** -14.6));
  expect_eq("decay from 1.25e9", model.ports[2].est, est - (est >> 4) + (rate >> 4));
  if (rate == 40'd400_000_000)
    expect_eq("decay worked example", model.ports[2].est, 40'd1_196_875_000);

  // A window older than est_stale reopens instead of closing
  model.ports[5] = '0;
  void'(model.egress(observation(5, 10, 0, 1000), rsp));
  for (int k = 1; k <= 20; k++) void'(model.egress(observation(5, 10, 1000 * k, 1000 + 10 * k), rsp));
  void'(model.egress(observation(5, 10, 30000, 1000 + 64'd134217729), rsp));
  expect_eq("stale window", model.ports[5].est_valid, 0);
  expect_eq("stale window restarts", model.ports[5].start, 1000 + 64'd134217729);

  // Code: decode(code) <= est < decode(code + 1), and the worked value
  expect_eq("code of 1.25e9", cs_model::cap_encode(40'd1_250_000_000), 120);
  expect_eq("code of 1", cs_model::cap_encode(40'd1), 1);
  for (int k = 0; k < 4000; k++) begin
    logic [39:0] value = 40'({$urandom, $urandom} >> ($urandom % 50)) | 40'd16384;
    logic [CAP_W-1:0] code = cs_model::cap_encode(value);
    expect_true($sformatf("code %0d of %0d", code, value),
                cs_model::cap_decode(code) <= 64'(value)
                && 64'(value) < cs_model::cap_decode(code + 1));
  end
endtask
