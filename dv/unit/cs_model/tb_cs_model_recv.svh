// R lane: mean and resize arithmetic, onset, close, early close, gap and errors

function automatic cs_rx_pkt_t packet(int unsigned ctx, int unsigned ecn, int unsigned cap8,
                                      int unsigned bytes, longint unsigned t_ns);
  cs_rx_pkt_t pkt;
  pkt.ctx = CTX_W'(ctx);
  pkt.ecn = ECN_W'(ecn);
  pkt.cap8 = CAP_W'(cap8);
  pkt.bytes = BYTES_W'(bytes);
  pkt.t_ns = t_ns;
  return pkt;
endfunction

// Target of the quarter step in real arithmetic, with the documented slack
function automatic bit resize_ok(longint unsigned win, longint unsigned elapsed,
                                 longint unsigned bytes, longint unsigned got,
                                 longint unsigned w_min, longint unsigned w_max);
  real target = 16000.0 * real'(elapsed) / real'(bytes);
  real low = $floor((3.0 * win + target * (1.0 - 2.0 ** -13.8) - 1.0) / 4.0) - 1.0;
  real high = $floor((3.0 * win + target * (1.0 + 2.0 ** -14.6)) / 4.0) + 1.0;
  if (low < w_min) low = w_min;
  if (high < w_min) high = w_min;
  if (low > w_max) low = w_max;
  if (high > w_max) high = w_max;
  return real'(got) >= low && real'(got) <= high;
endfunction

task automatic test_recv();
  cs_model model;
  cs_fb_out_t fb;
  bit emitted;
  longint unsigned t;
  longint unsigned w;
  longint unsigned bytes;
  real worst = 0.0;

  model = new(CS_CFG_FORMAL);

  // Worked values of the two long steps
  expect_eq("mean of 3 * 2^24 over 2^24", model.rx_mean(64'd3 << 24, 41'd1 << 24), 96);
  expect_eq("resize worked example",
            model.rx_resize(33'd1 << 26, 41'd1 << 26, 24'd20000), 63_753_398);

  // ece against the exact mean over the whole range, zero test exact
  for (int k = 0; k < 20000; k++) begin
    longint unsigned elapsed = 64'({$urandom, $urandom}) >> (24 + $urandom % 40);
    longint unsigned integ;
    real exact;
    logic [ECE_W-1:0] ece;
    if (elapsed == 0) elapsed = 1;
    integ = longint'($floor(real'(elapsed) * 255.0 * ($urandom % 100001) / 100000.0));
    if (k % 7 == 0) integ = longint'($floor(real'(elapsed) * (($urandom % 16320) + 1) / 64.0));
    exact = 32.0 * real'(integ) / real'(elapsed);
    ece = model.rx_mean(integ, 41'(elapsed));
    if (exact < 0.5) begin
      expect_eq($sformatf("ece zero test %0d / %0d", integ, elapsed), ece, 0);
    end else begin
      real error = real'(ece) - exact;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      expect_true($sformatf("ece %0d of %0d / %0d, exact %f", ece, integ, elapsed, exact),
                  error < 0.5013);
    end
  end
  $display("receive: worst |ece - exact| %f LSB", worst);

  // Open; an unmarked seeding packet only records its time
  model.rx_open(2);
  expect_eq("open window", model.rrow(2).win, 64'd1 << 26);
  t = 1_000_000;
  emitted = model.rx_pkt(packet(2, 0, 90, 1000, t), fb);
  expect_eq("unmarked packet on a quiet estimate", emitted, 0);
  expect_eq("seeded", model.rrow(2).state.seeded, 1);
  expect_eq("t_last", model.rrow(2).t_last, t);

  // Onset emits 32 * ecn with the packet's own code
  t += 5000;
  emitted = model.rx_pkt(packet(2, 4, 90, 1000, t), fb);
  expect_eq("onset emits", emitted, 1);
  expect_eq("onset ece", fb.ece, 128);
  expect_eq("onset cap8", fb.cap8, 90);
  expect_eq("onset ctx", fb.ctx, 2);

  // Mark 4 for a quarter window, then closed by time: ece 32
  w = 64'd1 << 26;
  emitted = model.rx_pkt(packet(2, 4, 0, 1000, t + w / 4), fb);
  expect_eq("inside the window", emitted, 0);
  emitted = model.rx_pkt(packet(2, 0, 80, 1000, t + 3 * w / 4), fb);
  expect_eq("inside the window", emitted, 0);
  emitted = model.rx_pkt(packet(2, 0, 100, 1000, t + w), fb);
  expect_eq("close by time", emitted, 1);
  expect_eq("quarter-window mark of 4", fb.ece, 32);
  expect_eq("window MIN over nonzero codes", fb.cap8, 80);
  expect_true("resize after the close",
              resize_ok(w, w, 4000, model.rrow(2).win, 64'd1 << 20, 64'd1 << 32));
  expect_eq("rx_ece", model.rrow(2).state.rx_ece, 32);
  expect_eq("window restarts", model.rrow(2).t_start, t + w);
  expect_eq("A cleared", model.rrow(2).integ, 0);

  // Early close at twice the target bytes once w_min has passed
  t = t + w;
  w = model.rrow(2).win;
  bytes = 0;
  for (int k = 1; k <= 40; k++) begin
    emitted = model.rx_pkt(packet(2, 8, 0, 1000, t + 30000 * k), fb);
    bytes += 1000;
    if (emitted) begin
      expect_eq("early close needs 32,000 bytes and w_min", k, 35);
      expect_eq("early close ece", fb.ece, 256);
      expect_true("early close resize", resize_ok(w, 30000 * k, bytes, model.rrow(2).win,
                                                   64'd1 << 20, 64'd1 << 32));
      break;
    end
  end
  expect_true("no early close", emitted);

  // A packet exactly 4 W after the last is a normal packet, one ns more restarts
  t = model.rrow(2).t_last;
  w = model.rrow(2).win;
  emitted = model.rx_pkt(packet(2, 2, 0, 1000, t + 4 * w), fb);
  expect_eq("exactly four windows closes", emitted, 1);
  expect_eq("dwell clamped to one window", fb.ece,
            longint'($floor(32.0 * 2.0 * real'(w) / real'(4 * w) + 0.5)));
  t = model.rrow(2).t_last;
  w = model.rrow(2).win;
  emitted = model.rx_pkt(packet(2, 3, 77, 1000, t + 4 * w + 1), fb);
  expect_eq("gap restart emits", emitted, 1);
  expect_eq("gap restart ece", fb.ece, 96);
  expect_eq("gap restart cap8", fb.cap8, 77);
  expect_eq("gap restart seeds B", model.rrow(2).bytes, 1000);

  // Closed row, range and regression
  model.err_q.delete();
  emitted = model.rx_pkt(packet(3, 5, 0, 1000, t + 8 * w), fb);
  expect_eq("closed context", emitted, 0);
  emitted = model.rx_pkt(packet(9, 5, 0, 1000, t + 8 * w), fb);
  emitted = model.rx_pkt(packet(2, 5, 0, 1000, t), fb);
  expect_eq("three errors", model.err_q.size(), 3);
  if (model.err_q.size() == 3) begin
    expect_eq("closed cause", model.err_q[0].cause, ERR_CLOSED);
    expect_eq("closed source", model.err_q[0].source, SRC_RX);
    expect_eq("range cause", model.err_q[1].cause, ERR_RANGE);
    expect_eq("range index", model.err_q[1].index, 9);
    expect_eq("regression cause", model.err_q[2].cause, ERR_REGRESS);
  end
  expect_eq("regressed packet left the row", model.rrow(2).t_last, t + 4 * w + 1);

  // B saturates and the window still closes
  model.rx_open(4);
  t = model.last_t_rx + 64'd1_000_000_000;
  void'(model.rx_pkt(packet(4, 1, 0, 1000, t), fb));
  for (int k = 1; k <= 300; k++) void'(model.rx_pkt(packet(4, 1, 0, 65535, t + k), fb));
  expect_eq("B saturates", model.rrow(4).bytes, 24'hFF_FFFF);
  emitted = model.rx_pkt(packet(4, 1, 0, 1000, t + (64'd1 << 26)), fb);
  expect_eq("saturated window closes", emitted, 1);
  expect_eq("saturated window ece", fb.ece, 32);
  expect_eq("saturated window sizes to the floor", model.rrow(4).win,
            model.rx_resize(33'd1 << 26, 41'd1 << 26, 24'hFF_FFFF));
  expect_true("saturated resize", resize_ok(64'd1 << 26, 64'd1 << 26, 64'hFF_FFFF,
                                            model.rrow(4).win, 64'd1 << 20, 64'd1 << 32));
endtask
