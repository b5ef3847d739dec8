// PARAM_LOAD of sets that break one coupling relation, and of sets on each boundary
class cs_test_param_coupling extends cs_test;

  virtual function string name();
    return "param_coupling";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  // The model's answer must name exactly the relations the set was built to break,
  // and a refused set must leave the active set as it was.
  task load(cs_param_t set, logic [15:0] broken, string what, inout cs_param_t active);
    cs_cmd_status_e st;
    logic [15:0] violations;
    logic [15:0] predicted = env.sb.model.check_param(set);

    if (predicted != broken)
      tb_error($sformatf("%s: model finds relations 0x%04h, the set was built to break 0x%04h",
                         what, predicted, broken));
    env.write_params(set);
    env.param_load(st, violations);
    if (violations != broken)
      tb_error($sformatf("%s: CMD_STATUS violations 0x%04h, expected 0x%04h", what, violations,
                         broken));
    if (broken == '0) begin
      if (st != CST_OK) tb_error($sformatf("%s: status %s, expected CST_OK", what, st.name()));
      active = set;
    end else if (st != CST_PARAM) begin
      tb_error($sformatf("%s: status %s, expected CST_PARAM", what, st.name()));
    end
    env.check_params(REG_PARAM_ACTIVE, active, {what, ": active set"});
  endtask

  virtual task body();
    cs_param_t base = CS_PARAM_DEFAULT;
    cs_param_t active = CS_PARAM_DEFAULT;
    cs_param_t set;

    // Bit 16, gap horizon at the floor above one MTU's service time (1.5e12 B ns/s)
    set = base;
    set.mtu = 16'd9000;
    load(set, 16'h0001, "MTU above the gap horizon", active);
    set = base;
    set.w_min = 33'd1 << 19;
    set.w_init = 33'd1_000_000;
    set.gap_shift = '0;
    set.r_min_def = 38'd1_500_000;
    set.r_seed = 38'd1 << 21;
    load(set, 16'h0001, "gap horizon equal to one packet", active);
    set.r_min_def = 38'd1_500_001;
    load(set, 16'h0000, "gap horizon one step above one packet", active);
    load(base, 16'h0000, "default set", active);

    // Bit 17, floor-rate target window under w_max
    set = base;
    set.w_max = 33'd1_000_000_000;
    set.b_target = 20'd8193;
    load(set, 16'h0002, "target window above the ceiling", active);
    set.b_target = 20'd8192;
    load(set, 16'h0000, "target window at the ceiling", active);
    load(base, 16'h0000, "default set", active);

    // Bit 18, ctrl_interval < bucket < idle_cap
    set = base;
    set.bucket = set.ctrl_interval;
    load(set, 16'h0004, "bucket at the control interval", active);
    set = base;
    set.bucket = set.idle_cap;
    load(set, 16'h0004, "bucket at the idle cap", active);
    set = base;
    set.bucket = set.ctrl_interval + 32'd1;
    load(set, 16'h0000, "bucket one above the control interval", active);
    set = base;
    set.bucket = set.idle_cap - 32'd1;
    load(set, 16'h0000, "bucket one below the idle cap", active);
    load(base, 16'h0000, "default set", active);

    // Bit 19, floor not above the slow-start seed
    set = base;
    set.r_seed = set.r_min_def - 38'd1;
    load(set, 16'h0008, "seed below the floor", active);
    set.r_seed = set.r_min_def;
    load(set, 16'h0000, "seed at the floor", active);
    load(base, 16'h0000, "default set", active);

    // Bit 20, derived-floor ceiling under r_max
    set = base;
    set.r_min_ceil = set.r_max;
    load(set, 16'h0010, "floor ceiling at r_max", active);
    set.r_min_ceil = set.r_max - 38'd1;
    load(set, 16'h0000, "floor ceiling one below r_max", active);
    load(base, 16'h0000, "default set", active);

    // Bit 21, floor not above the derived-floor ceiling
    set = base;
    set.r_min_ceil = set.r_min_def - 38'd1;
    load(set, 16'h0020, "floor above its ceiling", active);
    set.r_min_ceil = set.r_min_def;
    load(set, 16'h0000, "floor at its ceiling", active);
    load(base, 16'h0000, "default set", active);

    // Bit 22, floor not above r_max. With bits 20 and 21 holding the floor is
    // below r_max, so a set above it also breaks one of them.
    set = base;
    set.r_max = 38'd1 << 20;
    set.r_min_ceil = 38'd1 << 19;
    set.r_min_def = set.r_max + 38'd1;
    set.r_seed = set.r_min_def;
    load(set, 16'h0060, "floor above r_max and its ceiling", active);
    set.r_min_ceil = 38'd1 << 37;
    set.r_max = 38'd1 << 36;
    set.r_min_def = set.r_max + 38'd1;
    set.r_seed = set.r_min_def;
    load(set, 16'h0050, "floor above r_max, ceiling above r_max", active);
    set = base;
    set.r_max = 38'd1 << 20;
    set.r_min_ceil = set.r_max - 38'd1;
    set.r_min_def = set.r_min_ceil;
    set.r_seed = set.r_min_def;
    load(set, 16'h0000, "floor and its ceiling one below r_max", active);

    // An aggregate opened under that set starts at its floor
    open_ok(3, MODE_MBECN, 0, 38'd1);
    read_ctx(3);
    load(base, 16'h0000, "default set again", active);
    open_ok(3, MODE_MBECN, 0, 38'd1);
    read_ctx(3);
  endtask

endclass
