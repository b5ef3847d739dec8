// One cs_csr with its bus driver, lane responder and log model, and the test sequence
module tb_cs_csr_env
  import cs_pkg::*;
  import tb_cs_csr_pkg::*;
#(
    parameter cs_cfg_t CFG  = CS_CFG_DEFAULT,
    parameter string   NAME = "default"
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int DEPTH = CFG.log_depth;
  localparam int POLL_LIMIT = 2000;
  localparam int REPEAT_MAX = 65535;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // Cycles from the first cycle of the B response of a PARAM_LOAD write to the
  // quiesce request, as control.rst gives them
  localparam int CHECK_CYCLES = 41;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                           rst_n;
  logic                           awvalid;
  logic                           awready;
  logic        [            11:0] awaddr;
  logic                           wvalid;
  logic                           wready;
  logic        [            31:0] wdata;
  logic        [             3:0] wstrb;
  logic                           bvalid;
  logic                           bready;
  logic        [             1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  logic        [            11:0] araddr;
  logic                           rvalid;
  logic                           rready;
  logic        [            31:0] rdata;
  logic        [             1:0] rresp;
  logic                           irq;
  logic                           init_done;
  cs_param_t                      params;
  cs_derived_t                    derived;
  logic        [NUM_PORT_MAX-1:0] mark_en;
  logic        [NUM_PORT_MAX-1:0] stamp_en;
  logic                           cmd_valid;
  logic                           cmd_s_en;
  cs_s_issue_t                    cmd_s;
  logic                           cmd_r_en;
  cs_r_issue_t                    cmd_r;
  logic                           cmd_accept;
  logic                           quiesce_req;
  logic                           quiesce_ack;
  logic                           s_done_valid;
  cs_s_done_t                     s_done;
  logic                           r_done_valid;
  cs_r_done_t                     r_done;
  logic        [             3:0] evq_err_valid;
  cs_err_t     [             3:0] evq_err;
  logic                           s_err_valid;
  cs_err_t                        s_err;
  logic                           r_err_valid;
  cs_err_t                        r_err;
  logic        [             2:0] ecc_sbe;
  logic        [             2:0] ecc_dbe;
  logic                           hold_s;
  logic                           hold_r;
  logic                           hold_e;
  logic                           starved_s;
  logic                           starved_r;

  cs_csr #(
      .CFG   (CFG),
      .AXI_AW(12)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .irq_o          (irq),
      .init_done_i    (init_done),
      .params_o       (params),
      .derived_o      (derived),
      .mark_en_o      (mark_en),
      .stamp_en_o     (stamp_en),
      .cmd_valid_o    (cmd_valid),
      .cmd_s_en_o     (cmd_s_en),
      .cmd_s_o        (cmd_s),
      .cmd_r_en_o     (cmd_r_en),
      .cmd_r_o        (cmd_r),
      .cmd_accept_i   (cmd_accept),
      .quiesce_req_o  (quiesce_req),
      .quiesce_ack_i  (quiesce_ack),
      .s_done_valid_i (s_done_valid),
      .s_done_i       (s_done),
      .r_done_valid_i (r_done_valid),
      .r_done_i       (r_done),
      .evq_err_valid_i(evq_err_valid),
      .evq_err_i      (evq_err),
      .s_err_valid_i  (s_err_valid),
      .s_err_i        (s_err),
      .r_err_valid_i  (r_err_valid),
      .r_err_i        (r_err),
      .ecc_sbe_i      (ecc_sbe),
      .ecc_dbe_i      (ecc_dbe),
      .hold_s_i       (hold_s),
      .hold_r_i       (hold_r),
      .hold_e_i       (hold_e),
      .scrub_starved_s_i(starved_s),
      .scrub_starved_r_i(starved_r)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int               errors = 0;
  longint           cycle = 0;
  cs_param_t        staged_shadow;
  logic      [31:0] rw_shadow       [logic [11:0]];
  int               reset_epoch = 0;
  longint           last_b_cycle;

  always @(negedge clk_i) cycle <= cycle + 1;

  // First cycle of each B response
  logic b_seen = 1'b0;

  always @(posedge clk_i) begin
    if (bvalid === 1'b1 && !b_seen) last_b_cycle = cycle;
    b_seen <= bvalid === 1'b1;
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", NAME, message);
  endfunction

  function automatic void check(string what, logic [63:0] actual, logic [63:0] expected);
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  function automatic void check_set(string what, cs_param_t actual, cs_param_t expected);
    if (actual !== expected) begin
      fail($sformatf("%s: got %p, expected %p", what, actual, expected));
    end
  endfunction

  function automatic void check_derived(string what, cs_derived_t actual, cs_derived_t expected);
    if (actual !== expected) begin
      fail($sformatf("%s: got %p, expected %p", what, actual, expected));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver. Every task starts and ends just after a falling edge.
  // ---------------------------------------------------------------------------

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int address_delay = $urandom_range(0, 2);
    int data_delay = $urandom_range(0, 2);
    fork
      begin
        repeat (address_delay) @(negedge clk_i);
        awvalid = 1'b1;
        awaddr  = addr;
        do @(posedge clk_i); while (awready !== 1'b1);
        @(negedge clk_i);
        awvalid = 1'b0;
        awaddr  = 12'($urandom());
      end
      begin
        repeat (data_delay) @(negedge clk_i);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk_i); while (wready !== 1'b1);
        @(negedge clk_i);
        wvalid = 1'b0;
        wdata  = $urandom();
      end
    join
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    bready = 1'b1;
    do @(posedge clk_i); while (bvalid !== 1'b1);
    resp = bresp;
    @(negedge clk_i);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk_i); while (arready !== 1'b1);
    @(negedge clk_i);
    arvalid = 1'b0;
    araddr  = 12'($urandom());
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    rready = 1'b1;
    do @(posedge clk_i); while (rvalid !== 1'b1);
    data = rdata;
    resp = rresp;
    @(negedge clk_i);
    rready = 1'b0;
  endtask

  // One process owns the bus, so every call site stays small when a simulator
  // inlines tasks
  mailbox #(bus_request_t)  bus_requests = new();
  mailbox #(bus_response_t) bus_responses = new();

  initial begin
    forever begin
      bus_request_t  request;
      bus_response_t response;
      bus_requests.get(request);
      response.data = '0;
      if (request.write) begin
        axi_write(request.addr, request.data, request.strb, response.resp);
      end else begin
        axi_read(request.addr, response.data, response.resp);
      end
      bus_responses.put(response);
    end
  end

  task automatic bus_access(input bus_request_t request, output bus_response_t response);
    bus_requests.put(request);
    bus_responses.get(response);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] expected = OKAY);
    bus_request_t  request;
    bus_response_t response;
    request.write = 1'b1;
    request.addr  = addr;
    request.data  = data;
    request.strb  = strb;
    bus_access(request, response);
    check($sformatf("BRESP of a write to 0x%03h", addr), response.resp, expected);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input logic [1:0] expected = OKAY);
    bus_request_t  request;
    bus_response_t response;
    request.write = 1'b0;
    request.addr  = addr;
    request.data  = '0;
    request.strb  = '0;
    bus_access(request, response);
    data = response.data;
    check($sformatf("RRESP of a read of 0x%03h", addr), response.resp, expected);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] value;
    read_reg(addr, value);
    check($sformatf("register 0x%03h %s", addr, what), value, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Lane and cs_evq responder
  // ---------------------------------------------------------------------------

  int             accept_delay_max = 3;
  int             done_delay_max = 12;
  bit             hold_dones = 1'b0;
  cs_cmd_status_e s_reply = CST_OK;
  cs_cmd_status_e r_reply = CST_OK;
  int             requests = 0;
  cs_s_issue_t    seen_s;
  cs_r_issue_t    seen_r;
  logic           seen_s_en;
  logic           seen_r_en;
  cs_s_done_t     sent_s;
  cs_r_done_t     sent_r;

  task automatic reply_s(input int epoch);
    cs_s_done_t payload;
    wait (!hold_dones);
    repeat ($urandom_range(1, done_delay_max)) @(negedge clk_i);
    if (epoch != reset_epoch) return;
    payload.status = s_reply;
    payload.r = {$urandom(), $urandom()};
    payload.tx_ece = ECE_W'($urandom());
    payload.regime = cs_regime_e'($urandom_range(0, 3));
    payload.age_fb = {$urandom(), $urandom()};
    payload.age_loc = {$urandom(), $urandom()};
    payload.age_cap = {$urandom(), $urandom()};
    payload.age_ctrl = {$urandom(), $urandom()};
    s_done = payload;
    s_done_valid = 1'b1;
    sent_s = payload;
    @(negedge clk_i);
    s_done_valid = 1'b0;
  endtask

  task automatic reply_r(input int epoch);
    cs_r_done_t payload;
    wait (!hold_dones);
    repeat ($urandom_range(1, done_delay_max)) @(negedge clk_i);
    if (epoch != reset_epoch) return;
    payload.status = r_reply;
    payload.rx_ece = ECE_W'($urandom());
    r_done = payload;
    r_done_valid = 1'b1;
    sent_r = payload;
    @(negedge clk_i);
    r_done_valid = 1'b0;
  endtask

  initial begin
    cmd_accept = 1'b0;
    s_done_valid = 1'b0;
    r_done_valid = 1'b0;
    s_done = '0;
    r_done = '0;
    forever begin
      @(posedge clk_i);
      if (rst_n === 1'b1 && cmd_valid === 1'b1) begin
        automatic int epoch = reset_epoch;
        repeat ($urandom_range(0, accept_delay_max)) @(negedge clk_i);
        @(negedge clk_i);
        if (epoch == reset_epoch) begin
          cmd_accept = 1'b1;
          seen_s = cmd_s;
          seen_r = cmd_r;
          seen_s_en = cmd_s_en;
          seen_r_en = cmd_r_en;
          requests++;
          @(negedge clk_i);
          cmd_accept = 1'b0;
          fork
            if (seen_s_en) reply_s(epoch);
            if (seen_r_en) reply_r(epoch);
          join_none
        end
      end
    end
  end

  // Quiesce: the active set holds until the acknowledge and takes the
  // expected set in the next cycle
  int        quiesce_delay_min = 0;
  int        quiesce_delay_max = 6;
  int        quiesces = 0;
  longint    quiesce_rise_cycle;
  longint    quiesce_ack_cycle;
  cs_param_t expected_commit;

  initial begin
    quiesce_ack = 1'b0;
    forever begin
      @(posedge clk_i);
      if (rst_n === 1'b1 && quiesce_req === 1'b1) begin
        automatic cs_param_t held = params;
        automatic cs_derived_t held_derived = derived;
        automatic int epoch = reset_epoch;
        quiesces++;
        quiesce_rise_cycle = cycle;
        repeat ($urandom_range(
            quiesce_delay_min, quiesce_delay_max
        )) begin
          @(negedge clk_i);
          if (epoch != reset_epoch) break;
          if (params !== held || derived !== held_derived) begin
            fail("active set changed before the quiesce acknowledge");
          end
          if (quiesce_req !== 1'b1) fail("quiesce request dropped before its acknowledge");
          if (cmd_valid === 1'b1) fail("lane request during a quiesce");
        end
        @(negedge clk_i);
        if (epoch == reset_epoch) begin
          quiesce_ack = 1'b1;
          quiesce_ack_cycle = cycle;
          @(posedge clk_i);
          if (quiesce_req !== 1'b1) fail("quiesce request low at its acknowledge");
          if (params !== held) fail("active set changed before the acknowledge edge");
          @(negedge clk_i);
          quiesce_ack = 1'b0;
          if (quiesce_req !== 1'b0) fail("quiesce request still high after the acknowledge");
          if (params !== expected_commit) fail("active set is not the staged set after the swap");
          check_derived("derived constants after the swap", derived, derived_of(expected_commit));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected counters and log
  // ---------------------------------------------------------------------------

  longint     model_count    [NUM_SOURCE] [16];
  longint     model_sbe      [         3];
  longint     model_dbe      [         3];
  longint     model_hold_s;
  longint     model_hold_r;
  longint     model_hold_e;
  longint     model_dropped;
  longint     model_loggable;
  bit         stage_valid    [         6];
  log_entry_t stage          [         6];
  int         stage_next;
  log_entry_t model_fifo     [         $];

  function automatic longint bump(longint value, int amount);
    return (value + amount > COUNT_MAX) ? COUNT_MAX : value + amount;
  endfunction

  function automatic void model_reset();
    foreach (model_count[source, cause]) model_count[source][cause] = 0;
    foreach (model_sbe[ram]) begin
      model_sbe[ram] = 0;
      model_dbe[ram] = 0;
    end
    model_hold_s   = 0;
    model_hold_r   = 0;
    model_hold_e   = 0;
    model_dropped  = 0;
    model_loggable = 0;
    foreach (stage_valid[reporter]) stage_valid[reporter] = 1'b0;
    stage_next = 0;
    model_fifo.delete();
  endfunction

  // One cycle of the staging registers and the FIFO, as control.rst describes them
  function automatic void model_step(logic [5:0] valid, cs_err_t reports[6]);
    int drained = -1;
    if (model_fifo.size() < DEPTH) begin
      for (int offset = 0; offset < 6; offset++) begin
        int reporter = (stage_next + offset) % 6;
        if (drained < 0 && stage_valid[reporter]) drained = reporter;
      end
    end
    if (drained >= 0) begin
      model_fifo.push_back(stage[drained]);
      stage_next = (drained + 1) % 6;
    end
    for (int reporter = 0; reporter < 6; reporter++) begin
      if (valid[reporter]) begin
        cs_err_t report = reports[reporter];
        if (int'(report.source) < NUM_SOURCE && counted_cause(report.cause)) begin
          model_count[report.source][report.cause] =
              bump(model_count[report.source][report.cause], 1);
        end
        if (report.cause != ERR_NONE && report.cause != ERR_SBE) begin
          model_loggable++;
          if (stage_valid[reporter] && reporter != drained) begin
            if (stage[reporter].err.cause == report.cause
                && stage[reporter].err.source == report.source) begin
              if (stage[reporter].count < REPEAT_MAX) stage[reporter].count++;
            end else begin
              model_dropped = bump(model_dropped, 1);
            end
          end else begin
            stage_valid[reporter] = 1'b1;
            stage[reporter].err   = report;
            stage[reporter].count = 1;
          end
          continue;
        end
      end
      if (reporter == drained) stage_valid[reporter] = 1'b0;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_n === 1'b1) begin
      cs_err_t reports[6];
      for (int reporter = 0; reporter < 4; reporter++) reports[reporter] = evq_err[reporter];
      reports[4] = s_err;
      reports[5] = r_err;
      model_step({r_err_valid, s_err_valid, evq_err_valid}, reports);
      for (int ram = 0; ram < 3; ram++) begin
        if (ecc_sbe[ram]) model_sbe[ram] = bump(model_sbe[ram], 1);
        if (ecc_dbe[ram]) model_dbe[ram] = bump(model_dbe[ram], 1);
      end
      if (hold_s) model_hold_s = bump(model_hold_s, 1);
      if (hold_r) model_hold_r = bump(model_hold_r, 1);
      if (hold_e) model_hold_e = bump(model_hold_e, 1);
    end
  end

  // Error inputs, one call per cycle
  task automatic drive_errors(input logic [5:0] valid, input cs_err_t reports[6]);
    evq_err_valid = valid[3:0];
    for (int reporter = 0; reporter < 4; reporter++) evq_err[reporter] = reports[reporter];
    s_err_valid = valid[4];
    s_err = reports[4];
    r_err_valid = valid[5];
    r_err = reports[5];
    @(negedge clk_i);
  endtask

  task automatic clear_errors();
    evq_err_valid = '0;
    s_err_valid   = 1'b0;
    r_err_valid   = 1'b0;
  endtask

  // A source each reporter may name
  function automatic cs_source_e random_source(int reporter);
    case (reporter)
      4: begin
        case ($urandom_range(
            0, 2
        ))
          0: return SRC_SEND;
          1: return SRC_FB;
          default: return SRC_SLANE;
        endcase
      end
      5: return ($urandom_range(0, 1) != 0) ? SRC_RX : SRC_RLANE;
      default: return cs_source_e'(reporter);
    endcase
  endfunction

  longint unique_time = 1;

  function automatic cs_err_t random_err(int reporter, cs_cause_e cause);
    unique_time += $urandom_range(1, 1000);
    return make_err(cause, random_source(reporter), FLOW_W'($urandom()), unique_time);
  endfunction

  // ---------------------------------------------------------------------------
  // Commands and checks on the counters and the log
  // ---------------------------------------------------------------------------

  task automatic set_args(input int ctx, input int port, input int mode, input int flow,
                          input logic [37:0] rate);
    rw_shadow[REG_CMD_ARG0] = (32'(ctx) & 32'hFFF) | (32'(port & 7) << 16) | (32'(mode & 3) << 20);
    rw_shadow[REG_CMD_ARG1] = 32'(flow) & 32'h3FFF;
    rw_shadow[REG_CMD_RATE_LO] = rate[31:0];
    rw_shadow[REG_CMD_RATE_HI] = 32'(rate[37:32]);
    write_reg(REG_CMD_ARG0, rw_shadow[REG_CMD_ARG0]);
    write_reg(REG_CMD_ARG1, rw_shadow[REG_CMD_ARG1]);
    write_reg(REG_CMD_RATE_LO, rw_shadow[REG_CMD_RATE_LO]);
    write_reg(REG_CMD_RATE_HI, rw_shadow[REG_CMD_RATE_HI]);
  endtask

  task automatic wait_command(output logic [3:0] status, output logic [15:0] violations);
    logic [31:0] value;
    int polls = 0;
    do begin
      read_reg(REG_CMD_STATUS, value);
      polls++;
    end while (value[8] && polls < POLL_LIMIT);
    if (value[8]) fail("command never completed");
    status = value[3:0];
    violations = value[31:16];
  endtask

  task automatic run_command(input cs_cmd_e code, output logic [3:0] status,
                             output logic [15:0] violations);
    write_reg(REG_CMD, 32'(code));
    wait_command(status, violations);
  endtask

  task automatic expect_command(input cs_cmd_e code, input cs_cmd_status_e expected,
                                input string what);
    logic [ 3:0] status;
    logic [15:0] violations;
    run_command(code, status, violations);
    check($sformatf("status of %s", what), status, expected);
  endtask

  task automatic check_counters(input string what, input bit with_dropped = 1'b1);
    logic [31:0] value;
    for (int source = 0; source < NUM_SOURCE; source++) begin
      for (int cause = 0; cause < 16; cause++) begin
        read_reg(REG_ERR_COUNT + 12'(4 * (16 * source + cause)), value);
        check($sformatf("%s: ERR_COUNT source %0d cause %0d", what, source, cause), value,
              model_count[source][cause]);
      end
    end
    for (int ram = 0; ram < 3; ram++) begin
      read_reg(REG_SBE_SEND + 12'(4 * ram), value);
      check($sformatf("%s: SBE counter %0d", what, ram), value, model_sbe[ram]);
      read_reg(REG_DBE_SEND + 12'(4 * ram), value);
      check($sformatf("%s: DBE counter %0d", what, ram), value, model_dbe[ram]);
    end
    expect_reg(REG_HOLD_S, 32'(model_hold_s), {what, ": HOLD_S"});
    expect_reg(REG_HOLD_R, 32'(model_hold_r), {what, ": HOLD_R"});
    expect_reg(REG_HOLD_E, 32'(model_hold_e), {what, ": HOLD_E"});
    if (with_dropped) expect_reg(REG_LOG_DROPPED, 32'(model_dropped), {what, ": LOG_DROPPED"});
  endtask

  // Pops one entry and checks it against the model
  task automatic pop_and_check(input string what);
    logic [ 3:0] status;
    logic [15:0] violations;
    logic [31:0] info;
    logic [31:0] index;
    logic [31:0] t_low;
    logic [31:0] t_high;
    run_command(CMD_ERR_POP, status, violations);
    read_reg(REG_ERR_INFO, info);
    read_reg(REG_ERR_INDEX, index);
    read_reg(REG_ERR_T_LO, t_low);
    read_reg(REG_ERR_T_HI, t_high);
    if (model_fifo.size() == 0) begin
      check({what, ": status of ERR_POP on an empty log"}, status, CST_EMPTY);
      check({what, ": ERR_INFO after an empty pop"}, info, 0);
    end else begin
      log_entry_t expected = model_fifo.pop_front();
      check({what, ": status of ERR_POP"}, status, CST_OK);
      check({what, ": ERR_INFO"}, info, {
            1'b1, 7'b0, 16'(expected.count), 1'b0, 3'(expected.err.source), 4'(expected.err.cause)
            });
      check({what, ": ERR_INDEX"}, index, 32'(expected.err.index));
      check({what, ": ERR_T"}, {t_high, t_low}, expected.err.t_ns);
    end
  endtask

  task automatic drain_log(input string what);
    int entries = model_fifo.size();
    for (int slot = 0; slot < 6; slot++) entries += stage_valid[slot];
    expect_reg(REG_LOG_LEVEL, 32'(model_fifo.size()), {what, ": LOG_LEVEL"});
    repeat (entries) pop_and_check(what);
    repeat (8) @(negedge clk_i);
    if (model_fifo.size() != 0) fail($sformatf("%s: %0d entries left", what, model_fifo.size()));
    pop_and_check({what, " (empty)"});
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  function automatic void shadow_reset();
    staged_shadow = CS_PARAM_DEFAULT;
    rw_shadow[REG_IRQ_ENABLE] = 32'h0;
    rw_shadow[REG_MARK_EN] = 32'hFF;
    rw_shadow[REG_STAMP_EN] = 32'hFF;
    rw_shadow[REG_CMD_ARG0] = 32'h0;
    rw_shadow[REG_CMD_ARG1] = 32'h0;
    rw_shadow[REG_CMD_RATE_LO] = 32'h0;
    rw_shadow[REG_CMD_RATE_HI] = 32'h0;
  endfunction

  // No ready and no request while the reset is asserted
  always @(posedge clk_i) begin
    if (rst_n === 1'b0) begin
      if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0) fail("AXI ready in reset");
      if (bvalid !== 1'b0 || rvalid !== 1'b0) fail("AXI response in reset");
      if (cmd_valid !== 1'b0 || quiesce_req !== 1'b0) fail("lane request in reset");
      if (irq !== 1'b0) fail("interrupt in reset");
    end
  end

  task automatic start_reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    reset_epoch++;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    cmd_accept = 1'b0;
    s_done_valid = 1'b0;
    r_done_valid = 1'b0;
    quiesce_ack = 1'b0;
    hold_dones = 1'b0;
    clear_errors();
    ecc_sbe = '0;
    ecc_dbe = '0;
    hold_s  = 1'b0;
    hold_r  = 1'b0;
    hold_e  = 1'b0;
    starved_s = 1'b0;
    starved_r = 1'b0;
    model_reset();
    shadow_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values(input bit init_is_done);
    logic [31:0] value;
    check_set("params_o after reset", params, CS_PARAM_DEFAULT);
    check_derived("derived_o after reset", derived, derived_of(CS_PARAM_DEFAULT));
    check("mark_en_o after reset", mark_en, 8'hFF);
    check("stamp_en_o after reset", stamp_en, 8'hFF);
    check("irq_o after reset", irq, 1'b0);
    // The checker's result register must start clear, though the sequencer
    // only latches it once a check has run.
    check("checker result after reset", u_dut.u_param.violations_o, 16'h0);
    expect_reg(REG_ID, 32'h4343_0100, "ID");
    expect_reg(REG_ID | 12'h3, 32'h4343_0100, "ID, unaligned");
    expect_reg(REG_STATUS, 32'(init_is_done), "STATUS");
    for (int offset = 12'h008; offset <= 12'h0B0; offset += 4) begin
      access_e access = access_of(12'(offset));
      if (access == ACCESS_NONE) continue;
      read_reg(12'(offset), value);
      if (offset == REG_MARK_EN || offset == REG_STAMP_EN) begin
        check($sformatf("reset value of 0x%03h", offset), value, 32'hFF);
      end else begin
        check($sformatf("reset value of 0x%03h", offset), value, 32'h0);
      end
    end
    for (int index = 0; index < 32; index++) begin
      expect_reg(REG_STAGED + 12'(4 * index), param_word(CS_PARAM_DEFAULT, index), "staged reset");
      expect_reg(REG_ACTIVE + 12'(4 * index), param_word(CS_PARAM_DEFAULT, index), "active reset");
    end
    check_counters("reset");
  endtask

  task automatic test_init_hold();
    logic [ 3:0] status;
    logic [15:0] violations;
    int          requests_before = requests;
    set_args(1, 0, 0, 0, '0);
    write_reg(REG_CMD, 32'(CMD_CTX_CLOSE));
    idle(20);
    if (requests != requests_before) fail("command reached the lanes before init done");
    expect_reg(REG_STATUS, 32'h2, "STATUS while a command waits for init done");
    expect_reg(REG_CMD_STATUS, 32'h100, "CMD_STATUS while held");
    init_done = 1'b1;
    wait_command(status, violations);
    check("status of a command held for init done", status, CST_OK);
    check("requests after init done", requests, requests_before + 1);
    check("held command op", seen_s.op, SOP_CLOSE);
    expect_reg(REG_STATUS, 32'h1, "STATUS after init done");
  endtask

  task automatic test_register_access();
    logic [11:0] rw_registers[7] = '{
        REG_IRQ_ENABLE,
        REG_MARK_EN,
        REG_STAMP_EN,
        REG_CMD_ARG0,
        REG_CMD_ARG1,
        REG_CMD_RATE_LO,
        REG_CMD_RATE_HI
    };
    logic [11:0] ro_registers[8] = '{
        REG_ID,
        REG_STATUS,
        REG_CMD_STATUS,
        REG_RES_R_LO,
        REG_LOG_LEVEL,
        REG_HOLD_S,
        REG_ACTIVE + 12'h10,
        REG_ERR_COUNT + 12'h4
    };
    logic [31:0] value_before;

    // Read-write registers with byte strobes
    repeat (6) begin
      foreach (rw_registers[slot]) begin
        logic [11:0] offset = rw_registers[slot];
        logic [31:0] data = $urandom();
        logic [ 3:0] strb = 4'($urandom());
        logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        write_reg(offset, data, strb);
        rw_shadow[offset] = ((rw_shadow[offset] & ~bytes) | (data & bytes)) & rw_mask(offset);
        expect_reg(offset, rw_shadow[offset], "after a strobed write");
      end
      check("mark_en_o", mark_en, rw_shadow[REG_MARK_EN][7:0]);
      check("stamp_en_o", stamp_en, rw_shadow[REG_STAMP_EN][7:0]);
    end

    // Staged parameter words with byte strobes, the active set untouched
    repeat (2) begin
      for (int index = 0; index < 32; index++) begin
        logic [31:0] data = $urandom();
        logic [3:0] strb = 4'($urandom());
        logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        logic [31:0] expected = ((param_word(
            staged_shadow, index
        ) & ~bytes) | (data & bytes)) & param_mask(
            index
        );
        write_reg(REG_STAGED + 12'(4 * index), data, strb);
        for (int field = 0; field < NUM_FIELDS; field++) begin
          logic [63:0] value = get_field(staged_shadow, field);
          if (FIELD_WIDTH[field] > 32) begin
            if (FIELD_WORD[field] == index) value[31:0] = expected;
            if (FIELD_WORD[field] + 1 == index) value[63:32] = expected;
          end else if (FIELD_WORD[field] == index) begin
            value = 64'((expected >> FIELD_LSB[field]) & width_mask(FIELD_WIDTH[field]));
          end
          set_field(staged_shadow, field, value);
        end
        expect_reg(REG_STAGED + 12'(4 * index), expected, "staged word after a strobed write");
      end
    end
    check_set("params_o after staged writes", params, CS_PARAM_DEFAULT);
    for (int index = 0; index < 32; index++) begin
      expect_reg(REG_ACTIVE + 12'(4 * index), param_word(CS_PARAM_DEFAULT, index),
                 "active word after staged writes");
    end

    // Read-only registers ignore writes
    foreach (ro_registers[slot]) begin
      read_reg(ro_registers[slot], value_before);
      write_reg(ro_registers[slot], $urandom());
      expect_reg(ro_registers[slot], value_before, "after a write to a read-only register");
    end
    write_reg(REG_CMD, 32'h0, 4'h0);
    expect_reg(REG_CMD, 32'h0, "CMD reads as zero");
    expect_reg(REG_CMD_STATUS, 32'h0, "CMD_STATUS after a CMD write without byte 0");
  endtask

  task automatic check_rw_shadow(input string what);
    foreach (rw_shadow[offset]) expect_reg(offset, rw_shadow[offset], what);
    for (int index = 0; index < 32; index++) begin
      expect_reg(REG_STAGED + 12'(4 * index), param_word(staged_shadow, index), what);
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[18] = '{
        12'h018,
        12'h01C,
        12'h038,
        12'h03C,
        12'h06C,
        12'h088,
        12'h08C,
        12'h0B4,
        12'h100,
        12'h1FC,
        12'h280,
        12'h2FC,
        12'h380,
        12'h3FC,
        12'h580,
        12'h5FC,
        12'h600,
        12'hFFC
    };
    logic [11:0] offsets[$];
    foreach (holes[slot]) offsets.push_back(holes[slot]);
    while (offsets.size() < 30) begin
      logic [11:0] offset = 12'($urandom());
      if (access_of(offset) == ACCESS_NONE) offsets.push_back(offset);
    end
    foreach (offsets[slot]) begin
      logic [31:0] data;
      read_reg(offsets[slot], data, SLVERR);
      check($sformatf("RDATA of unmapped 0x%03h", offsets[slot]), data, 0);
      write_reg(offsets[slot], $urandom(), 4'hF, SLVERR);
    end
    check_rw_shadow("after writes to unmapped addresses");
  endtask

  // Context commands with random arguments and lane replies
  task automatic test_commands();
    logic [31:0] res_before[11];
    repeat (32) begin
      cs_cmd_e               code;
      int                    ctx = $urandom_range(0, CFG.num_ctx - 1);
      int                    flow = $urandom_range(0, CFG.num_flow - 1);
      int                    port = $urandom_range(0, CFG.num_port - 1);
      int                    mode = $urandom_range(0, 2);
      logic           [37:0] rate = {$urandom(), $urandom()};
      logic           [ 3:0] status;
      logic           [15:0] violations;
      int                    requests_before = requests;
      bit                    both;
      cs_cmd_status_e        expected;
      case ($urandom_range(
          0, 3
      ))
        0: code = CMD_CTX_OPEN;
        1: code = CMD_CTX_CLOSE;
        2: code = CMD_FLOW_JOIN;
        default: code = CMD_CTX_READ;
      endcase
      s_reply = ($urandom_range(0, 3) == 0) ? CST_NOT_OPEN : CST_OK;
      r_reply = ($urandom_range(0, 3) == 0) ? CST_NOT_OPEN : CST_OK;
      accept_delay_max = $urandom_range(0, 6);
      done_delay_max = $urandom_range(1, 30);
      both = code != CMD_FLOW_JOIN;
      set_args(ctx, port, mode, flow, rate);
      for (int slot = 0; slot < 11; slot++)
      read_reg(REG_RES_R_LO + 12'(4 * slot), res_before[slot]);
      run_command(code, status, violations);
      expected = (s_reply != CST_OK) ? s_reply : (both ? r_reply : CST_OK);
      check($sformatf("status of command %0d", code), status, expected);
      check("lane requests per command", requests, requests_before + 1);
      check("cmd_s_en", seen_s_en, 1'b1);
      check("cmd_r_en", seen_r_en, both);
      check("S request ctx", seen_s.ctx, ctx);
      check("S request t_ns", seen_s.t_ns, 0);
      case (code)
        CMD_CTX_OPEN: begin
          check("S op of CTX_OPEN", seen_s.op, SOP_OPEN);
          check("R op of CTX_OPEN", seen_r.op, ROP_OPEN);
          check("CTX_OPEN mode", seen_s.mode, mode);
          check("CTX_OPEN port", seen_s.port, port);
          check("CTX_OPEN rate", seen_s.rate, rate);
        end
        CMD_CTX_CLOSE: begin
          check("S op of CTX_CLOSE", seen_s.op, SOP_CLOSE);
          check("R op of CTX_CLOSE", seen_r.op, ROP_CLOSE);
        end
        CMD_FLOW_JOIN: begin
          check("S op of FLOW_JOIN", seen_s.op, SOP_JOIN);
          check("FLOW_JOIN flow", seen_s.flow, flow);
        end
        default: begin
          check("S op of CTX_READ", seen_s.op, SOP_READ);
          check("R op of CTX_READ", seen_r.op, ROP_READ);
        end
      endcase
      if (both) check("R request ctx", seen_r.ctx, ctx);
      if (code == CMD_CTX_READ) begin
        expect_reg(REG_RES_R_LO, sent_s.r[31:0], "RES_R_LO");
        expect_reg(REG_RES_R_HI, 32'(sent_s.r[53:32]), "RES_R_HI");
        expect_reg(REG_RES_ECE, {sent_s.regime, 1'b0, sent_r.rx_ece, 3'b0, sent_s.tx_ece},
                   "RES_ECE");
        expect_reg(REG_RES_AGE_FB_LO, sent_s.age_fb[31:0], "RES_AGE_FB_LO");
        expect_reg(REG_RES_AGE_FB_LO + 12'h4, sent_s.age_fb[63:32], "RES_AGE_FB_HI");
        expect_reg(REG_RES_AGE_FB_LO + 12'h8, sent_s.age_loc[31:0], "RES_AGE_LOC_LO");
        expect_reg(REG_RES_AGE_FB_LO + 12'hC, sent_s.age_loc[63:32], "RES_AGE_LOC_HI");
        expect_reg(REG_RES_AGE_FB_LO + 12'h10, sent_s.age_cap[31:0], "RES_AGE_CAP_LO");
        expect_reg(REG_RES_AGE_FB_LO + 12'h14, sent_s.age_cap[63:32], "RES_AGE_CAP_HI");
        expect_reg(REG_RES_AGE_FB_LO + 12'h18, sent_s.age_ctrl[31:0], "RES_AGE_CTRL_LO");
        expect_reg(REG_RES_AGE_FB_LO + 12'h1C, sent_s.age_ctrl[63:32], "RES_AGE_CTRL_HI");
      end else begin
        for (int slot = 0; slot < 11; slot++) begin
          expect_reg(REG_RES_R_LO + 12'(4 * slot), res_before[slot], "RES unchanged");
        end
      end
    end
    s_reply = CST_OK;
    r_reply = CST_OK;
    accept_delay_max = 3;
    done_delay_max = 12;
  endtask

  task automatic test_bad_commands();
    int requests_before = requests;
    for (int code = 0; code < 16; code++) begin
      if (code >= 1 && code <= 6) continue;
      expect_command(cs_cmd_e'(code), CST_BAD_CMD, $sformatf("code %0d", code));
    end
    if (CFG.num_ctx < 4096) begin
      set_args(CFG.num_ctx, 0, 1, 0, '0);
      expect_command(CMD_CTX_OPEN, CST_BAD_INDEX, "CTX_OPEN at num_ctx");
      expect_command(CMD_CTX_CLOSE, CST_BAD_INDEX, "CTX_CLOSE at num_ctx");
      expect_command(CMD_CTX_READ, CST_BAD_INDEX, "CTX_READ at num_ctx");
      expect_command(CMD_FLOW_JOIN, CST_BAD_INDEX, "FLOW_JOIN at num_ctx");
      set_args(4095, 0, 3, 0, '0);
      expect_command(CMD_CTX_OPEN, CST_BAD_INDEX, "CTX_OPEN with ctx and mode bad");
    end
    if (CFG.num_flow < 16384) begin
      set_args(0, 0, 1, CFG.num_flow, '0);
      expect_command(CMD_FLOW_JOIN, CST_BAD_INDEX, "FLOW_JOIN at num_flow");
      set_args(0, 0, 1, 16383, '0);
      expect_command(CMD_FLOW_JOIN, CST_BAD_INDEX, "FLOW_JOIN at the largest flow");
    end
    if (CFG.num_port < 8) begin
      set_args(0, CFG.num_port, 1, 0, '0);
      expect_command(CMD_CTX_OPEN, CST_BAD_INDEX, "CTX_OPEN at num_port");
      set_args(0, 7, 3, 0, '0);
      expect_command(CMD_CTX_OPEN, CST_BAD_INDEX, "CTX_OPEN with port and mode bad");
    end
    set_args(0, 0, 3, 0, '0);
    expect_command(CMD_CTX_OPEN, CST_BAD_MODE, "CTX_OPEN mode 3");
    check("lane requests of refused commands", requests, requests_before);

    // The last valid index of each kind reaches the lanes
    set_args(CFG.num_ctx - 1, CFG.num_port - 1, 2, CFG.num_flow - 1, '1);
    expect_command(CMD_CTX_OPEN, CST_OK, "CTX_OPEN at the last ctx and port");
    check("CTX_OPEN at the last ctx", seen_s.ctx, CFG.num_ctx - 1);
    expect_command(CMD_FLOW_JOIN, CST_OK, "FLOW_JOIN at the last flow");
    check("FLOW_JOIN at the last flow", seen_s.flow, CFG.num_flow - 1);
    check("lane requests of valid commands", requests, requests_before + 2);
  endtask

  task automatic test_busy_and_overrun();
    logic [ 3:0] status;
    logic [15:0] violations;
    int          requests_before = requests;
    hold_dones = 1'b1;
    set_args(2, 1, 1, 3, '0);
    write_reg(REG_CMD, 32'(CMD_CTX_READ));
    while (requests == requests_before) @(negedge clk_i);
    expect_reg(REG_CMD_STATUS, 32'h100, "CMD_STATUS while busy");
    expect_reg(REG_STATUS, 32'h3, "STATUS while busy");
    write_reg(REG_CMD, 32'(CMD_CTX_CLOSE));
    expect_reg(REG_STATUS, 32'h43, "STATUS after an overrun");
    idle(30);
    check("requests after an overrun", requests, requests_before + 1);
    hold_dones = 1'b0;
    wait_command(status, violations);
    check("status of the command that was overrun", status, CST_OK);
    check("op of the command that was overrun", seen_s.op, SOP_READ);
    expect_reg(REG_STATUS, 32'h41, "STATUS keeps the overrun after completion");
    write_reg(REG_CMD, 32'(CMD_CTX_OPEN), 4'hE);
    expect_reg(REG_STATUS, 32'h41, "STATUS after a CMD write without byte 0");
    check("requests after a CMD write without byte 0", requests, requests_before + 1);
    expect_command(CMD_CTX_CLOSE, CST_OK, "CTX_CLOSE after an overrun");
    expect_reg(REG_STATUS, 32'h1, "STATUS after the next command");
  endtask

  // Writes every staged word of a set
  task automatic write_staged(input cs_param_t set);
    for (int index = 0; index < 32; index++) begin
      if (param_word(set, index) != param_word(staged_shadow, index)) begin
        write_reg(REG_STAGED + 12'(4 * index), param_word(set, index));
      end
    end
    staged_shadow = set;
  endtask

  // PARAM_LOAD of one set against the expected relations and constants
  task automatic param_load(input cs_param_t set, input string what);
    logic        [ 3:0] status;
    logic        [15:0] violations;
    logic        [15:0] expected = tb_cs_csr_pkg::violations(set);
    cs_param_t          active_before = params;
    cs_derived_t        derived_before = derived;
    int                 quiesces_before = quiesces;
    write_staged(set);
    expected_commit = set;
    write_reg(REG_CMD, 32'(CMD_PARAM_LOAD));
    wait_command(status, violations);
    check({what, ": PARAM_LOAD violations"}, violations, expected);
    if (expected == '0) begin
      check({what, ": PARAM_LOAD status"}, status, CST_OK);
      check({what, ": quiesces"}, quiesces, quiesces_before + 1);
      check({what, ": check time"}, quiesce_rise_cycle - last_b_cycle, CHECK_CYCLES);
      check_set({what, ": active set"}, params, set);
      check_derived({what, ": derived constants"}, derived, derived_of(set));
      for (int index = 0; index < 32; index++) begin
        expect_reg(REG_ACTIVE + 12'(4 * index), param_word(set, index), {what, ": active word"});
      end
    end else begin
      check({what, ": PARAM_LOAD status"}, status, CST_PARAM);
      check({what, ": quiesces"}, quiesces, quiesces_before);
      check_set({what, ": active set kept"}, params, active_before);
      check_derived({what, ": derived constants kept"}, derived, derived_before);
    end
  endtask

  task automatic test_param_directed();
    cs_param_t base = CS_PARAM_DEFAULT;
    cs_param_t set;
    int        bits                    [$];
    param_load(base, "default set");

    // One relation broken at a time
    for (int relation = 0; relation < 21; relation++) begin
      int bit_index;
      set = base;
      case (relation)
        0: begin
          set.mtu   = 9000;
          bit_index = 0;
        end
        1: begin
          set.w_max = 33'd1 << 30;
          bit_index = 1;
        end
        2: begin
          set.bucket = set.idle_cap;
          bit_index  = 2;
        end
        3: begin
          set.bucket = set.ctrl_interval;
          bit_index  = 2;
        end
        4: begin
          set.r_seed = 38'd4096;
          bit_index  = 3;
        end
        5: begin
          set.r_min_ceil = set.r_max;
          bit_index = 4;
        end
        6: begin
          set.q_shift = 4'd9;
          bit_index   = 8;
        end
        7: begin
          set.ctrl_interval = 32'd999999;
          bit_index = 9;
        end
        8: begin
          set.w_min = '0;
          bit_index = 10;
        end
        9: begin
          set.w_max = (33'd1 << 32) + 33'd1;
          bit_index = 10;
        end
        10: begin
          set.w_init = set.w_max + 33'd1;
          bit_index  = 10;
        end
        11: begin
          set.r_max = (38'd1 << 37) + 38'd1;
          bit_index = 11;
        end
        12: begin
          set.m_shift = 4'd4;
          bit_index   = 12;
        end
        13: begin
          set.m_shift = 4'd14;
          bit_index   = 12;
        end
        14: begin
          set.t_ss  = (36'd1 << 18) - 36'd1;
          bit_index = 13;
        end
        15: begin
          set.t_probe = (36'd1 << 18) - 36'd1;
          bit_index   = 13;
        end
        16: begin
          set.est_pkts = '0;
          bit_index = 14;
        end
        17: begin
          set.fold_spacing = '0;
          bit_index = 14;
        end
        18: begin
          set.b_target = '0;
          bit_index = 14;
        end
        19: begin
          set.r_min_ceil = set.r_min_def - 38'd1;
          bit_index = 5;
        end
        default: begin
          // Gap horizon exactly one packet's service time
          set.w_min = 33'd1 << 19;
          set.w_init = 33'd1000000;
          set.gap_shift = '0;
          set.r_min_def = 38'd1500000;
          set.r_seed = 38'd1 << 21;
          bit_index = 0;
        end
      endcase
      if (tb_cs_csr_pkg::violations(set) != 16'(1) << bit_index) begin
        fail($sformatf("directed set %0d breaks more than relation %0d", relation, bit_index));
      end
      param_load(set, $sformatf("directed violation %0d", relation));
    end

    // Limits that pass
    for (int limit = 0; limit < 13; limit++) begin
      set = base;
      case (limit)
        0:  set.t_ss = 36'd1 << 18;
        1:  set.t_probe = 36'd1 << 18;
        2: begin
          set.w_max  = 33'd1 << 32;
          set.w_init = set.w_max;
        end
        3: begin
          set.r_max  = 38'd1 << 37;
          set.r_seed = set.r_min_def;
        end
        4: begin
          set.ctrl_interval = 32'd1000000;
          set.q_shift = 4'd8;
        end
        5:  set.m_shift = 4'd5;
        6: begin
          set.m_shift = 4'd13;
          set.est_pkts = 8'd1;
          set.fold_spacing = 32'd1;
        end
        7: begin
          set.w_min = 33'd1 << 19;
          set.w_init = 33'd1000000;
          set.gap_shift = '0;
          set.r_min_def = 38'd1500001;
          set.r_seed = 38'd1 << 21;
        end
        8: begin
          // Floor-rate target window exactly at the ceiling
          set.w_max = 33'd1000000000;
          set.b_target = 20'd8192;
        end
        9:  set.w_min = set.w_init;
        10: set.w_min = 33'd1;
        11: set.r_min_ceil = set.r_min_def;
        default: begin
          set.w_max = 33'd1000000000;
          set.b_target = 20'd8193;
        end
      endcase
      param_load(set, $sformatf("limit %0d", limit));
    end
    // Sets that break several relations at once
    set = base;
    set.r_min_def = '0;
    param_load(set, "zero floor");
    set = base;
    set.t_ss = '0;
    set.t_probe = '0;
    set.q_shift = 4'hF;
    set.m_shift = 4'h0;
    param_load(set, "zero time constants");
    set = base;
    set.ctrl_interval = '1;
    set.w_init = '1;
    set.est_pkts = '0;
    param_load(set, "fields at their maximum");
    // A floor above r_max breaks its own clamp and one of the floor ceiling's
    set = base;
    set.r_max = 38'd1 << 20;
    set.r_min_ceil = 38'd1 << 19;
    set.r_min_def = set.r_max + 38'd1;
    set.r_seed = set.r_min_def;
    if (tb_cs_csr_pkg::violations(set) != 16'h0060) fail("floor above r_max: wrong relations");
    param_load(set, "floor above r_max and the ceiling");
    set.r_min_ceil = 38'd1 << 37;
    set.r_max = 38'd1 << 36;
    set.r_min_def = set.r_max + 38'd1;
    set.r_seed = set.r_min_def;
    if (tb_cs_csr_pkg::violations(set) != 16'h0050) fail("floor above r_max: wrong relations");
    param_load(set, "floor above r_max, under the ceiling");
    param_load(base, "default set again");
  endtask

  task automatic test_param_random();
    repeat (24) begin
      cs_param_t set = random_valid_set();
      if ($urandom_range(0, 1) != 0) begin
        int field = $urandom_range(0, NUM_FIELDS - 1);
        set_field(set, field, {$urandom(), $urandom()} & width_mask(FIELD_WIDTH[field]));
      end
      quiesce_delay_max = $urandom_range(0, 40);
      param_load(set, "random set");
    end
    quiesce_delay_max = 6;
    param_load(CS_PARAM_DEFAULT, "default set after random sets");
  endtask

  // The staged set is frozen from the PARAM_LOAD write until the command ends
  task automatic test_param_lock();
    cs_param_t set = random_valid_set();
    logic [3:0] status;
    logic [15:0] violations;
    write_staged(set);
    expected_commit   = set;
    quiesce_delay_min = 60;
    quiesce_delay_max = 60;
    write_reg(REG_CMD, 32'(CMD_PARAM_LOAD));
    write_reg(REG_STAGED + 12'h04, 32'h1234, 4'hF, SLVERR);
    expect_reg(REG_STATUS, 32'h7, "STATUS during a parameter load");
    while (quiesce_req !== 1'b1) @(negedge clk_i);
    write_reg(REG_STAGED + 12'h7C, 32'h5678, 4'hF, SLVERR);
    expect_reg(REG_STATUS, 32'h7, "STATUS during the quiesce");
    wait_command(status, violations);
    check("status of a locked PARAM_LOAD", status, CST_OK);
    check_set("active set after a locked PARAM_LOAD", params, set);
    expect_reg(REG_STAGED + 12'h04, param_word(set, 1), "staged word kept during the load");
    expect_reg(REG_STAGED + 12'h7C, param_word(set, 31), "staged word kept during the load");
    expect_reg(REG_STATUS, 32'h1, "STATUS after a parameter load");
    quiesce_delay_min = 0;
    quiesce_delay_max = 6;
    param_load(CS_PARAM_DEFAULT, "default set after the lock test");
  endtask

  // Six reports in one cycle, then every entry popped in round-robin order
  task automatic test_log_six();
    cs_err_t reports[6];
    reports[0] = random_err(0, ERR_REGRESS);
    reports[1] = random_err(1, ERR_ECE_RANGE);
    reports[2] = random_err(2, ERR_RANGE);
    reports[3] = random_err(3, ERR_REGRESS);
    reports[4] = make_err(ERR_DBE, SRC_SLANE, 14'h123, 64'hFEDC_BA98_7654_3210);
    reports[5] = random_err(5, ERR_CLOSED);
    write_reg(REG_IRQ_STATUS, 32'h7);
    @(negedge clk_i);
    drive_errors(6'b111111, reports);
    clear_errors();
    idle(12);
    expect_reg(REG_LOG_LEVEL, 32'd6 < DEPTH ? 32'd6 : 32'(DEPTH), "LOG_LEVEL after six reports");
    expect_reg(REG_STATUS, 32'h9, "STATUS with the log not empty");
    check_counters("six reports");
    drain_log("six reports");
  endtask

  // Runs of one cause merge while they wait; a full FIFO holds the staging
  // registers, which go on merging, and other causes are dropped
  task automatic test_log_merge_and_full();
    cs_err_t   reports[6];
    cs_cause_e causes [3] = '{ERR_REGRESS, ERR_RANGE, ERR_CLOSED};

    // All six report every cycle for four cycles, each with one cause
    @(negedge clk_i);
    for (int step = 0; step < 4; step++) begin
      for (int reporter = 0; reporter < 6; reporter++) begin
        reports[reporter] = make_err(
            ERR_RANGE,
            cs_source_e'((reporter < 4) ? reporter : (reporter == 4) ? 4 : 5),
            14'(reporter),
            64'(step)
        );
      end
      drive_errors(6'b111111, reports);
    end
    clear_errors();
    idle(12);
    check_counters("merged runs");
    drain_log("merged runs");

    // Fill the FIFO, one reporter at a time with alternating causes
    @(negedge clk_i);
    for (int entry = 0; entry < DEPTH + 6; entry++) begin
      int reporter = entry % 6;
      reports[reporter] = random_err(reporter, causes[entry%3]);
      drive_errors(6'(1) << reporter, reports);
      clear_errors();
      idle(2);
    end
    idle(10);
    expect_reg(REG_LOG_LEVEL, 32'(DEPTH), "LOG_LEVEL of a full log");

    // Flood: repeats merge in the held staging registers, other causes drop
    for (int step = 0; step < 200; step++) begin
      logic [5:0] valid = 6'($urandom());
      for (int reporter = 0; reporter < 6; reporter++) begin
        if (stage_valid[reporter] && $urandom_range(0, 4) != 0) begin
          reports[reporter] = stage[reporter].err;
          reports[reporter].t_ns = unique_time++;
        end else begin
          reports[reporter] = random_err(reporter, causes[$urandom_range(0, 2)]);
        end
      end
      drive_errors(valid, reports);
    end
    clear_errors();
    idle(10);
    if (model_dropped == 0) fail("flood on a full log dropped nothing");
    expect_reg(REG_LOG_LEVEL, 32'(DEPTH), "LOG_LEVEL after the flood");
    check_counters("flood on a full log");
    drain_log("flood on a full log");
  endtask

  // One staging register held by a full FIFO takes more than 65,535 repeats
  task automatic test_repeat_saturation();
    cs_err_t reports[6];
    cs_err_t first;
    @(negedge clk_i);
    for (int entry = 0; entry < DEPTH; entry++) begin
      reports[0] = random_err(0, (entry % 2 != 0) ? ERR_REGRESS : ERR_RANGE);
      drive_errors(6'b000001, reports);
      clear_errors();
      idle(2);
    end
    idle(10);
    first = random_err(2, ERR_REGRESS);
    reports[2] = first;
    for (int step = 0; step < REPEAT_MAX + 5; step++) begin
      drive_errors(6'b000100, reports);
      reports[2].t_ns = reports[2].t_ns + 1;
    end
    clear_errors();
    idle(10);
    check("staged repeat count in the model", stage[2].count, REPEAT_MAX);
    check_counters("repeat saturation");
    drain_log("repeat saturation");
  endtask

  // Random reports from every reporter, including causes that are not logged
  task automatic test_log_random();
    cs_cause_e causes [6] = '{ERR_REGRESS, ERR_CLOSED, ERR_RANGE, ERR_SBE, ERR_NONE, ERR_DBE};
    cs_err_t   reports[6];
    @(negedge clk_i);
    repeat (300) begin
      logic [5:0] valid;
      for (int reporter = 0; reporter < 6; reporter++) begin
        valid[reporter]   = $urandom_range(0, 99) < 30;
        reports[reporter] = random_err(reporter, causes[$urandom_range(0, 5)]);
      end
      ecc_sbe = 3'($urandom()) & {3{$urandom_range(0, 3) == 0}};
      ecc_dbe = 3'($urandom()) & {3{$urandom_range(0, 7) == 0}};
      hold_s  = $urandom_range(0, 1);
      hold_r  = $urandom_range(0, 2) == 0;
      hold_e  = $urandom_range(0, 3) == 0;
      drive_errors(valid, reports);
    end
    clear_errors();
    ecc_sbe = '0;
    ecc_dbe = '0;
    hold_s  = 1'b0;
    hold_r  = 1'b0;
    hold_e  = 1'b0;
    idle(10);
    check_counters("random reports");
    drain_log("random reports");
  endtask

  // Pops while reports arrive: every logged error ends in exactly one popped
  // entry or in LOG_DROPPED, and no entry shows twice
  task automatic test_log_concurrent_pop();
    cs_err_t reports[6];
    cs_cause_e causes[3] = '{ERR_REGRESS, ERR_RANGE, ERR_ECE_RANGE};
    longint loggable_before = model_loggable;
    longint dropped_before = model_dropped;
    longint counted = 0;
    longint seen_times[longint];
    logic [31:0] info;
    logic [31:0] t_low;
    logic [31:0] t_high;
    logic [31:0] dropped;
    logic [3:0] status;
    logic [15:0] violations;
    bit flooding = 1'b1;
    fork
      begin
        @(negedge clk_i);
        repeat (400) begin
          logic [5:0] valid;
          for (int reporter = 0; reporter < 6; reporter++) begin
            valid[reporter]   = $urandom_range(0, 99) < 20;
            reports[reporter] = random_err(reporter, causes[$urandom_range(0, 2)]);
          end
          drive_errors(valid, reports);
        end
        clear_errors();
        idle(12);
        flooding = 1'b0;
      end
      begin
        do begin
          run_command(CMD_ERR_POP, status, violations);
          if (status == CST_OK) begin
            read_reg(REG_ERR_INFO, info);
            read_reg(REG_ERR_T_LO, t_low);
            read_reg(REG_ERR_T_HI, t_high);
            counted += info[23:8];
            if (seen_times.exists({t_high, t_low})) fail("log entry shown twice");
            seen_times[{t_high, t_low}] = 1;
          end
        end while (flooding || status == CST_OK);
      end
    join

    // Entries still staged when the FIFO read empty
    idle(10);
    do begin
      run_command(CMD_ERR_POP, status, violations);
      if (status == CST_OK) begin
        read_reg(REG_ERR_INFO, info);
        read_reg(REG_ERR_T_LO, t_low);
        read_reg(REG_ERR_T_HI, t_high);
        counted += info[23:8];
        if (seen_times.exists({t_high, t_low})) fail("log entry shown twice");
        seen_times[{t_high, t_low}] = 1;
      end
    end while (status == CST_OK);
    read_reg(REG_LOG_DROPPED, dropped);
    check("logged errors popped or dropped", counted + (dropped - dropped_before),
          model_loggable - loggable_before);
    check_counters("concurrent pops", 1'b0);
  endtask

  // Hierarchical deposits put counters just below saturation. They stand in
  // for 2^32 events, which no simulation can run.
  task automatic test_counter_saturation();
    cs_err_t reports[6];
    @(negedge clk_i);
    u_dut.u_stats.g_source[0].g_cause[1].g_counted.u_counter.count_q = 32'hFFFF_FFFD;
    model_count[0][1] = 64'hFFFF_FFFD;
    u_dut.u_stats.g_ram[0].u_sbe.count_q = 32'hFFFF_FFFF;
    model_sbe[0] = COUNT_MAX;
    u_dut.u_stats.u_hold_s.count_q = 32'hFFFF_FFFE;
    model_hold_s = 64'hFFFF_FFFE;
    u_dut.u_log.u_dropped.count_q = 32'hFFFF_FFFE;
    model_dropped = 64'hFFFF_FFFE;
    @(negedge clk_i);

    // Two reporters bump one counter in one cycle, then one more
    reports[0] = random_err(0, ERR_REGRESS);
    reports[4] = make_err(ERR_REGRESS, SRC_SEND, 14'd7, unique_time++);
    drive_errors(6'b010001, reports);
    reports[0] = random_err(0, ERR_REGRESS);
    drive_errors(6'b000001, reports);
    clear_errors();

    // Three drops in one cycle
    idle(3);
    for (int reporter = 1; reporter < 4; reporter++)
      reports[reporter] = random_err(reporter, ERR_RANGE);
    drive_errors(6'b001110, reports);
    for (int reporter = 1; reporter < 4; reporter++)
      reports[reporter] = random_err(reporter, ERR_REGRESS);
    drive_errors(6'b001110, reports);
    clear_errors();
    ecc_sbe = 3'b001;
    hold_s  = 1'b1;
    idle(3);
    ecc_sbe = '0;
    hold_s  = 1'b0;
    idle(6);
    check_counters("saturation");
    drain_log("saturation");
  endtask

  // STATUS[8:7] follow the two starvation inputs, one register late
  task automatic test_scrub_starved();
    for (int pattern = 1; pattern < 4; pattern++) begin
      starved_s = pattern[0];
      starved_r = pattern[1];
      idle(2);
      expect_reg(REG_STATUS, 32'h1 | (32'(pattern) << 7), "STATUS with a lane starved");
    end
    starved_s = 1'b0;
    starved_r = 1'b0;
    idle(2);
    expect_reg(REG_STATUS, 32'h1, "STATUS once the lanes scrub again");
  endtask

  task automatic test_irq();
    cs_err_t reports[6];
    expect_reg(REG_IRQ_STATUS, 32'h7, "IRQ_STATUS after the log tests");
    write_reg(REG_IRQ_STATUS, 32'h7, 4'h0);
    expect_reg(REG_IRQ_STATUS, 32'h7, "IRQ_STATUS after a clear without byte 0");
    write_reg(REG_IRQ_STATUS, 32'h2);
    expect_reg(REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after clearing bit 1");
    expect_reg(REG_STATUS, 32'h21, "STATUS mirrors IRQ_STATUS bits 1 and 2");
    write_reg(REG_IRQ_STATUS, 32'h7);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing all");
    write_reg(REG_IRQ_ENABLE, 32'h7);
    rw_shadow[REG_IRQ_ENABLE] = 32'h7;
    check("irq_o with nothing pending", irq, 1'b0);

    // Log becomes not empty
    @(negedge clk_i);
    reports[1] = random_err(1, ERR_ECE_RANGE);
    drive_errors(6'b000010, reports);
    clear_errors();
    idle(6);
    check("irq_o on a filled log", irq, 1'b1);
    expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS on a filled log");
    write_reg(REG_IRQ_STATUS, 32'h1);
    check("irq_o after the clear", irq, 1'b0);
    @(negedge clk_i);
    reports[1] = random_err(1, ERR_REGRESS);
    drive_errors(6'b000010, reports);
    clear_errors();
    idle(6);
    expect_reg(REG_IRQ_STATUS, 32'h0, "a second entry does not set bit 0");
    drain_log("interrupt entries");

    // Dropped entry, with only bit 1 enabled
    write_reg(REG_IRQ_ENABLE, 32'h2);
    rw_shadow[REG_IRQ_ENABLE] = 32'h2;
    write_reg(REG_IRQ_STATUS, 32'h7);
    @(negedge clk_i);
    for (int reporter = 0; reporter < 6; reporter++)
      reports[reporter] = random_err(reporter, ERR_REGRESS);
    drive_errors(6'b111111, reports);
    for (int reporter = 0; reporter < 6; reporter++)
      reports[reporter] = random_err(reporter, ERR_RANGE);
    drive_errors(6'b111111, reports);
    clear_errors();
    idle(10);
    expect_reg(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after a drop");
    check("irq_o on a drop", irq, 1'b1);
    write_reg(REG_IRQ_STATUS, 32'h2);
    check("irq_o with bit 0 pending but disabled", irq, 1'b0);
    drain_log("dropped entry");

    // Double-bit error, and an event that recurs through its own clear
    write_reg(REG_IRQ_ENABLE, 32'h4);
    rw_shadow[REG_IRQ_ENABLE] = 32'h4;
    write_reg(REG_IRQ_STATUS, 32'h7);
    @(negedge clk_i);
    ecc_dbe = 3'b100;
    @(negedge clk_i);
    ecc_dbe = 3'b000;
    idle(3);
    check("irq_o on a double-bit error", irq, 1'b1);
    expect_reg(REG_STATUS, 32'h21, "STATUS after a double-bit error");
    ecc_dbe = 3'b010;
    write_reg(REG_IRQ_STATUS, 32'h4);
    expect_reg(REG_IRQ_STATUS, 32'h4, "a recurring event survives its clear");
    ecc_dbe = 3'b000;
    idle(2);
    write_reg(REG_IRQ_STATUS, 32'h4);
    check("irq_o after the last clear", irq, 1'b0);

    // A double-bit error in the cycle of the handshakes reaches IRQ_STATUS in
    // the cycle the clear is applied, and the set wins
    write_reg(REG_IRQ_STATUS, 32'h4);
    idle(2);
    awvalid = 1'b1;
    awaddr  = REG_IRQ_STATUS;
    wvalid  = 1'b1;
    wdata   = 32'h4;
    wstrb   = 4'hF;
    ecc_dbe = 3'b001;
    @(posedge clk_i);
    if (awready !== 1'b1 || wready !== 1'b1) fail("IRQ_STATUS clear not taken at once");
    @(negedge clk_i);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    ecc_dbe = 3'b000;
    bready  = 1'b1;
    do @(posedge clk_i); while (bvalid !== 1'b1);
    @(negedge clk_i);
    bready = 1'b0;
    expect_reg(REG_IRQ_STATUS, 32'h4, "an event in the cycle of its clear");
    write_reg(REG_IRQ_STATUS, 32'h4);
    check("irq_o after the final clear", irq, 1'b0);
    check_counters("interrupts");
  endtask

  // A reset during a command or a parameter load and a flood, then an access
  // in the first cycle after it ends
  task automatic reset_in_traffic(input bit during_load);
    cs_err_t        reports    [6];
    logic    [ 1:0] write_resp;
    logic    [ 1:0] read_resp;
    logic    [31:0] data;
    write_reg(REG_MARK_EN, 32'h5A);
    write_reg(REG_IRQ_ENABLE, 32'h7);
    if (during_load) begin
      cs_param_t set = random_valid_set();
      write_staged(set);
      expected_commit   = set;
      quiesce_delay_max = 400;
      write_reg(REG_CMD, 32'(CMD_PARAM_LOAD));
    end else begin
      hold_dones = 1'b1;
      set_args(3, 0, 1, 5, '0);
      write_reg(REG_CMD, 32'(CMD_CTX_OPEN));
    end
    repeat ($urandom_range(
        20, 80
    )) begin
      logic [5:0] valid = 6'($urandom());
      for (int reporter = 0; reporter < 6; reporter++) begin
        reports[reporter] = random_err(reporter, ERR_REGRESS);
      end
      drive_errors(valid, reports);
    end

    // A write whose address is taken and whose data never comes
    awvalid = 1'b1;
    awaddr  = REG_MARK_EN;
    do @(posedge clk_i); while (awready !== 1'b1);
    @(negedge clk_i);
    awvalid = 1'b0;
    start_reset();
    idle($urandom_range(1, 4));

    // Release at a falling edge with requests already presented
    rst_n   = 1'b1;
    awvalid = 1'b1;
    awaddr  = REG_STAMP_EN;
    wvalid  = 1'b1;
    wdata   = 32'h0000_00C3;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = REG_MARK_EN;
    fork
      begin
        do @(posedge clk_i); while (awready !== 1'b1);
        @(negedge clk_i);
        awvalid = 1'b0;
      end
      begin
        do @(posedge clk_i); while (wready !== 1'b1);
        @(negedge clk_i);
        wvalid = 1'b0;
      end
      begin
        do @(posedge clk_i); while (arready !== 1'b1);
        @(negedge clk_i);
        arvalid = 1'b0;
      end
    join
    bready = 1'b1;
    rready = 1'b1;
    fork
      begin
        do @(posedge clk_i); while (bvalid !== 1'b1);
        write_resp = bresp;
      end
      begin
        do @(posedge clk_i); while (rvalid !== 1'b1);
        read_resp = rresp;
        data = rdata;
      end
    join
    @(negedge clk_i);
    bready = 1'b0;
    rready = 1'b0;
    check("BRESP of the first write after reset", write_resp, OKAY);
    check("RRESP of the first read after reset", read_resp, OKAY);
    check("MARK_EN read in the first cycle after reset", data, 32'hFF);
    rw_shadow[REG_STAMP_EN] = 32'hC3;
    expect_reg(REG_STAMP_EN, 32'hC3, "STAMP_EN written in the first cycle after reset");
    write_reg(REG_STAMP_EN, 32'hFF);
    rw_shadow[REG_STAMP_EN] = 32'hFF;
    quiesce_delay_max = 6;
    test_reset_values(1'b0);
    idle(10);
    init_done = 1'b1;
    expect_command(CMD_ERR_POP, CST_EMPTY, "ERR_POP after reset");
    check("quiesce after reset", quiesce_req, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;
    #1;
    start_reset();
    awaddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    evq_err = '0;
    s_err   = '0;
    r_err   = '0;
    wait (start_i === 1'b1);
    idle(4);
    rst_n = 1'b1;
    idle(1);

    test_reset_values(1'b0);
    test_init_hold();
    test_register_access();
    test_unmapped();
    test_commands();
    test_bad_commands();
    test_busy_and_overrun();
    test_param_directed();
    test_param_random();
    test_param_lock();
    test_log_six();
    test_log_merge_and_full();
    test_log_random();
    test_repeat_saturation();
    test_irq();
    test_scrub_starved();
    test_log_concurrent_pop();
    reset_in_traffic(1'b0);
    reset_in_traffic(1'b1);
    test_counter_saturation();
    test_commands();
    test_log_six();
    param_load(CS_PARAM_DEFAULT, "default set after resets");
    check_rw_shadow("end of test");

    $display("%s: %0d errors, %0d lane requests, %0d quiesces, %0d cycles", NAME, errors, requests,
             quiesces, cycle);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
