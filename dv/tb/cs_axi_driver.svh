// AXI4-Lite master, one access at a time, with random valid and ready delays
class cs_axi_driver;

  virtual cs_dut_if vif;
  int unsigned max_delay;
  cs_axi_txn pending[$];
  cs_axi_txn current;
  cs_axi_txn taken_command;  // picked up by the environment
  int unsigned wait_count;

  function new(virtual cs_dut_if vif);
    this.vif = vif;
    max_delay = 3;
    current = null;
    taken_command = null;
  endfunction

  // Accesses cut off by a reset end with the DECERR code, so a waiting task sees it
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
    taken_command = null;
  endfunction

  function void submit(cs_axi_txn txn);
    txn.addr_delay = $urandom_range(max_delay);
    txn.data_delay = $urandom_range(max_delay);
    txn.resp_delay = $urandom_range(max_delay);
    pending.push_back(txn);
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  // Posedge: handshakes of the cycle that just ended
  function void sample();
    if (current == null) return;
    if (current.write) begin
      if (vif.awvalid && vif.awready) current.addr_taken = 1;
      if (vif.wvalid && vif.wready) current.data_taken = 1;
      if (current.command && current.addr_taken && current.data_taken) begin
        current.command = 0;
        taken_command = current;
      end
      if (vif.bvalid && vif.bready) begin
        current.resp = vif.bresp;
        current.done = 1;
        current = null;
      end
    end else begin
      if (vif.arvalid && vif.arready) current.addr_taken = 1;
      if (vif.rvalid && vif.rready) begin
        current.data = vif.rdata;
        current.resp = vif.rresp;
        current.done = 1;
        current = null;
      end
    end
  endfunction

  // Negedge: drive the channels of the current access
  function void drive(bit allowed);
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.arvalid = 0;
    vif.bready = 0;
    vif.rready = 0;
    vif.awaddr = 12'($urandom);
    vif.araddr = 12'($urandom);
    vif.wdata = $urandom;
    vif.wstrb = 4'($urandom);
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
          vif.wstrb = current.strb;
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
