// Base of the memory-error tests: stored-bit flips, reads that saw them, ECC counters and the log
class cs_test_mem extends cs_test;

  cs_tb_probe probe;

  // Row reads issued in the last few cycles, by the cycle count of the read monitor
  longint unsigned mon_cycle;
  longint unsigned recent_cycle[$];
  cs_ram_e recent_ram[$];
  int unsigned recent_row[$];

  // Flips and the reads that saw them. A row keeps a flipped word until the first
  // write-back that lands in the RAM after the flip, which may belong to an older
  // operation in flight, so every read before that lands is counted.
  cs_ram_e flip_ram[$];
  int unsigned flip_row[$];
  longint unsigned flip_cycle[$];
  longint signed flip_clean[$];
  int unsigned flip_reads[$];
  bit flip_uncorrectable[$];
  bit flip_single[$];

  int unsigned logged;

  // Last send_rsp of every flow
  cs_send_rsp_t last_rsp[int unsigned];

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  // Cycles from the issue of a row's reader to the cycle its write-back is presented
  static function int unsigned write_back_stage(cs_ram_e ram);
    case (ram)
      RAM_SEND: return S_WB_SEND;
      RAM_FLOW: return S_WB_FLOW;
      default:  return R_WB;
    endcase
  endfunction

  function int unsigned ram_rows(cs_ram_e ram);
    return (ram == RAM_FLOW) ? env.cfg.num_flow : env.cfg.num_ctx;
  endfunction

  function int unsigned scrub_pointer(cs_ram_e ram);
    case (ram)
      RAM_SEND: return 32'(probe.scrub_send_idx);
      RAM_FLOW: return 32'(probe.scrub_flow_idx);
      default:  return 32'(probe.scrub_recv_idx);
    endcase
  endfunction

  // Find the probe of the block in use and start the read monitor
  task start_mem();
    if (!probes.exists(env.cfg.num_ctx)) begin
      tb_error("no injection probe is bound to the block under test");
      $display("TEST FAILED");
      $finish;
    end
    probe = probes[env.cfg.num_ctx];
    mon_cycle = 0;
    logged = env.sb.err_log.size();
    fork
      forever begin
        @(posedge env.vif.clk);
        monitor_reads();
      end
    join_none
  endtask

  // Posedge: row reads issued in the cycle that just ended. An open reads the
  // flow row of the visit pointer, which the probe took in that cycle, and
  // the flow field of its issue record is not used.
  function void monitor_reads();
    cs_s_issue_t s;
    cs_r_issue_t r;
    mon_cycle++;
    if (env.vif.rst_n !== 1'b1) return;
    if (env.obs.s_valid) begin
      s = env.obs.s_issue;
      if (!(s.op inside {SOP_NONE, SOP_SKIP})) note_read(RAM_SEND, 32'(s.ctx));
      if (s.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB}) note_read(RAM_FLOW, 32'(s.flow));
      if (s.op == SOP_OPEN) note_read(RAM_FLOW, 32'(probe.visit_flow_idx));
    end
    if (env.obs.r_valid) begin
      r = env.obs.r_issue;
      if (r.op != ROP_NONE) note_read(RAM_RECV, 32'(r.ctx));
    end
    if (env.vif.send_rsp_valid) last_rsp[32'(env.vif.send_rsp.flow)] = env.vif.send_rsp;
    while (recent_cycle.size() > 0 && recent_cycle[0] + 40 < mon_cycle) begin
      void'(recent_cycle.pop_front());
      void'(recent_ram.pop_front());
      void'(recent_row.pop_front());
    end
  endfunction

  function void note_read(cs_ram_e ram, int unsigned row);
    int unsigned stage = write_back_stage(ram);
    recent_cycle.push_back(mon_cycle);
    recent_ram.push_back(ram);
    recent_row.push_back(row);
    foreach (flip_ram[i]) begin
      if (flip_ram[i] != ram || flip_row[i] != row || mon_cycle < flip_cycle[i]) continue;
      if (flip_clean[i] < 0) begin
        flip_clean[i] = mon_cycle;
        flip_reads[i]++;
      end else if (mon_cycle <= flip_clean[i] + 64'(stage) + 1) flip_reads[i]++;
    end
  endfunction

  function bit row_read_since(cs_ram_e ram, int unsigned row, longint unsigned since);
    foreach (recent_cycle[i])
      if (recent_ram[i] == ram && recent_row[i] == row && recent_cycle[i] >= since) return 1;
    return 0;
  endfunction

  // Wait at a falling edge until no write-back of the row is pending and the
  // scrubber is far from it, so the next read of the row is the test's own
  task wait_quiet(cs_ram_e ram, int unsigned row, int unsigned ahead = 64);
    int unsigned rows = ram_rows(ram);
    longint unsigned start = mon_cycle;
    forever begin
      int unsigned to_go;
      @(probe.sampled);
      to_go = (row + rows - scrub_pointer(ram)) % rows;
      if (to_go >= ahead && rows - to_go >= 24 && !row_read_since(ram, row, mon_cycle - 24))
        break;
      if (mon_cycle - start > 3 * rows + 1000) begin
        tb_error($sformatf("%s row %0d never became quiet (scrub pointer %0d)", ram.name(), row,
                           scrub_pointer(ram)));
        break;
      end
    end
  endtask

  // Flip codeword bits of one row now, which must be a falling edge
  task flip_bits(cs_ram_e ram, int unsigned row, int unsigned bits[$], bit uncorrectable,
                 bit single);
    bit ok;
    longint signed clean = -1;
    int unsigned stage = write_back_stage(ram);
    flip(env.cfg.num_ctx, ram, row, bits, ok);
    if (!ok)
      tb_error($sformatf("flip of %0d bits in %s row %0d did not land", bits.size(), ram.name(),
                         row));

    // The monitor has counted the cycles up to the last rising edge, so the flip
    // belongs to cycle mon_cycle + 1. An older reader whose write-back reaches the
    // RAM after the flip repairs the row.
    foreach (recent_cycle[i])
      if (recent_ram[i] == ram && recent_row[i] == row
          && recent_cycle[i] + 64'(stage) + 1 >= mon_cycle + 1) begin
        clean = recent_cycle[i];
        break;
      end
    flip_ram.push_back(ram);
    flip_row.push_back(row);
    flip_cycle.push_back(mon_cycle + 1);
    flip_clean.push_back(clean);
    flip_reads.push_back(0);
    flip_uncorrectable.push_back(uncorrectable);
    flip_single.push_back(single);
  endtask

  // Random bits: two in every word of dbe_words, one in every word of sbe_words.
  // The model learns of the errors unless tell is clear.
  task inject(cs_ram_e ram, int unsigned row, logic [15:0] dbe_words, logic [15:0] sbe_words,
              bit tell = 1);
    int unsigned bits[$];
    for (int w = 0; w < row_words(ram); w++) begin
      int unsigned first = $urandom_range(CODE_W - 1);
      int unsigned second = (first + $urandom_range(CODE_W - 1, 1)) % CODE_W;
      if (dbe_words[w]) begin
        bits.push_back(CODE_W * w + first);
        bits.push_back(CODE_W * w + second);
      end else if (sbe_words[w]) bits.push_back(CODE_W * w + first);
    end
    flip_bits(ram, row, bits, dbe_words != '0, (sbe_words & ~dbe_words) != '0);
    if (tell) tell_model(ram, row, dbe_words, sbe_words & ~dbe_words);
  endtask

  function void tell_model(cs_ram_e ram, int unsigned row, logic [15:0] dbe_words,
                           logic [15:0] sbe_words);
    case (ram)
      RAM_SEND: env.sb.model.corrupt_send(row, SROW_WORDS'(dbe_words), SROW_WORDS'(sbe_words));
      RAM_FLOW: env.sb.model.corrupt_flow(row, FROW_WORDS'(dbe_words), FROW_WORDS'(sbe_words));
      default:  env.sb.model.corrupt_recv(row, RROW_WORDS'(dbe_words), RROW_WORDS'(sbe_words));
    endcase
  endfunction

  // Reads that saw the flips of one RAM so far
  function int unsigned reads_seen(cs_ram_e ram, bit uncorrectable);
    int unsigned total = 0;
    foreach (flip_ram[i])
      if (flip_ram[i] == ram && (uncorrectable ? flip_uncorrectable[i] : flip_single[i]))
        total += flip_reads[i];
    return total;
  endfunction

  // Every flip and the number of reads that saw it
  function void report_flips();
    foreach (flip_ram[i])
      $display("flip %0d: %s row %0d at cycle %0d, %s, seen by %0d reads", i,
               flip_ram[i].name(), flip_row[i], flip_cycle[i],
               flip_uncorrectable[i] ? "double" : "single", flip_reads[i]);
  endfunction

  // SBE_* and DBE_* against the reads that saw each flip
  task check_ecc(string what);
    logic [31:0] data;
    logic [11:0] sbe_addr[3] = '{REG_SBE_SEND, REG_SBE_FLOW, REG_SBE_RECV};
    logic [11:0] dbe_addr[3] = '{REG_DBE_SEND, REG_DBE_FLOW, REG_DBE_RECV};
    for (int index = 0; index < 3; index++) begin
      cs_ram_e ram = cs_ram_e'(index);
      env.read_ok(sbe_addr[index], data);
      if (data != reads_seen(ram, 0))
        tb_error($sformatf("%s: SBE counter of the %s RAM reads %0d, %0d reads saw a single-bit error",
                           what, ram.name(), data, reads_seen(ram, 0)));
      env.read_ok(dbe_addr[index], data);
      if (data != reads_seen(ram, 1))
        tb_error($sformatf("%s: DBE counter of the %s RAM reads %0d, %0d reads saw a double-bit error",
                           what, ram.name(), data, reads_seen(ram, 1)));
    end
  endtask

  // Pop every entry the model raised since the last call and match it, in any order
  task check_log(string what);
    cs_cmd_status_e st;
    cs_err_t err;
    cs_err_t expected[$];
    logic [15:0] repeats;
    bit valid;
    settle(70);
    while (logged < env.sb.err_log.size()) begin
      expected.push_back(env.sb.err_log[logged]);
      logged++;
    end
    while (expected.size() > 0) begin
      int found = -1;
      env.err_pop(st, err, repeats, valid);
      if (st != CST_OK || !valid) begin
        tb_error($sformatf("%s: ERR_POP gave %s, valid %0d, expected %s from source %0d index %0d",
                           what, st.name(), valid, expected[0].cause.name(), expected[0].source,
                           expected[0].index));
        return;
      end
      foreach (expected[i])
        if (err === expected[i]) begin
          found = i;
          break;
        end
      if (found < 0) begin
        tb_error($sformatf("%s: log entry %s source %0d index %0d t_ns %0d not expected; next expected %s source %0d index %0d t_ns %0d",
                           what, err.cause.name(), err.source, err.index, err.t_ns,
                           expected[0].cause.name(), expected[0].source, expected[0].index,
                           expected[0].t_ns));
        void'(expected.pop_front());
      end else begin
        // A merged entry stands for the next repeats of its cause and source
        int unsigned merged = 1;
        expected.delete(found);
        for (int i = found; i < expected.size() && merged < repeats; i++)
          if (expected[i].cause == err.cause && expected[i].source == err.source) begin
            expected.delete(i);
            i--;
            merged++;
          end
        if (merged != repeats)
          tb_error($sformatf("%s: log entry %s source %0d shows a count of %0d, %0d such errors were due",
                             what, err.cause.name(), err.source, repeats, merged));
      end
    end
    env.err_pop(st, err, repeats, valid);
    if (st != CST_EMPTY)
      tb_error($sformatf("%s: ERR_POP after the last entry gave %s (%s source %0d index %0d)", what,
                         st.name(), err.cause.name(), err.source, err.index));
    env.check_counters();
  endtask

  // Everything sent so far answered, and every write-back in the RAM
  task settle_rows();
    settle(40);
  endtask

  // Wait at a falling edge for the scrub slot that reads the row, and let the
  // model take the same slot there, so the scoreboard expects the repaired row
  task scrub_finds(cs_ram_e ram, int unsigned row, logic [15:0] dbe_words,
                   logic [15:0] sbe_words = '0);
    cs_s_issue_t s;
    longint unsigned start = mon_cycle;
    forever begin
      @(probe.sampled);
      s = env.obs.s_issue;
      if (ram == RAM_RECV && env.obs.r_valid && env.obs.r_issue.op == ROP_SCRUB
          && 32'(env.obs.r_issue.ctx) == row) begin
        tell_model(ram, row, dbe_words, sbe_words);
        env.sb.model.scrub_recv(row);
        env.sb.r_last_row[row] = env.sb.rrow_read(CTX_W'(row));
        return;
      end
      if (ram != RAM_RECV && env.obs.s_valid && s.op == SOP_SCRUB
          && ((ram == RAM_SEND) ? 32'(s.ctx) : 32'(s.flow)) == row) begin
        tell_model(ram, row, dbe_words, sbe_words);
        env.sb.model.scrub_send(32'(s.ctx), 32'(s.flow));
        env.sb.s_last_row[32'(s.ctx)] = env.sb.model.srow(32'(s.ctx));
        return;
      end
      if (mon_cycle - start > 3 * ram_rows(ram) + 1000) begin
        tb_error($sformatf("no scrub of %s row %0d", ram.name(), row));
        return;
      end
    end
  endtask

  // The flow's last send_rsp is OK with a deadline at most limit ns after t
  function void expect_near(int unsigned flow, logic [T_W-1:0] t, logic [T_W-1:0] limit,
                            string what);
    if (!last_rsp.exists(flow)) begin
      tb_error($sformatf("%s: flow %0d has no send_rsp", what, flow));
      return;
    end
    if (last_rsp[flow].status != ST_OK || last_rsp[flow].deadline_ns < t
        || last_rsp[flow].deadline_ns - t > limit)
      tb_error($sformatf("%s: flow %0d answered %s with deadline t + %0d ns, expected OK within %0d ns",
                         what, flow, last_rsp[flow].status.name(),
                         last_rsp[flow].deadline_ns - t, limit));
  endfunction

  // The flow's last deadline is at least lead ns after t
  function void expect_far(int unsigned flow, logic [T_W-1:0] t, logic [T_W-1:0] lead,
                           string what);
    if (!last_rsp.exists(flow) || last_rsp[flow].status != ST_OK
        || last_rsp[flow].deadline_ns < t + lead)
      tb_error($sformatf("%s: flow %0d deadline t + %0d ns, expected at least t + %0d ns", what,
                         flow, last_rsp.exists(flow) ? last_rsp[flow].deadline_ns - t : 0, lead));
  endfunction

  // CTX_READ with its rate returned, checked against the model on the way
  task read_rate(int unsigned ctx, output logic [RATE_W-1:0] r);
    logic [31:0] lo;
    logic [31:0] hi;
    read_ctx(ctx);
    env.read_ok(REG_RES_R_LO, lo);
    env.read_ok(REG_RES_R_HI, hi);
    r = RATE_W'({hi[21:0], lo});
  endtask

endclass
