// send_req channel source
class cs_send_source extends cs_credit_source #(cs_send_req_t);

  function new(virtual cs_dut_if vif, int unsigned depth);
    super.new("send_req", vif, depth);
  endfunction

  virtual function void put_pins(bit valid, cs_send_req_t item);
    vif.send_valid = valid;
    vif.send_req = item;
  endfunction

endclass
