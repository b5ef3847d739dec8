// PARAM_LOAD that lowers fb_floor, with a send around the quiesce acknowledge
class cs_test_quiesce_edge extends cs_test;

  localparam int unsigned CTX = 30;
  localparam int unsigned FLOW = 330;
  localparam int unsigned PORT = 4;

  // A mark 1.5 * 2^27 ns old counts under fb_floor = 2^28 and reads as zero
  // under 2^27.
  localparam logic [35:0] FLOOR_OLD = 36'd268_435_456;
  localparam logic [35:0] FLOOR_NEW = 36'd134_217_728;
  localparam logic [T_W-1:0] MARK_AGE = 64'd201_326_592;

  longint unsigned req_cycle;
  longint unsigned ack_cycle;
  longint unsigned send_cycle;
  bit send_seen;

  virtual function string name();
    return "quiesce_edge";
  endfunction

  // Cycles of the request's rise, of the acknowledge and of the send
  task watch();
    bit req_before = 0;
    forever begin
      @(env.sampled);
      if (env.obs.quiesce_req && !req_before) req_cycle = env.cycle;
      if (env.obs.quiesce_ack) ack_cycle = env.cycle;
      if (env.vif.send_valid) begin
        send_cycle = env.cycle;
        send_seen = 1;
      end
      req_before = env.obs.quiesce_req;
    end
  endtask

  // Load a set and, with a send, present it lead + offset cycles after the
  // request rises
  task load(cs_param_t set, bit with_send, int offset, longint unsigned lead,
            logic [T_W-1:0] t_send);
    cs_cmd_status_e st;
    logic [15:0] violations;
    env.write_params(set);
    req_cycle = 0;
    ack_cycle = 0;
    send_seen = 0;
    fork
      if (with_send) begin
        while (req_cycle == 0) @(env.sampled);
        env.send(CTX, FLOW, 1500, t_send, req_cycle + lead + 64'(offset));
      end
    join_none
    env.param_load(st, violations);
    if (st != CST_OK)
      tb_error($sformatf("PARAM_LOAD gave %s, violations 0x%04h", st.name(), violations));
    settle();
  endtask

  virtual task body();
    cs_param_t old_set;
    cs_param_t new_set;
    longint unsigned lead;
    logic [T_W-1:0] t_egr;
    longint unsigned marked_before;
    bit marked;

    old_set = CS_PARAM_DEFAULT;
    old_set.fb_floor = FLOOR_OLD;
    new_set = CS_PARAM_DEFAULT;
    new_set.fb_floor = FLOOR_NEW;

    open_ok(CTX, MODE_MBECN, PORT);
    join_ok(CTX, FLOW);
    fork
      watch();
    join_none

    // Drain of the idle block, from the request to the acknowledge
    load(old_set, 0, 0, 0, '0);
    lead = ack_cycle - req_cycle;
    $display("quiesce_edge: acknowledge %0d cycles after the request", lead);
    if (ack_cycle == 0 || lead < 2) tb_error("no usable acknowledge on the first load");

    for (int offset = -1; offset <= 1; offset++) begin
      t_egr = T0 + 64'(offset + 2) * 64'd1_000_000_000;
      env.egress(PORT, 200, 48'(1000 * (offset + 2)), 0, 137, t_egr);
      settle();

      marked_before = env.sb.n_marked_send;
      load(new_set, 1, offset, lead, t_egr + MARK_AGE);
      marked = env.sb.n_marked_send != marked_before;
      $display("quiesce_edge: offset %0d, request in cycle %0d, send in %0d, acknowledge in %0d, model mark %0s",
               offset, req_cycle, send_cycle, ack_cycle, marked ? "set" : "zero");

      // The sweep must meet the cycles it aims at
      if (!send_seen || send_cycle != req_cycle + lead + 64'(offset))
        tb_error($sformatf("offset %0d: send not accepted in its cycle", offset));
      if (ack_cycle == send_cycle) tb_error("acknowledge in the cycle of a send");

      // A send up to the unheld acknowledge cycle is taken before the swap, so
      // the old floor keeps its mark. One after it runs under the new floor.
      if (offset <= 0 && ack_cycle <= send_cycle)
        tb_error($sformatf("offset %0d: acknowledge before the send", offset));
      if (offset > 0 && ack_cycle != req_cycle + lead)
        tb_error($sformatf("offset %0d: acknowledge in cycle %0d, expected %0d", offset, ack_cycle,
                           req_cycle + lead));
      if (marked != (offset <= 0))
        tb_error($sformatf("offset %0d: the model's first-hop mark is %0s", offset,
                           marked ? "set" : "zero"));

      // Back to the old floor
      load(old_set, 0, 0, 0, '0);
    end
    read_ctx(CTX);
  endtask

endclass
