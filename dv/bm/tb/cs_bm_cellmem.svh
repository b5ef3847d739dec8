// The datapath's cell memory: each stored cell's tag is written at its address
// on enq_rsp and checked on deq, so an address handed out twice, freed early or
// reused within free_delay cycles of its deq shows as corrupted data.
class cs_bm_cellmem;

  int unsigned num_cell;
  int unsigned free_delay;
  bit in_use[];
  longint unsigned tag[];
  longint unsigned freed_at[];
  bit freed[];
  bit ever_used[];
  longint unsigned used_count;

  function new(int unsigned num_cell, int unsigned free_delay);
    this.num_cell = num_cell;
    this.free_delay = free_delay;
    in_use = new[num_cell];
    tag = new[num_cell];
    freed_at = new[num_cell];
    freed = new[num_cell];
    ever_used = new[num_cell];
    reset();
  endfunction

  function void reset();
    foreach (in_use[a]) begin
      in_use[a] = 0;
      freed[a] = 0;
      ever_used[a] = 0;
    end
    used_count = 0;
  endfunction

  // Cells dropped from their queues by a soft reset are never read
  function void drop_all();
    foreach (in_use[a]) in_use[a] = 0;
  endfunction

  function void write(int unsigned addr, longint unsigned value, longint unsigned cycle);
    if (addr >= num_cell) begin
      bm_error($sformatf("enq_rsp gives address %0d, the buffer has %0d cells", addr, num_cell));
      return;
    end
    if (in_use[addr])
      bm_error($sformatf("address %0d handed out again while its cell (tag 0x%0h) is stored", addr,
                         tag[addr]));
    else if (freed[addr] && cycle < freed_at[addr] + free_delay)
      bm_error($sformatf("address %0d handed out in cycle %0d, %0d cycles after its deq (free_delay %0d)",
                         addr, cycle, cycle - freed_at[addr], free_delay));
    in_use[addr] = 1;
    tag[addr] = value;
    if (!ever_used[addr]) used_count++;
    ever_used[addr] = 1;
  endfunction

  function void read(int unsigned addr, longint unsigned value, longint unsigned cycle);
    if (addr >= num_cell) return;
    if (!in_use[addr]) bm_error($sformatf("deq of address %0d, which holds no stored cell", addr));
    else if (tag[addr] != value)
      bm_error($sformatf("deq of address %0d: the cell memory holds tag 0x%0h, expected 0x%0h", addr,
                         tag[addr], value));
    in_use[addr] = 0;
    freed[addr] = 1;
    freed_at[addr] = cycle;
  endfunction

  function int unsigned stored();
    int unsigned count = 0;
    foreach (in_use[a]) count += in_use[a];
    return count;
  endfunction

endclass
