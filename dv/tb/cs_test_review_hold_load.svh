// Same-context holds of events accepted right after a PARAM_LOAD that changes their spacing
class cs_test_review_hold_load extends cs_test;

  localparam int unsigned CTX = 3;
  localparam int unsigned FLOW = 7;
  localparam int unsigned NUM_PAIRS = 6;

  // Acceptance cycles of the two events of a pair, counted from the swap cycle
  int unsigned first_offset[NUM_PAIRS] = '{1, 1, 2, 1, 3, 1};
  int unsigned second_offset[NUM_PAIRS] = '{2, 3, 3, 4, 4, 5};

  logic [T_W-1:0] t_send;
  logic [T_W-1:0] t_rx;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_hold_load";
  endfunction

  // Both pairs go in fixed cycles after the acknowledge, the first cycle after the swap
  // being offset 1
  task pairs_after_swap(int unsigned pair, output longint unsigned ack);
    @(env.sampled);
    while (!env.obs.quiesce_ack) @(env.sampled);
    ack = env.cycle;
    t_send += 64'd40_000_000;
    t_rx += 64'd40_000_000;
    env.send(CTX, FLOW, 1500, t_send, ack + 64'(first_offset[pair]));
    env.rx(CTX, 40, 137, 1500, t_rx, ack + 64'(first_offset[pair]));
    env.send(CTX, FLOW, 1500, t_send + 64'd2_000_000, ack + 64'(second_offset[pair]));
    env.rx(CTX, 40, 137, 1500, t_rx + 64'd2_097_152, ack + 64'(second_offset[pair]));
    t_send += 64'd2_000_000;
    t_rx += 64'd2_097_152;
  endtask

  task load(cs_param_t set);
    cs_cmd_status_e st;
    logic [15:0] violations;
    env.write_params(set);
    env.param_load(st, violations);
    if (st != CST_OK) tb_error($sformatf("PARAM_LOAD gave %s, violations 0x%04h", st.name(), violations));
  endtask

  virtual task body();
    cs_param_t sets[2];
    logic [31:0] hold_s[2];
    logic [31:0] hold_r[2];
    longint unsigned ack;
    int unsigned gap;
    int unsigned expect_s;
    int unsigned expect_r;
    bit spaced;

    // Pairs 2 ms apart in send time and 2^21 ns in receive time are spaced under the
    // defaults and not under the wide set. The 40 ms before each pair is an idle gap under
    // the wide set only.
    sets[0] = CS_PARAM_DEFAULT;
    sets[0].ctrl_interval = 32'd4_000_000;
    sets[0].w_min = 33'd4_194_304;
    sets[0].bucket = 32'd20_000_000;
    sets[0].idle_cap = 32'd30_000_000;
    sets[1] = CS_PARAM_DEFAULT;

    open_ok(CTX, MODE_MBECN, 1);
    join_ok(CTX, FLOW);
    t_send = T0;
    t_rx = T0;
    env.send(CTX, FLOW, 1500, t_send);
    env.rx(CTX, 40, 137, 1500, t_rx);
    settle();
    load(sets[0]);
    settle();

    for (int round = 0; round < 2 * NUM_PAIRS; round++) begin
      int unsigned pair = round / 2;
      int unsigned next = (round + 1) % 2;
      env.read_ok(REG_HOLD_S, hold_s[0]);
      env.read_ok(REG_HOLD_R, hold_r[0]);
      fork
        pairs_after_swap(pair, ack);
      join_none
      load(sets[next]);
      settle();
      env.read_ok(REG_HOLD_S, hold_s[1]);
      env.read_ok(REG_HOLD_R, hold_r[1]);

      // The second event is held until the first has issued I_S (I_R) cycles ago,
      // under the set it runs in
      gap = second_offset[pair] - first_offset[pair];
      spaced = next == 1;
      expect_s = (spaced && gap <= 3) ? 4 - gap : 0;
      expect_r = (spaced && gap <= 6) ? 7 - gap : 0;
      $display("review_hold_load: swap in cycle %0d to the %0s set, events at +%0d and +%0d, HOLD_S +%0d, HOLD_R +%0d",
               ack, spaced ? "default" : "wide", first_offset[pair], second_offset[pair],
               hold_s[1] - hold_s[0], hold_r[1] - hold_r[0]);
      if (hold_s[1] - hold_s[0] != expect_s)
        tb_error($sformatf("sends at +%0d and +%0d after the swap: %0d held cycles, expected %0d",
                           first_offset[pair], second_offset[pair], hold_s[1] - hold_s[0], expect_s));
      if (hold_r[1] - hold_r[0] != expect_r)
        tb_error($sformatf("rx_pkt at +%0d and +%0d after the swap: %0d held cycles, expected %0d",
                           first_offset[pair], second_offset[pair], hold_r[1] - hold_r[0], expect_r));
    end

    // At the limits of the default spacing
    load(sets[1]);
    settle();
    boundary(64'd1_000_000, 33'd1_048_576, 1, "one spacing apart");
    boundary(64'd999_999, 33'd1_048_575, 1, "one ns short of the spacing");
    boundary(64'd1_000_000, 33'd1_048_576, 2, "one spacing apart, two cycles");
    read_ctx(CTX);
  endtask

  // Two sends and two rx_pkt of one context, the second pair gap cycles after the first.
  // The threshold of the first is its t_ns plus the spacing, saturated at 2^64 - 1, and
  // the second is held while the first issued up to I_S (I_R) cycles ago.
  task boundary(logic [T_W-1:0] apart_send, logic [T_W-1:0] apart_rx, int unsigned gap, string what);
    cs_param_t set = env.sb.model.active;
    logic [31:0] hold_s[2];
    logic [31:0] hold_r[2];
    logic [T_W:0] threshold;
    int unsigned expect_s;
    int unsigned expect_r;
    longint unsigned at;
    env.read_ok(REG_HOLD_S, hold_s[0]);
    env.read_ok(REG_HOLD_R, hold_r[0]);
    at = soon(6);
    if (t_send < 64'hFFFF_FFFF_0000_0000) t_send += 64'd20_000_000;
    if (t_rx < 64'hFFFF_FFFF_0000_0000) t_rx += 64'd20_000_000;
    env.send(CTX, FLOW, 1500, t_send, at);
    env.rx(CTX, 40, 137, 1500, t_rx, at);
    threshold = {1'b0, t_send} + 65'(set.ctrl_interval);
    if (threshold[T_W]) threshold = {1'b0, {T_W{1'b1}}};
    t_send += apart_send;
    expect_s = (t_send >= threshold[T_W-1:0] && gap <= 3) ? 4 - gap : 0;
    threshold = {1'b0, t_rx} + 65'(set.w_min);
    if (threshold[T_W]) threshold = {1'b0, {T_W{1'b1}}};
    t_rx += apart_rx;
    expect_r = (t_rx >= threshold[T_W-1:0] && gap <= 6) ? 7 - gap : 0;
    env.send(CTX, FLOW, 1500, t_send, at + 64'(gap));
    env.rx(CTX, 40, 137, 1500, t_rx, at + 64'(gap));
    settle();
    env.read_ok(REG_HOLD_S, hold_s[1]);
    env.read_ok(REG_HOLD_R, hold_r[1]);
    $display("%s: %s, HOLD_S +%0d, HOLD_R +%0d", name(), what, hold_s[1] - hold_s[0],
             hold_r[1] - hold_r[0]);
    if (hold_s[1] - hold_s[0] != expect_s)
      tb_error($sformatf("sends %s: %0d held cycles, expected %0d", what, hold_s[1] - hold_s[0],
                         expect_s));
    if (hold_r[1] - hold_r[0] != expect_r)
      tb_error($sformatf("rx_pkt %s: %0d held cycles, expected %0d", what, hold_r[1] - hold_r[0],
                         expect_r));
  endtask

endclass
