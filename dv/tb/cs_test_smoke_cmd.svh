// Register reset values, every command and every status code
class cs_test_smoke_cmd extends cs_test;

  virtual function string name();
    return "smoke_cmd";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  task expect_status(cs_cmd_status_e seen, cs_cmd_status_e expected, string what);
    if (seen != expected)
      tb_error($sformatf("%s: status %s, expected %s", what, seen.name(), expected.name()));
  endtask

  task check_reset_values();
    env.read_check(REG_ID, ID_VALUE, '1, "ID");
    env.read_check(REG_STATUS, 32'h1, 32'h7F, "STATUS");
    env.read_check(REG_IRQ_STATUS, '0, 32'h7, "IRQ_STATUS");
    env.read_check(REG_IRQ_ENABLE, '0, 32'h7, "IRQ_ENABLE");
    env.read_check(REG_MARK_EN, 32'hFF, 32'hFF, "MARK_EN");
    env.read_check(REG_STAMP_EN, 32'hFF, 32'hFF, "STAMP_EN");
    env.read_check(REG_LOG_DROPPED, '0, '1, "LOG_DROPPED");
    env.read_check(REG_LOG_LEVEL, '0, '1, "LOG_LEVEL");
    env.read_check(REG_SBE_SEND, '0, '1, "SBE_SEND");
    env.read_check(REG_SBE_FLOW, '0, '1, "SBE_FLOW");
    env.read_check(REG_SBE_RECV, '0, '1, "SBE_RECV");
    env.read_check(REG_DBE_SEND, '0, '1, "DBE_SEND");
    env.read_check(REG_DBE_FLOW, '0, '1, "DBE_FLOW");
    env.read_check(REG_DBE_RECV, '0, '1, "DBE_RECV");
    env.read_check(REG_HOLD_S, '0, '1, "HOLD_S");
    env.read_check(REG_HOLD_R, '0, '1, "HOLD_R");
    env.check_params(REG_PARAM_STAGED, CS_PARAM_DEFAULT, "staged");
    env.check_params(REG_PARAM_ACTIVE, CS_PARAM_DEFAULT, "active");
    env.check_counters();
  endtask

  task check_unmapped(logic [11:0] addr);
    logic [1:0] resp;
    logic [31:0] data;
    env.read(addr, data, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("read of unmapped 0x%03h answered %0d", addr, resp));
    env.write(addr, 32'hFFFF_FFFF, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("write of unmapped 0x%03h answered %0d", addr, resp));
  endtask

  virtual task body();
    cs_cmd_status_e st;
    cs_cmd_exp_t exp;
    logic [31:0] status;
    logic [15:0] violations;
    cs_param_t bad;
    cs_param_t other;
    cs_err_t err;
    logic [15:0] repeats;
    bit valid;
    logic [T_W-1:0] t;

    check_reset_values();

    // Read-write registers and byte strobes
    env.write_ok(REG_IRQ_ENABLE, 32'h7);
    env.read_check(REG_IRQ_ENABLE, 32'h7, 32'h7, "IRQ_ENABLE");
    env.write_ok(REG_IRQ_ENABLE, 32'h0);
    env.write_ok(REG_CMD_RATE_LO, 32'h1234_5678);
    env.write_ok(REG_CMD_RATE_LO, 32'hAABB_CCDD, 4'b0100);
    env.read_check(REG_CMD_RATE_LO, 32'h12BB_5678, '1, "CMD_RATE_LO after a strobed write");
    env.write_ok(REG_PARAM_STAGED + 12'h04, 32'h0000_0000, 4'b0000);
    env.read_check(REG_PARAM_STAGED + 12'h04, 32'(CS_PARAM_DEFAULT.b_target), '1,
                   "P_B_TARGET after a write with no strobe");

    // Unmapped addresses
    check_unmapped(12'h0B4);
    check_unmapped(12'h0FC);
    check_unmapped(12'h180);
    check_unmapped(12'h380);
    check_unmapped(12'hFFC);

    // Opens in every mode, and the bad ones
    open_ok(1, MODE_MBECN, 0);
    open_ok(2, MODE_FIXED, 7, 38'd123_456);
    open_ok(3, MODE_NOP, 4);
    open_ok(5, MODE_FIXED, 1, 38'h3F_FFFF_FFFF);
    env.ctx_open(4, cs_mode_e'(2'd3), 0, 0, st);
    expect_status(st, CST_BAD_MODE, "CTX_OPEN mode 3");
    env.ctx_open(8, MODE_MBECN, 0, 0, st);
    expect_status(st, CST_BAD_INDEX, "CTX_OPEN ctx 8");
    env.ctx_open(4095, MODE_MBECN, 0, 0, st);
    expect_status(st, CST_BAD_INDEX, "CTX_OPEN ctx 4095");

    // Joins
    join_ok(1, 3);
    join_ok(1, 15);
    join_ok(2, 0);
    env.flow_join(1, 16, st);
    expect_status(st, CST_BAD_INDEX, "FLOW_JOIN flow 16");
    env.flow_join(8, 0, st);
    expect_status(st, CST_BAD_INDEX, "FLOW_JOIN ctx 8");
    env.flow_join(4, 0, st);
    expect_status(st, CST_NOT_OPEN, "FLOW_JOIN to a closed ctx");

    // Reads and closes
    t = T0;
    env.send(1, 3, 1500, t);
    env.send(2, 0, 1500, t);
    settle();
    read_ctx(1);
    read_ctx(2);
    read_ctx(3);
    read_ctx(4);
    env.ctx_read(8, st);
    expect_status(st, CST_BAD_INDEX, "CTX_READ ctx 8");
    close_ok(3);
    read_ctx(3);
    env.ctx_close(8, st);
    expect_status(st, CST_BAD_INDEX, "CTX_CLOSE ctx 8");

    // Unknown codes
    env.command(cs_cmd_e'(4'd0), exp, status);
    env.command(cs_cmd_e'(4'd7), exp, status);
    env.command(cs_cmd_e'(4'd15), exp, status);

    // ERR_POP of an empty log
    env.err_pop(st, err, repeats, valid);
    expect_status(st, CST_EMPTY, "ERR_POP of an empty log");

    // PARAM_LOAD: the default set, a refused set, and another good set
    env.param_load(st, violations);
    expect_status(st, CST_OK, "PARAM_LOAD of the default set");
    bad = CS_PARAM_DEFAULT;
    bad.r_seed = bad.r_min_def - 1;
    bad.q_shift = 4'd9;
    bad.m_shift = 4'd4;
    bad.bucket = bad.idle_cap;
    env.write_params(bad);
    env.check_params(REG_PARAM_STAGED, bad, "staged");
    env.param_load(st, violations);
    expect_status(st, CST_PARAM, "PARAM_LOAD of a refused set");
    env.check_params(REG_PARAM_ACTIVE, CS_PARAM_DEFAULT, "active after a refused load");

    other = CS_PARAM_DEFAULT;
    other.b_target = 20'd20_000;
    other.mtu = 16'd2000;
    other.ctrl_interval = 32'd2_000_000;
    other.q_shift = 4'd3;
    env.write_params(other);
    env.param_load(st, violations);
    expect_status(st, CST_OK, "PARAM_LOAD of a good set");
    env.check_params(REG_PARAM_ACTIVE, other, "active after a load");

    // Traffic under the new set, then back to the default
    for (int i = 0; i < 20; i++) begin
      t += 64'd700_000;
      env.send(1, 3 + 12 * (i % 2), 1500, t);
      env.fb(1, 40 * i, 137, t);
      env.rx(1, i % 4, 137, 1000, t);
      env.egress(i % 8, 20 * i, 48'(1500 * i), 0, 0, t);
    end
    settle();
    read_ctx(1);
    env.write_params(CS_PARAM_DEFAULT);
    env.param_load(st, violations);
    expect_status(st, CST_OK, "PARAM_LOAD back to the default set");
    env.check_params(REG_PARAM_ACTIVE, CS_PARAM_DEFAULT, "active after the second load");
    env.read_check(REG_STATUS, 32'h1, 32'h47, "STATUS after the commands");

    // A CMD write while a command is busy is ignored and flagged until the next command
    env.ctx_close(4, st);
    env.set_args(6, 0, 2, MODE_MBECN, 0);
    begin
      cs_axi_txn first = new(1, REG_CMD, 32'(CMD_CTX_OPEN), 4'hF);
      cs_axi_txn second = new(1, REG_CMD, 32'(CMD_CTX_CLOSE), 4'hF);
      first.command = 1;
      env.axi.submit(first);
      env.axi.submit(second);
      while (!second.done) env.wait_cycles(1);
      if (env.sb.cmd_exp.size() != 1) tb_error("the CMD write during a busy command was taken");
      else exp = env.sb.cmd_exp.pop_front();
      do env.read_ok(REG_CMD_STATUS, status); while (status[8]);
      if (status[3:0] != exp.status)
        tb_error($sformatf("CTX_OPEN with an overrun: status %0d, expected %s", status[3:0],
                           exp.status.name()));
    end
    env.read_check(REG_STATUS, 32'h41, 32'h43, "STATUS after an overrun");
    read_ctx(6);
    env.read_check(REG_STATUS, 32'h01, 32'h43, "STATUS after the next command");
  endtask

endclass
