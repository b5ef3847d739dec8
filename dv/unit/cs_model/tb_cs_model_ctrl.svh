// Capacity code and the parameter set

task automatic test_cap_decode();
  // Hand values: 137 = 4 * 34 + 1, so 19484 * 2^34 / 2^14 = 19484 * 2^20
  expect_eq("decode(0)", cs_model::cap_decode(8'd0), 0);
  expect_eq("decode(137)", cs_model::cap_decode(8'd137), 64'd19484 << 20);
  expect_eq("decode(81)", cs_model::cap_decode(8'd81), 64'd1246976);
  expect_eq("decode(4)", cs_model::cap_decode(8'd4), 2);
  for (int c = 1; c < 256; c++) begin
    real mant = $floor((2.0 ** 14) * (2.0 ** ((c % 4) / 4.0)) + 0.5);
    real value = $floor(mant * (2.0 ** (c / 4)) / (2.0 ** 14));
    logic [63:0] got = cs_model::cap_decode(8'(c));
    // Above 2^53 the real loses bits, so compare relative there
    if (c < 200) expect_eq($sformatf("decode(%0d)", c), got, 64'(longint'(value)));
    else expect_true($sformatf("decode(%0d)", c), (real'(got) / value - 1.0) < 1e-12
                     && (value / real'(got) - 1.0) < 1e-12);
  end
endtask

task automatic test_param_load();
  cs_model model;
  cs_param_t p;
  logic [15:0] bad;
  cs_cmd_status_e status;

  model = new(CS_CFG_FORMAL);
  status = model.param_load(CS_PARAM_DEFAULT, bad);
  expect_eq("default set status", status, CST_OK);
  expect_eq("default set violations", bad, 0);

  // One broken relation at a time, each leaving the active set alone
  for (int bit_index = 0; bit_index < 16; bit_index++) begin
    p = CS_PARAM_DEFAULT;
    case (bit_index)
      0: p.mtu = 16'd9000;
      1: p.b_target = 20'd40000;
      2: p.bucket = 32'd60_000_000;
      3: p.r_seed = 38'd4096;
      4: p.r_min_ceil = 38'd1 << 37;
      8: p.q_shift = 4'd9;
      9: p.ctrl_interval = 32'd999_999;
      10: p.w_min = 33'd1 << 27;
      11: p.r_max = (38'd1 << 37) + 1;
      12: p.m_shift = 4'd4;
      13: p.t_ss = (36'd1 << 18) - 1;
      14: p.est_pkts = 8'd0;
      default: continue;
    endcase
    status = model.param_load(p, bad);
    expect_eq($sformatf("violation %0d status", bit_index + 16), status, CST_PARAM);
    expect_eq($sformatf("violation %0d bits", bit_index + 16), bad, 16'd1 << bit_index);
    expect_true($sformatf("violation %0d changed the active set", bit_index + 16),
                model.active == CS_PARAM_DEFAULT);
  end

  // Second cases of the compound relations
  p = CS_PARAM_DEFAULT;
  p.w_max = (33'd1 << 32) + 1;
  void'(model.param_load(p, bad));
  expect_eq("w_max above 2^32", bad, 16'd1 << 10);
  p = CS_PARAM_DEFAULT;
  p.m_shift = 4'd14;
  void'(model.param_load(p, bad));
  expect_eq("m_shift 14", bad, 16'd1 << 12);
  p = CS_PARAM_DEFAULT;
  p.t_probe = 36'd1000;
  void'(model.param_load(p, bad));
  expect_eq("t_probe below 2^18", bad, 16'd1 << 13);
  p = CS_PARAM_DEFAULT;
  p.ctrl_interval = 32'd40_000_000;
  void'(model.param_load(p, bad));
  expect_eq("ctrl_interval above bucket", bad, 16'd1 << 2);
  p = CS_PARAM_DEFAULT;
  p.b_target = '0;
  void'(model.param_load(p, bad));
  expect_eq("b_target 0", bad, 16'd1 << 14);
  p = CS_PARAM_DEFAULT;
  p.r_min_def = '0;
  void'(model.param_load(p, bad));
  expect_eq("r_min_def 0", bad, 16'd1 | 16'd1 << 1 | 16'd1 << 11);
  p = CS_PARAM_DEFAULT;
  p.gap_shift = 3'd1;
  p.w_init = 33'd91_552_735;
  void'(model.param_load(p, bad));
  expect_eq("gap horizon just inside", bad, 0);
  p.w_init = 33'd91_552_734;
  void'(model.param_load(p, bad));
  expect_eq("gap horizon at the limit", bad, 16'd1);

  // A passing set becomes active with its derived constants
  p = CS_PARAM_DEFAULT;
  p.t_ss = 36'd10_000_000;
  p.b_target = 20'd20000;
  status = model.param_load(p, bad);
  expect_eq("new set status", status, CST_OK);
  expect_true("new set not active", model.active == p);
  expect_eq("inv_ss", model.derived.inv_ss, longint'($floor((2.0 ** 50) / 1.0e7)));
  expect_eq("inv_probe", model.derived.inv_probe, longint'($floor((2.0 ** 50) / 8.0e9)));
  expect_eq("k_stale", model.derived.k_stale, 64'd80_000_000_000_000);
  p.t_ss = 36'd1 << 18;
  p.t_probe = 36'd1_000_003;
  void'(model.param_load(p, bad));
  expect_eq("inv_ss clamped at t_ss = 2^18", model.derived.inv_ss, 32'hFFFF_FFFF);
  expect_eq("inv_probe", model.derived.inv_probe, longint'($floor((2.0 ** 50) / 1000003.0)));
  model.reset();
  expect_true("reset did not restore the default set", model.active == CS_PARAM_DEFAULT);
  expect_eq("default inv_ss", model.derived.inv_ss, 56_294_995);
  expect_eq("default inv_probe", model.derived.inv_probe, 140_737);
  expect_eq("default k_stale", model.derived.k_stale, 64'd64_000_000_000_000);
endtask
