// Steps shared by the tests of the egress issue rule
virtual class cs_test_egress_base extends cs_test;

  localparam logic [11:0] REG_HOLD_E = 12'h0B0;

  logic [DRAIN_W-1:0] drained[NUM_PORT_MAX];
  logic [T_W-1:0] t;

  // State at the start of a phase
  logic [31:0] hold_reg;
  longint unsigned hold_predicted;
  int unsigned first_answer;

  virtual function longint unsigned budget();
    return 60_000;
  endfunction

  task start();
    t = T0;
    foreach (drained[p]) drained[p] = DRAIN_W'({$urandom, $urandom});
    env.sb.keep_egr_answers = 1;
    env.read_check(REG_HOLD_E, '0, '1, "HOLD_E after reset");
  endtask

  // One observation step_ns after the one before, at a given cycle or as credits allow
  function void observe(int unsigned port, int unsigned queued, int unsigned bytes,
                        int unsigned step_ns, longint unsigned at = 0);
    t += 64'(step_ns);
    drained[port] += DRAIN_W'(bytes);
    env.egress(port, queued, drained[port], $urandom_range(255), $urandom_range(255), t, at);
  endfunction

  task begin_phase();
    env.read_ok(REG_HOLD_E, hold_reg);
    hold_predicted = env.sb.egr_holds;
    first_answer = env.sb.egr_answers.size();
  endtask

  // Drain, then HOLD_E must have moved by the held cycles that the rule
  // predicts, and by the count the phase was built for when it gives one
  task end_phase(string phase, int expected = -1);
    logic [31:0] hold_now;
    longint unsigned predicted;
    settle();
    env.read_ok(REG_HOLD_E, hold_now);
    predicted = env.sb.egr_holds - hold_predicted;
    if (expected >= 0 && predicted != longint'(expected))
      tb_error($sformatf("%s: the rule gives %0d held cycles, the phase expects %0d", phase,
                         predicted, expected));
    if (hold_now - hold_reg != 32'(predicted))
      tb_error($sformatf("%s: HOLD_E went from %0d to %0d, the rule gives %0d", phase, hold_reg,
                         hold_now, predicted));
    $display("%s: %0d answers, %0d held cycles, HOLD_E %0d", phase, answers(), predicted,
             hold_now);
  endtask

  function int unsigned answers();
    return env.sb.egr_answers.size() - first_answer;
  endfunction

  function longint unsigned latency(int unsigned i);
    return env.sb.egr_answers[first_answer+i].answered - env.sb.egr_answers[first_answer+i].accepted;
  endfunction

  // The answers of the phase, in order, against the latencies worked out from the rule
  function void check_latencies(string phase, int unsigned expected[$]);
    if (answers() != expected.size()) begin
      tb_error($sformatf("%s: %0d answers, expected %0d", phase, answers(), expected.size()));
      return;
    end
    foreach (expected[i]) begin
      if (latency(i) != longint'(expected[i]))
        tb_error($sformatf("%s: answer %0d after %0d cycles, expected %0d", phase, i, latency(i),
                           expected[i]));
    end
  endfunction

  // Answers from the first on come every spacing cycles, the first after E_LATENCY
  function void check_spacing(string phase, int unsigned count, int unsigned spacing);
    if (answers() != count) begin
      tb_error($sformatf("%s: %0d answers, expected %0d", phase, answers(), count));
      return;
    end
    if (latency(0) != E_LATENCY)
      tb_error($sformatf("%s: first answer after %0d cycles, expected %0d", phase, latency(0),
                         E_LATENCY));
    for (int unsigned i = 1; i < count; i++) begin
      longint unsigned gap;
      gap = env.sb.egr_answers[first_answer+i].answered
          - env.sb.egr_answers[first_answer+i-1].answered;
      if (gap != longint'(spacing)) begin
        tb_error($sformatf("%s: answer %0d came %0d cycles after the one before, expected %0d",
                           phase, i, gap, spacing));
        return;
      end
    end
  endfunction

endclass
