// The transmit FIFO of one egress port. It grants its depth in credits after
// reset and returns one for each cell it drains, at drain_per_1000 cells per
// 1000 cycles (1000 drains a cell every cycle, so a credit comes back for
// every cell at once).
class cs_bm_port;

  int unsigned index;
  int unsigned depth;
  int unsigned held;
  int unsigned to_grant;
  // Credits the block holds beyond a depth that was lowered
  int unsigned debt;
  int unsigned drain_per_1000;
  int unsigned accumulated;
  bit hold;
  longint unsigned cells_received;
  cs_bm_deq_t drained[$];
  bit keep_drained;
  cs_bm_deq_t fifo[$];

  function new(int unsigned index, int unsigned depth);
    this.index = index;
    this.depth = depth;
    drain_per_1000 = 1000;
    hold = 0;
    keep_drained = 0;
    reset();
  endfunction

  function void reset();
    held = 0;
    to_grant = depth;
    debt = 0;
    accumulated = 0;
    cells_received = 0;
    fifo.delete();
    drained.delete();
  endfunction

  // A lower depth takes back credits not yet granted, and keeps back the
  // rest from the cells that drain
  function void set_depth(int unsigned value);
    if (value > 255) value = 255;
    if (value > depth) to_grant += value - depth;
    else if (depth - value <= to_grant) to_grant -= depth - value;
    else begin
      debt += depth - value - to_grant;
      to_grant = 0;
    end
    depth = value;
  endfunction

  function void receive(cs_bm_deq_t d);
    held++;
    cells_received++;
    fifo.push_back(d);
    if (held > depth + debt)
      bm_error($sformatf("port %0d: %0d cells in a transmit FIFO of %0d", index, held, depth));
  endfunction

  // Falling edge: the credit pulse of this cycle
  function bit drive(bit init_done);
    if (!hold && held > 0) begin
      accumulated += drain_per_1000;
      if (accumulated >= 1000) begin
        accumulated -= 1000;
        held--;
        if (debt > 0) debt--;
        else to_grant++;
        if (keep_drained) drained.push_back(fifo[0]);
        void'(fifo.pop_front());
      end
    end else if (held == 0) accumulated = 0;
    if (init_done && to_grant > 0) begin
      to_grant--;
      return 1;
    end
    return 0;
  endfunction

endclass
