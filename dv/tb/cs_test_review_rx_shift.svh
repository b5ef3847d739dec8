// Receive windows that close early a few ns after their start under w_min = 1, where the
// resize shift 63 - eP + eB goes past 63
class cs_test_review_rx_shift extends cs_test;

  localparam int unsigned CTX = 2;

  logic [T_W-1:0] t;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_rx_shift";
  endfunction

  // After a reopen an onset starts a window of w_init at t, packets of the given size at t
  // fill it to just below twice the target bytes, and one more at t + span closes it
  task early_close(int unsigned span, int unsigned bytes, int unsigned packets);
    open_ok(CTX, MODE_MBECN, 1);
    t += 64'd1_000_000_000;
    env.rx(CTX, 5, 137, bytes, t);
    for (int i = 0; i < packets; i++) env.rx(CTX, $urandom_range(40), 137, bytes, t);
    env.rx(CTX, 7, 137, bytes, t + 64'(span));
    t += 64'(span);
    settle();
  endtask

  task load_target(int unsigned target);
    cs_param_t set = CS_PARAM_DEFAULT;
    cs_cmd_status_e st;
    logic [15:0] violations;
    set.b_target = 20'(target);
    set.w_min = 33'd1;
    env.write_params(set);
    env.param_load(st, violations);
    if (st != CST_OK) tb_error($sformatf("PARAM_LOAD of b_target %0d gave %s", target, st.name()));
  endtask

  virtual task body();
    int unsigned spans[7] = '{1, 2, 3, 5, 9, 17, 1000};
    int unsigned targets[3] = '{16_000, 64, 1};
    int unsigned sizes[3] = '{1500, 65535, 64};

    t = T0;
    foreach (targets[k]) begin
      load_target(targets[k]);
      foreach (spans[i])
        foreach (sizes[j]) begin
          int unsigned below = (2 * targets[k] - 1) / sizes[j];
          early_close(spans[i], sizes[j], below > 0 ? below - 1 : 0);
        end
    end
    read_ctx(CTX);
  endtask

endclass
