// Drivers, monitors, scoreboard and register layer around one cs_top
class cs_env;

  cs_cfg_t cfg;
  virtual cs_dut_if vif;
  virtual cs_obs_if obs;

  cs_send_source send_src;
  cs_fb_source fb_src;
  cs_rx_source rx_src;
  cs_egress_source egr_src;
  cs_axi_driver axi;
  cs_scoreboard sb;

  longint unsigned cycle;
  bit in_reset;
  bit debug;

  // Sources stop when a PARAM_LOAD is taken, until the test lets them go on
  bit hold_on_load;
  longint unsigned load_taken_cycle;

  // A transfer driven at the falling edge is in neither its source nor the
  // scoreboard until sample() takes it at the next rising edge
  bit in_flight;

  // Raised after every sample(), so a waiter sees the state of a whole cycle
  event sampled;

  // What the block holds in the registers the testbench wrote
  logic [31:0] arg0;
  logic [31:0] arg1;
  logic [31:0] rate_lo;
  logic [31:0] rate_hi;
  cs_param_t staged;
  logic [NUM_PORT_MAX-1:0] mark_en;
  logic [NUM_PORT_MAX-1:0] stamp_en;

  function new(cs_cfg_t cfg, virtual cs_dut_if vif, virtual cs_obs_if obs);
    this.cfg = cfg;
    this.vif = vif;
    this.obs = obs;
    send_src = new(vif, cfg.queue_depth);
    fb_src = new(vif, cfg.queue_depth);
    rx_src = new(vif, cfg.queue_depth);
    egr_src = new(vif, cfg.queue_depth);
    axi = new(vif);
    sb = new(cfg);
    cycle = 0;
    in_reset = 1;
    hold_on_load = 0;
    load_taken_cycle = 0;
    in_flight = 0;
    debug = $test$plusargs("DEBUG");
    clear_shadows();
  endfunction

  function void clear_shadows();
    arg0 = '0;
    arg1 = '0;
    rate_lo = '0;
    rate_hi = '0;
    staged = CS_PARAM_DEFAULT;
    mark_en = '1;
    stamp_en = '1;
  endfunction

  function void set_throttle(int unsigned pct);
    send_src.throttle_pct = pct;
    fb_src.throttle_pct = pct;
    rx_src.throttle_pct = pct;
    egr_src.throttle_pct = pct;
  endfunction

  // -------------------------------------------------------------------------
  // Clock loop: sample at the rising edge, drive at the falling edge
  // -------------------------------------------------------------------------

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
      ->sampled;
      @(negedge vif.clk);
      drive();
    end
  endtask

  function void sample();
    cs_axi_txn done_write;
    in_flight = 0;
    // Before the reset edge the outputs are whatever the flops started with
    if (in_reset) begin
      send_src.credits = 0;
      fb_src.credits = 0;
      rx_src.credits = 0;
      egr_src.credits = 0;
      return;
    end
    cycle++;
    sb.cycle = cycle;
    send_src.sample(vif.init_done, vif.send_credit);
    fb_src.sample(vif.init_done, vif.fb_credit);
    rx_src.sample(vif.init_done, vif.rx_credit);
    egr_src.sample(vif.init_done, vif.egr_credit);

    // Answers of this cycle
    if (vif.send_rsp_valid) sb.check_send_rsp(vif.send_rsp);
    if (vif.fb_out_valid) sb.check_fb_out(vif.fb_out);
    sb.check_egr_rsp(vif.egr_rsp_valid, vif.egr_rsp);
    sb.check_overdue();

    if (debug && obs.r_valid && obs.r_issue.op != ROP_SCRUB)
      $display("cycle %0d: R lane issues %s ctx %0d t_ns %0d", cycle, obs.r_issue.op.name(),
               obs.r_issue.ctx, obs.r_issue.t_ns);
    if (debug && vif.rx_valid)
      $display("cycle %0d: rx_pkt accepted ctx %0d t_ns %0d", cycle, vif.rx_pkt.ctx, vif.rx_pkt.t_ns);
    if (debug && vif.fb_out_valid)
      $display("cycle %0d: fb_out ctx %0d ece %0d", cycle, vif.fb_out.ctx, vif.fb_out.ece);

    // Inside the lanes
    if (obs.r_valid) sb.observe_r_issue(obs.r_issue);
    sb.observe_r_wb(obs.r_wb_valid, obs.r_wb_ctx, obs.r_wb_row);
    if (obs.s_valid) sb.observe_issue(obs.s_issue);
    sb.observe_wb(obs.wb_send_valid, obs.wb_send_ctx, obs.wb_send_row);

    // The swap takes effect at the end of a cycle that accepts no transfer,
    // so the order against this cycle's acceptances does not matter
    if (obs.quiesce_ack) begin
      if (vif.send_valid || vif.fb_valid || vif.rx_valid || vif.egr_valid)
        tb_error("quiesce acknowledged in a cycle that accepts a transfer");
      sb.param_swap();
    end

    // Transfers accepted in this cycle, fb_in ahead of send_req
    if (vif.fb_valid) sb.accept_fb(vif.fb_in);
    if (vif.send_valid) sb.accept_send(vif.send_req);
    if (vif.rx_valid) sb.accept_rx(vif.rx_pkt);
    if (vif.egr_valid) sb.accept_egress(vif.egr_obs);

    // Register writes and commands taken in this cycle
    axi.sample();
    if (axi.taken_command != null) begin
      if (axi.taken_command.data[3:0] == CMD_PARAM_LOAD) begin
        load_taken_cycle = cycle;
        if (hold_on_load) hold_sources(1);
      end
      sb.command(cs_cmd_e'(axi.taken_command.data[3:0]), arg0, arg1, rate_lo, rate_hi, staged);
      axi.taken_command = null;
    end
    sb.end_cycle();
  endfunction

  function void drive();
    send_src.drive(cycle + 1);
    fb_src.drive(cycle + 1);
    rx_src.drive(cycle + 1);
    egr_src.drive(cycle + 1);
    in_flight = vif.send_valid || vif.fb_valid || vif.rx_valid || vif.egr_valid;
    axi.drive(vif.rst_n);
  endfunction

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------

  // Reset rises just after a rising edge, so work queued meanwhile goes in the first cycle after
  task reset(int unsigned cycles = 5);
    @(negedge vif.clk);
    vif.rst_n = 0;
    in_reset = 1;
    send_src.reset();
    fb_src.reset();
    rx_src.reset();
    egr_src.reset();
    axi.reset();
    sb.reset();
    clear_shadows();
    in_flight = 0;
    cycle = 0;
    repeat (cycles) @(posedge vif.clk);
    #0.5;
    vif.rst_n = 1;
    in_reset = 0;
  endtask

  task wait_init_done(longint unsigned limit = 40000);
    longint unsigned start = cycle;
    while (!vif.init_done) begin
      @(posedge vif.clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("init_done still low after %0d cycles", limit));
        return;
      end
    end
    // Let the initial credits arrive: exactly queue_depth on every channel
    wait_cycles(cfg.queue_depth + 4);
    if (send_src.sent == 0 && send_src.credits != cfg.queue_depth)
      tb_error($sformatf("send_req: %0d initial credits", send_src.credits));
    if (fb_src.sent == 0 && fb_src.credits != cfg.queue_depth)
      tb_error($sformatf("fb_in: %0d initial credits", fb_src.credits));
    if (rx_src.sent == 0 && rx_src.credits != cfg.queue_depth)
      tb_error($sformatf("rx_pkt: %0d initial credits", rx_src.credits));
    if (egr_src.sent == 0 && egr_src.credits != cfg.queue_depth)
      tb_error($sformatf("egress_obs: %0d initial credits", egr_src.credits));
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Wait at a rising edge until the cycle counter reaches the given value
  task wait_until(longint unsigned target);
    while (cycle < target) @(posedge vif.clk);
  endtask

  function void hold_sources(bit on);
    send_src.hold = on;
    fb_src.hold = on;
    rx_src.hold = on;
    egr_src.hold = on;
  endfunction

  function bit sources_idle();
    return send_src.idle() && fb_src.idle() && rx_src.idle() && egr_src.idle();
  endfunction

  function bit credits_home();
    return send_src.credits == cfg.queue_depth && fb_src.credits == cfg.queue_depth
        && rx_src.credits == cfg.queue_depth && egr_src.credits == cfg.queue_depth;
  endfunction

  // Nothing left to send, every transfer taken, every answer and write-back
  // seen, every credit back and no register access open
  function bit quiet();
    return sources_idle() && !in_flight && sb.idle() && credits_home() && axi.idle();
  endfunction

  function string why_not_quiet();
    string text = "";
    if (!sources_idle())
      text = {text, $sformatf(" queued %0d/%0d/%0d/%0d", send_src.items.size(), fb_src.items.size(),
                              rx_src.items.size(), egr_src.items.size())};
    if (in_flight) text = {text, " a transfer in flight"};
    if (!sb.idle()) text = {text, " answers or write-backs due"};
    if (!credits_home())
      text = {text, $sformatf(" credits %0d/%0d/%0d/%0d of %0d", send_src.credits, fb_src.credits,
                              rx_src.credits, egr_src.credits, cfg.queue_depth)};
    if (!axi.idle()) text = {text, " a register access open"};
    return text;
  endfunction

  // Checked after sample(), never in the same edge, so the order of the
  // processes woken by the clock cannot hide a transfer; then a margin
  task drain(int unsigned margin = 80, longint unsigned limit = 20000);
    longint unsigned start = cycle;
    do begin
      @(sampled);
      if (cycle - start > limit) begin
        tb_error({"drain did not finish:", why_not_quiet()});
        return;
      end
    end while (!quiet());
    wait_cycles(margin);
  endtask

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  function void send(int unsigned ctx, int unsigned flow, int unsigned bytes, logic [T_W-1:0] t_ns,
                     longint unsigned at = 0);
    cs_send_req_t req;
    req.ctx = CTX_W'(ctx);
    req.flow = FLOW_W'(flow);
    req.bytes = BYTES_W'(bytes);
    req.t_ns = t_ns;
    send_src.push(req, at);
  endfunction

  function void fb(int unsigned ctx, int unsigned ece, int unsigned cap8, logic [T_W-1:0] t_ns,
                   longint unsigned at = 0);
    cs_fb_in_t item;
    item.ctx = CTX_W'(ctx);
    item.ece = ECE_IN_W'(ece);
    item.cap8 = CAP_W'(cap8);
    item.t_ns = t_ns;
    fb_src.push(item, at);
  endfunction

  function void rx(int unsigned ctx, int unsigned ecn, int unsigned cap8, int unsigned bytes,
                   logic [T_W-1:0] t_ns, longint unsigned at = 0);
    cs_rx_pkt_t item;
    item.ctx = CTX_W'(ctx);
    item.ecn = ECN_W'(ecn);
    item.cap8 = CAP_W'(cap8);
    item.bytes = BYTES_W'(bytes);
    item.t_ns = t_ns;
    rx_src.push(item, at);
  endfunction

  function void egress(int unsigned port, int unsigned queued, logic [DRAIN_W-1:0] drained,
                       int unsigned pkt_ecn, int unsigned pkt_cap8, logic [T_W-1:0] t_ns,
                       longint unsigned at = 0);
    cs_egress_obs_t item;
    item.port = PORT_W'(port);
    item.queued = QUEUED_W'(queued);
    item.drained_bytes = drained;
    item.pkt_ecn = ECN_W'(pkt_ecn);
    item.pkt_cap8 = CAP_W'(pkt_cap8);
    item.t_ns = t_ns;
    egr_src.push(item, at);
  endfunction

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------

  task write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
             input logic [3:0] strb = 4'hF);
    cs_axi_txn txn = new(1, addr, data, strb);
    txn.command = addr == REG_CMD;
    axi.submit(txn);
    while (!txn.done) @(posedge vif.clk);
    resp = txn.resp;
    if (resp == RESP_OKAY) note_write(addr, data, strb);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    cs_axi_txn txn = new(0, addr, '0, '0);
    axi.submit(txn);
    while (!txn.done) @(posedge vif.clk);
    data = txn.data;
    resp = txn.resp;
  endtask

  // Write that must complete with OKAY
  task write_ok(logic [11:0] addr, logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write(addr, data, resp, strb);
    if (resp != RESP_OKAY)
      tb_error($sformatf("write of 0x%08h to 0x%03h answered %0d", data, addr, resp));
  endtask

  task read_ok(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("read of 0x%03h answered %0d", addr, resp));
  endtask

  task read_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                  string what = "");
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("register 0x%03h %s: read 0x%08h, expected 0x%08h (mask 0x%08h)", addr,
                         what, data, expected, mask));
  endtask

  function void note_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    case (addr)
      REG_CMD_ARG0: arg0 = (arg0 & ~mask) | (data & mask);
      REG_CMD_ARG1: arg1 = (arg1 & ~mask) | (data & mask);
      REG_CMD_RATE_LO: rate_lo = (rate_lo & ~mask) | (data & mask);
      REG_CMD_RATE_HI: rate_hi = (rate_hi & ~mask) | (data & mask);
      default: ;
    endcase
    if (addr >= REG_PARAM_STAGED && addr < REG_PARAM_STAGED + 4 * PARAM_WORDS)
      staged = param_write(staged, (addr - REG_PARAM_STAGED) / 4, data, strb);
  endfunction

  // MARK_EN and STAMP_EN apply to observations accepted after the B response
  task set_enables(logic [NUM_PORT_MAX-1:0] marks, logic [NUM_PORT_MAX-1:0] stamps);
    write_ok(REG_MARK_EN, 32'(marks));
    write_ok(REG_STAMP_EN, 32'(stamps));
    mark_en = marks;
    stamp_en = stamps;
    sb.model.set_enables(marks, stamps);
  endtask

  task write_params(cs_param_t p);
    logic [31:0] words[PARAM_WORDS];
    param_to_words(p, words);
    for (int i = 0; i < PARAM_WORDS; i++) write_ok(REG_PARAM_STAGED + 12'(4 * i), words[i]);
  endtask

  task check_params(logic [11:0] base, cs_param_t p, string what);
    logic [31:0] words[PARAM_WORDS];
    param_to_words(p, words);
    for (int i = 0; i < PARAM_WORDS; i++)
      read_check(base + 12'(4 * i), words[i], '1, $sformatf("%s word %0d", what, i));
  endtask

  // -------------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------------

  // Write the code, wait for the command to finish and check its status
  task command(cs_cmd_e code, output cs_cmd_exp_t exp, output logic [31:0] status);
    logic [31:0] data;
    longint unsigned start;
    write_ok(REG_CMD, 32'(code));
    if (sb.cmd_exp.size() == 0) begin
      tb_error($sformatf("command %0d written but not taken", code));
      exp = '{cmd: code, status: CST_OK, violations: '0, s_done: '0, r_done: '0};
    end else exp = sb.cmd_exp.pop_front();
    start = cycle;
    do begin
      read_ok(REG_CMD_STATUS, data);
      if (cycle - start > 2000) begin
        tb_error($sformatf("command %0d still busy after 2000 cycles", code));
        break;
      end
    end while (data[8]);
    status = data;
    if (code != CMD_ERR_POP && data[3:0] != exp.status)
      tb_error($sformatf("command %s: status %0d, expected %s", code.name(), data[3:0],
                         exp.status.name()));
    if (code == CMD_PARAM_LOAD && data[31:16] != exp.violations)
      tb_error($sformatf("PARAM_LOAD violations 0x%04h, expected 0x%04h", data[31:16],
                         exp.violations));
    if (code == CMD_PARAM_LOAD && sb.load_due) begin
      tb_error("PARAM_LOAD completed without a quiesce acknowledge");
      sb.param_swap();
    end
  endtask

  task set_args(int unsigned ctx, int unsigned flow = 0, int unsigned port = 0, int unsigned mode = 0,
                logic [RATE_INT_W-1:0] rate = '0);
    write_ok(REG_CMD_ARG0, {10'd0, 2'(mode), 1'b0, 3'(port), 4'd0, 12'(ctx)});
    write_ok(REG_CMD_ARG1, 32'(flow));
    write_ok(REG_CMD_RATE_LO, rate[31:0]);
    write_ok(REG_CMD_RATE_HI, 32'(rate[37:32]));
  endtask

  task ctx_open(int unsigned ctx, cs_mode_e mode, int unsigned port, logic [RATE_INT_W-1:0] rate,
                output cs_cmd_status_e st);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    set_args(ctx, 0, port, mode, rate);
    command(CMD_CTX_OPEN, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
  endtask

  task ctx_close(int unsigned ctx, output cs_cmd_status_e st);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    write_ok(REG_CMD_ARG0, 32'(ctx));
    command(CMD_CTX_CLOSE, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
  endtask

  task flow_join(int unsigned ctx, int unsigned flow, output cs_cmd_status_e st);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    write_ok(REG_CMD_ARG0, 32'(ctx));
    write_ok(REG_CMD_ARG1, 32'(flow));
    command(CMD_FLOW_JOIN, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
  endtask

  task open_and_join(int unsigned ctx, cs_mode_e mode, int unsigned port,
                     logic [RATE_INT_W-1:0] rate, int unsigned flows[$]);
    cs_cmd_status_e st;
    ctx_open(ctx, mode, port, rate, st);
    foreach (flows[i]) flow_join(ctx, flows[i], st);
  endtask

  // CTX_READ, every result register checked against the model
  task ctx_read(int unsigned ctx, output cs_cmd_status_e st);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    logic [31:0] data;
    write_ok(REG_CMD_ARG0, 32'(ctx));
    command(CMD_CTX_READ, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
    if (st != CST_OK) return;
    read_check(REG_RES_R_LO, exp.s_done.r[31:0], '1, "RES_R_LO");
    read_check(REG_RES_R_HI, 32'(exp.s_done.r[53:32]), 32'h003F_FFFF, "RES_R_HI");
    read_check(REG_RES_ECE, {exp.s_done.regime, 1'b0, exp.r_done.rx_ece, 3'b0,
                             exp.s_done.tx_ece}, 32'hDFFF_1FFF, "RES_ECE");
    read_check(REG_RES_AGE_FB_LO, exp.s_done.age_fb[31:0], '1, "age of feedback");
    read_check(REG_RES_AGE_FB_HI, exp.s_done.age_fb[63:32], '1, "age of feedback");
    read_check(REG_RES_AGE_LOC_LO, exp.s_done.age_loc[31:0], '1, "age of local mark");
    read_check(REG_RES_AGE_LOC_HI, exp.s_done.age_loc[63:32], '1, "age of local mark");
    read_check(REG_RES_AGE_CAP_LO, exp.s_done.age_cap[31:0], '1, "age of capacity");
    read_check(REG_RES_AGE_CAP_HI, exp.s_done.age_cap[63:32], '1, "age of capacity");
    read_check(REG_RES_AGE_CTRL_LO, exp.s_done.age_ctrl[31:0], '1, "age of control step");
    read_check(REG_RES_AGE_CTRL_HI, exp.s_done.age_ctrl[63:32], '1, "age of control step");
  endtask

  task param_load(output cs_cmd_status_e st, output logic [15:0] violations);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    command(CMD_PARAM_LOAD, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
    violations = status[31:16];
  endtask

  // ERR_POP with its registers
  task err_pop(output cs_cmd_status_e st, output cs_err_t err, output logic [15:0] repeats,
               output bit valid);
    cs_cmd_exp_t exp;
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] index;
    logic [31:0] t_lo;
    logic [31:0] t_hi;
    command(CMD_ERR_POP, exp, status);
    st = cs_cmd_status_e'(status[3:0]);
    read_ok(REG_ERR_INFO, info);
    read_ok(REG_ERR_INDEX, index);
    read_ok(REG_ERR_T_LO, t_lo);
    read_ok(REG_ERR_T_HI, t_hi);
    err.cause = cs_cause_e'(info[3:0]);
    err.source = cs_source_e'(info[6:4]);
    err.index = index[13:0];
    err.t_ns = {t_hi, t_lo};
    repeats = info[23:8];
    valid = info[31];
  endtask

  // Every error counter against the errors the model raised
  task check_counters();
    for (int s = 0; s < NUM_SOURCE; s++)
      for (int c = 1; c <= 7; c++) begin
        if (c == ERR_SBE) continue;
        read_check(REG_ERR_COUNT + 12'(4 * (16 * s + c)), 32'(sb.err_count[s][c]), '1,
                   $sformatf("ERR_COUNT source %0d cause %0d", s, c));
      end
  endtask

endclass
