// Random takes and frees on one cs_bm_freelist against a model of the list:
// never-used addresses in order, freed ones in free order once their delay
// has passed, none handed out twice, and the ones hit by a double-bit error
// gone. Single- and double-bit errors are forced onto the RAM read data. Like
// the ingress, the bench takes whenever the model holds an address that has
// finished its delay, without looking at ready.
module tb_cs_bm_freelist_checker
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    parameter string NAME = "free list"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   takes_o,
    output int   frees_o,
    output int   sbe_o,
    output int   dbe_o,
    output int   drains_o,
    output int   soft_resets_o,
    output int   delay_hits_o,
    output int   busy_losses_o
);

  localparam int NUM_CELL = CFG.num_cell;
  localparam int DELAY = CFG.free_delay;

  // The list covers four lost words while takes come in every cycle, and
  // regains that margin in any four cycles without a take. We allow four
  // losses between stretches of eight.
  localparam int SPARE_LOSSES = 4;
  localparam int REFILL_CYCLES = 8;

  typedef struct {
    int addr;
    int freed;
  } entry_t;

  logic                         soft_reset;
  logic                         ready;
  logic       [     ADDR_W-1:0] addr;
  logic                         take;
  logic                         free_valid;
  logic       [     ADDR_W-1:0] free_addr;
  logic                         err_valid;
  cs_bm_err_t                   err;
  logic                         sbe;
  logic       [FREE_WORD_W-1:0] flip_mask;

  cs_bm_freelist #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset),
      .ready_o     (ready),
      .addr_o      (addr),
      .take_i      (take),
      .free_valid_i(free_valid),
      .free_addr_i (free_addr),
      .err_valid_o (err_valid),
      .err_o       (err),
      .sbe_o       (sbe)
  );

  // Errors are flipped into the word the RAM returns
  initial begin
    flip_mask = '0;
    force u_dut.read_word = u_dut.u_ram.rdata_q ^ flip_mask;
  end

  // Model
  int     cycle;
  int     fresh_next;
  bit     in_use           [NUM_CELL];
  int     in_use_list      [       $];
  entry_t waiting          [       $];
  int     slot_addr        [NUM_CELL];
  int     writes;
  int     lost_slots       [       $];
  int     sbe_expected;
  int     losses_in_run;
  int     idle_cycles;
  int     busy_cycles;
  bit     draining;
  int     drain_stage;
  int     drain_left;
  int     drained          [       $];
  int     taken_in_drain;
  int     lost_since_reset;
  int     take_percent;
  int     free_percent;
  int     error_percent;
  int     phase_left;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors_o++;
    $error("%s, cycle %0d: %s", NAME, cycle, message);
  endtask

  task automatic clear_model();
    fresh_next = 0;
    foreach (in_use[i]) in_use[i] = 0;
    in_use_list.delete();
    waiting.delete();
    writes = 0;
    lost_slots.delete();
    draining = 0;
    losses_in_run = 0;
    idle_cycles = 0;
    busy_cycles = 0;
    drained.delete();
    lost_since_reset = 0;
  endtask

  function automatic bit eligible();
    if (fresh_next < NUM_CELL) return 1;
    return (waiting.size() > 0) && (waiting[0].freed + DELAY <= cycle);
  endfunction

  // Outputs of this cycle against the model
  task automatic check_outputs();
    int expected;
    if (err_valid) begin
      if (lost_slots.size() == 0) begin
        fail("double-bit error reported without one injected");
      end else begin
        expected = lost_slots.pop_front();
        if (err.code != BERR_FREE_DBE || int'(err.addr) != expected || err.count != '0) begin
          fail($sformatf(
               "error code %0d slot %0d count %0d, expected slot %0d",
               err.code,
               err.addr,
               err.count,
               expected
               ));
        end
        dbe_o++;
      end
    end
    if (sbe) begin
      if (sbe_expected == 0) fail("corrected error reported without one injected");
      else sbe_expected--;
      sbe_o++;
    end
    if (eligible() && !ready) begin
      fail("no address ready while one has finished its delay");
    end
    if (ready) begin
      if (fresh_next < NUM_CELL) begin
        expected = fresh_next;
      end else if (waiting.size() == 0) begin
        fail("address ready with none free");
        expected = -1;
      end else begin
        expected = waiting[0].addr;
        if (waiting[0].freed + DELAY > cycle) begin
          fail($sformatf(
               "address %0d ready %0d cycles after its free", expected, cycle - waiting[0].freed));
        end else if (waiting[0].freed + DELAY == cycle) begin
          delay_hits_o++;
        end
      end
      if (int'(addr) != expected) begin
        fail($sformatf("address %0d ready, expected %0d", addr, expected));
      end
    end
  endtask

  task automatic step();
    int index;
    int chosen;
    int slot;
    bit do_soft_reset;

    check_outputs();
    take = 1'b0;
    free_valid = 1'b0;
    soft_reset = 1'b0;
    flip_mask = '0;

    do_soft_reset = !draining && chance(1) && chance(10);
    if (do_soft_reset) begin
      soft_reset = 1'b1;
      soft_resets_o++;
      clear_model();
      phase_left = 0;
      return;
    end

    // New rates now and then, and a full drain that takes every address back
    if (phase_left == 0 && !draining) begin
      phase_left = $urandom_range(50, 600);
      take_percent = chance(30) ? 100 : $urandom_range(10, 100);
      free_percent = $urandom_range(10, 100);
      error_percent = chance(30) ? $urandom_range(2, 20) : 0;
      if (chance(15)) begin
        draining = 1;
        drain_stage = 0;
        drain_left = DELAY + 12;
        taken_in_drain = 0;
      end
    end
    if (phase_left > 0) phase_left--;

    // Free an address taken in an earlier cycle
    if (in_use_list.size() > 0 && ((draining && drain_stage == 0) || (!draining && chance(
            free_percent
        )))) begin
      index  = $urandom_range(in_use_list.size() - 1);
      chosen = in_use_list[index];
      in_use_list.delete(index);
      in_use[chosen] = 0;
      free_valid = 1'b1;
      free_addr = ADDR_W'(chosen);
      slot = writes % NUM_CELL;
      slot_addr[slot] = chosen;
      writes++;
      waiting.push_back('{addr: chosen, freed: cycle});
      frees_o++;
    end

    // Take while not draining, then take everything back at the end of a drain
    if (eligible() && ((!draining && chance(take_percent)) || (draining && drain_stage == 2))) begin
      take   = 1'b1;
      chosen = int'(addr);
      if (!ready) fail("address taken while none is ready");
      if (chosen >= NUM_CELL) begin
        fail($sformatf("address %0d out of range", chosen));
      end else if (in_use[chosen]) begin
        fail($sformatf("address %0d handed out twice", chosen));
      end else begin
        in_use[chosen] = 1;
      end
      if (fresh_next < NUM_CELL) fresh_next++;
      else if (waiting.size() > 0) void'(waiting.pop_front());
      takes_o++;
      if (draining) taken_in_drain++;
    end

    // A drain frees every address, waits out the delay, then takes all back
    if (draining) begin
      if (drain_stage == 0 && in_use_list.size() == 0) begin
        drain_stage = 1;
      end else if (drain_stage == 1) begin
        if (drain_left > 0) drain_left--;
        else drain_stage = 2;
      end else if (drain_stage == 2 && !take && !ready && !eligible()) begin
        if (taken_in_drain != NUM_CELL - lost_since_reset) begin
          fail($sformatf(
               "drain took %0d addresses, expected %0d", taken_in_drain, NUM_CELL - lost_since_reset
               ));
        end
        drains_o++;
        draining = 0;
        foreach (drained[i]) in_use_list.push_back(drained[i]);
        drained.delete();
      end
    end
    if (take) begin
      if (draining) drained.push_back(chosen);
      else in_use_list.push_back(chosen);
    end

    // Runs of takes in every cycle, and the pauses that end them
    if (take) begin
      idle_cycles = 0;
      busy_cycles++;
    end else begin
      idle_cycles++;
      busy_cycles = 0;
    end
    if (idle_cycles >= REFILL_CYCLES) losses_in_run = 0;

    // Errors on the word read in this cycle
    if (u_dut.pending_q[1] && chance(error_percent)) begin
      int first_bit;
      int second_bit;
      first_bit = $urandom_range(FREE_WORD_W - 1);
      flip_mask[first_bit] = 1'b1;
      if (chance(50) && losses_in_run < SPARE_LOSSES) begin
        do second_bit = $urandom_range(FREE_WORD_W - 1); while (second_bit == first_bit);
        flip_mask[second_bit] = 1'b1;
        slot = int'(u_dut.pending_slot_q[1]);
        chosen = slot_addr[slot];
        index = -1;
        foreach (waiting[i]) if (waiting[i].addr == chosen && index < 0) index = i;
        if (index < 0) fail($sformatf("read of slot %0d holds no waiting address", slot));
        else waiting.delete(index);
        lost_slots.push_back(slot);
        losses_in_run++;
        lost_since_reset++;
        if (busy_cycles >= REFILL_CYCLES) busy_losses_o++;
      end else begin
        sbe_expected++;
      end
    end
  endtask

  initial begin
    errors_o = 0;
    takes_o = 0;
    frees_o = 0;
    sbe_o = 0;
    dbe_o = 0;
    drains_o = 0;
    soft_resets_o = 0;
    delay_hits_o = 0;
    busy_losses_o = 0;
    take = 1'b0;
    free_valid = 1'b0;
    free_addr = '0;
    soft_reset = 1'b0;
    cycle = 0;
    phase_left = 0;
    sbe_expected = 0;
    clear_model();
    forever begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        take = 1'b0;
        free_valid = 1'b0;
        soft_reset = 1'b0;
        flip_mask = '0;
        clear_model();
        sbe_expected = 0;
        phase_left   = 0;
      end else if (run_i) begin
        step();
      end else begin
        check_outputs();
        take = 1'b0;
        free_valid = 1'b0;
        soft_reset = 1'b0;
        flip_mask = '0;
      end
    end
  end

endmodule
