// One AXI4-Lite access
class cs_axi_txn;

  bit write;
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  logic [1:0] resp;
  bit done;

  // Set when the write of a command code has been taken by the block
  bit command;
  bit addr_taken;
  bit data_taken;

  int unsigned addr_delay;
  int unsigned data_delay;
  int unsigned resp_delay;

  function new(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    this.write = write;
    this.addr = addr;
    this.data = data;
    this.strb = strb;
    done = 0;
    command = 0;
    addr_taken = 0;
    data_taken = 0;
    resp = '0;
  endfunction

endclass
