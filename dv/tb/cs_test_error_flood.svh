// Errors on every stream in every cycle with the log full and pops going on
class cs_test_error_flood extends cs_test;

  bit flooding;
  longint unsigned popped_count;
  int unsigned popped_entries;

  virtual function string name();
    return "error_flood";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  task pop_one(output bit empty);
    cs_cmd_status_e st;
    cs_err_t err;
    logic [15:0] repeats;
    bit valid;
    env.err_pop(st, err, repeats, valid);
    empty = st == CST_EMPTY;
    if (st == CST_OK) begin
      if (!valid) tb_error("ERR_POP gave OK without a valid entry");
      if (repeats == 0) tb_error("log entry with a count of 0");
      popped_count += repeats;
      popped_entries++;
    end else if (st != CST_EMPTY) tb_error($sformatf("ERR_POP gave %s", st.name()));
  endtask

  // Regressed and failing events on all four channels, causes changing now and then
  task flood(int unsigned cycles, logic [T_W-1:0] t_high);
    for (int i = 0; i < cycles; i++) begin
      if (env.send_src.items.size() < 2)
        case ((i / 7) % 3)
          0: env.send(1, 1, 64, t_high - 64'd1);
          1: env.send(8, 1, 64, t_high);
          default: env.send(3, 5, 64, t_high);
        endcase
      if (env.fb_src.items.size() < 2)
        case ((i / 5) % 3)
          0: env.fb(1, 10, 0, t_high - 64'd1);
          1: env.fb(1, 9000, 0, t_high);
          default: env.fb(3, 10, 0, t_high);
        endcase
      if (env.rx_src.items.size() < 2)
        env.rx((i / 11) % 2 == 0 ? 3 : 9, 1, 0, 64, t_high - 64'((i / 11) % 2 == 0 ? 0 : 1));
      if (env.egr_src.items.size() < 2) env.egress(i % 8, 1, 48'd0, 0, 0, t_high - 64'd1);
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    logic [31:0] dropped;
    logic [31:0] status;
    longint unsigned logged;
    bit empty;

    open_ok(1, MODE_MBECN, 0);
    join_ok(1, 1);
    t = T0;
    env.send(1, 1, 1500, t);
    env.fb(1, 0, 0, t);
    env.rx(1, 0, 0, 64, t);
    env.egress(0, 1, 48'd0, 0, 0, t);
    settle();
    env.write_ok(REG_IRQ_ENABLE, 32'h3);
    popped_count = 0;
    popped_entries = 0;

    // Flood, with pops alongside
    flooding = 1;
    fork
      begin
        flood(600, t);
        flooding = 0;
      end
      while (flooding) begin
        env.wait_cycles($urandom_range(60, 10));
        pop_one(empty);
      end
    join
    settle(70);
    if (!env.vif.irq) tb_error("irq_o low after a flood with the log interrupts enabled");

    // Everything left in the log, then the books must balance
    do pop_one(empty); while (!empty);
    env.read_ok(REG_LOG_DROPPED, dropped);
    logged = 0;
    foreach (env.sb.err_log[i]) if (env.sb.err_log[i].cause != ERR_SBE) logged++;
    $display("error_flood: %0d errors, %0d entries holding %0d, %0d dropped", logged,
             popped_entries, popped_count, dropped);
    if (popped_count + dropped != logged)
      tb_error($sformatf("log lost errors: %0d popped and %0d dropped, %0d raised", popped_count,
                         dropped, logged));
    env.read_check(REG_LOG_LEVEL, '0, '1, "LOG_LEVEL after the last pop");
    env.read_ok(REG_STATUS, status);
    if (dropped != 0 && !status[STATUS_LOG_OVERFLOW]) tb_error("STATUS[4] low after drops");

    // W1C clears the interrupt
    env.write_ok(REG_IRQ_STATUS, 32'h7);
    env.read_check(REG_IRQ_STATUS, '0, 32'h3, "IRQ_STATUS after the clear");
    env.wait_cycles(2);
    if (env.vif.irq) tb_error("irq_o high after IRQ_STATUS was cleared");
    env.write_ok(REG_IRQ_ENABLE, 32'h0);
  endtask

endclass
