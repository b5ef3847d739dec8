// Reciprocal: table, worked example and error bounds

task automatic check_recip_bounds(logic [63:0] x, inout real worst16, inout real worst24);
  cs_model_recip_t res;
  real exact;
  real error;
  real lsb_error;
  longint unsigned m;

  // Narrow: against x below 2^-14.6, against the mantissa -0.75 to +0.5 LSB, and the
  // clamp's -1 LSB at the bottom mantissa
  res = cs_model_recip16(x);
  error = real'(res.mant) * real'(x) / (2.0 ** (res.exp + 16)) - 1.0;
  if (error < 0) error = -error;
  if (error > worst16) worst16 = error;
  m = (res.exp >= 15) ? (x >> (res.exp - 15)) : (x << (15 - res.exp));
  exact = (2.0 ** 31) / real'(m);
  lsb_error = real'(res.mant) - exact;
  if (lsb_error < ((m == 32768) ? -1.0 : -0.75) || lsb_error > 0.5)
    expect_true($sformatf("recip16(%0d) is %f LSB off the mantissa", x, lsb_error), 0);

  // Wide: against x below 2^-22.6, against the mantissa -0.56 to +0.5 LSB
  res = cs_model_recip24(x);
  error = real'(res.mant) * real'(x) / (2.0 ** (res.exp + 24)) - 1.0;
  if (error < 0) error = -error;
  if (error > worst24) worst24 = error;
  m = (res.exp >= 23) ? (x >> (res.exp - 23)) : (x << (23 - res.exp));
  exact = (2.0 ** 47) / real'(m);
  lsb_error = real'(res.mant) - exact;
  if (lsb_error < ((m == 8388608) ? -1.0 : -0.56) || lsb_error > 0.5)
    expect_true($sformatf("recip24(%0d) is %f LSB off the mantissa", x, lsb_error), 0);
endtask

task automatic test_recip();
  cs_model_recip_t res;
  real worst16 = 0.0;
  real worst24 = 0.0;

  // Seed table against the nearest integer to 2^32 / (a + b)
  expect_eq("SEED[0]", cs_model_seed(0), 65409);
  expect_eq("SEED[255]", cs_model_seed(255), 32800);
  for (int i = 0; i < 256; i++)
    expect_eq($sformatf("SEED[%0d]", i), cs_model_seed(i),
              longint'($floor((2.0 ** 32) / (65536.0 + 256.0 * i + 127.0) + 0.5)));

  // Worked example: 1/1500
  res = cs_model_recip16(64'd1500);
  expect_eq("recip16(1500) mantissa", res.mant, 44739);
  expect_eq("recip16(1500) exponent", res.exp, 10);
  res = cs_model_recip16(64'd0);
  expect_eq("recip16(0) zero flag", res.zero, 1);

  // Every 16-bit mantissa, every 24-bit seed boundary, powers of two and random words
  for (int m = 32768; m < 65536; m++) check_recip_bounds(64'(m) << (m % 40), worst16, worst24);
  for (int i = 0; i < 256; i++)
    for (int d = -2; d <= 2; d++)
      check_recip_bounds(64'(longint'(8388608 + 32768 * i + d)) << 7, worst16, worst24);
  for (int b = 0; b < 64; b++) begin
    check_recip_bounds(64'd1 << b, worst16, worst24);
    if (b > 1) check_recip_bounds((64'd1 << b) - 1, worst16, worst24);
  end
  check_recip_bounds('1, worst16, worst24);
  for (int k = 0; k < 50000; k++) begin
    logic [63:0] x = {$urandom, $urandom} >> ($urandom % 64);
    if (x != 0) check_recip_bounds(x, worst16, worst24);
  end
  $display("reciprocal: worst narrow 2^%0.2f, wide 2^%0.2f against x", log2_of(worst16),
           log2_of(worst24));
  expect_true("narrow reciprocal above 2^-14.6", worst16 < 2.0 ** -14.6);
  expect_true("wide reciprocal above 2^-22.6", worst24 < 2.0 ** -22.6);
endtask
