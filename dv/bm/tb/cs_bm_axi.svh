// AXI4-Lite master, one access at a time, with random valid and ready delays
class cs_bm_axi_txn;

  bit write;
  logic [12:0] addr;
  logic [31:0] data;
  logic [1:0] resp;
  bit done;
  bit addr_taken;
  bit data_taken;
  bit noted;
  longint unsigned taken_cycle;
  longint unsigned done_cycle;

  int unsigned addr_delay;
  int unsigned data_delay;
  int unsigned resp_delay;

  function new(bit write, logic [12:0] addr, logic [31:0] data);
    this.write = write;
    this.addr = addr;
    this.data = data;
    done = 0;
    addr_taken = 0;
    data_taken = 0;
    noted = 0;
    resp = '0;
  endfunction

endclass

class cs_bm_axi_driver;

  virtual cs_bm_dut_if vif;
  int unsigned max_delay;
  cs_bm_axi_txn pending[$];
  cs_bm_axi_txn current;
  // A write whose address and data were both taken in the cycle just sampled
  cs_bm_axi_txn taken_write;

  function new(virtual cs_bm_dut_if vif);
    this.vif = vif;
    max_delay = 2;
    current = null;
    taken_write = null;
  endfunction

  // Accesses cut off by a reset end with DECERR, so a waiting task sees it
  function void reset();
    if (current != null) begin
      current.resp = 2'b11;
      current.done = 1;
    end
    foreach (pending[i]) begin
      pending[i].resp = 2'b11;
      pending[i].done = 1;
    end
    pending.delete();
    current = null;
    taken_write = null;
  endfunction

  function void submit(cs_bm_axi_txn txn, bit at_once = 0);
    txn.addr_delay = at_once ? 0 : $urandom_range(max_delay);
    txn.data_delay = at_once ? 0 : $urandom_range(max_delay);
    txn.resp_delay = at_once ? 0 : $urandom_range(max_delay);
    pending.push_back(txn);
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  // Rising edge: handshakes of the cycle that just ended
  function void sample(longint unsigned cycle);
    taken_write = null;
    if (current == null) return;
    if (current.write) begin
      if (vif.awvalid && vif.awready) current.addr_taken = 1;
      if (vif.wvalid && vif.wready) current.data_taken = 1;
      if (current.addr_taken && current.data_taken && !current.noted) begin
        current.noted = 1;
        current.taken_cycle = cycle;
        taken_write = current;
      end
      if (vif.bvalid && vif.bready) begin
        current.resp = vif.bresp;
        current.done = 1;
        current.done_cycle = cycle;
        current = null;
      end
    end else begin
      if (vif.arvalid && vif.arready) begin
        current.addr_taken = 1;
        current.taken_cycle = cycle;
      end
      if (vif.rvalid && vif.rready) begin
        current.data = vif.rdata;
        current.resp = vif.rresp;
        current.done = 1;
        current.done_cycle = cycle;
        current = null;
      end
    end
  endfunction

  // Falling edge: drive the channels of the current access
  function void drive(bit allowed);
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.arvalid = 0;
    vif.bready = 0;
    vif.rready = 0;
    vif.awaddr = 13'($urandom);
    vif.araddr = 13'($urandom);
    vif.wdata = $urandom;
    vif.wstrb = 4'hF;
    if (current == null && pending.size() > 0 && allowed) current = pending.pop_front();
    if (current == null) return;
    if (current.write) begin
      if (!current.addr_taken) begin
        if (current.addr_delay > 0) current.addr_delay--;
        else begin
          vif.awvalid = 1;
          vif.awaddr = current.addr;
        end
      end
      if (!current.data_taken) begin
        if (current.data_delay > 0) current.data_delay--;
        else begin
          vif.wvalid = 1;
          vif.wdata = current.data;
        end
      end
      if (current.addr_taken && current.data_taken) begin
        if (current.resp_delay > 0) current.resp_delay--;
        else vif.bready = 1;
      end
    end else begin
      if (!current.addr_taken) begin
        if (current.addr_delay > 0) current.addr_delay--;
        else begin
          vif.arvalid = 1;
          vif.araddr = current.addr;
        end
      end else begin
        if (current.resp_delay > 0) current.resp_delay--;
        else vif.rready = 1;
      end
    end
  endfunction

endclass
