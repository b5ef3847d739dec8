// rx_pkt channel source
class cs_rx_source extends cs_credit_source #(cs_rx_pkt_t);

  function new(virtual cs_dut_if vif, int unsigned depth);
    super.new("rx_pkt", vif, depth);
  endfunction

  virtual function void put_pins(bit valid, cs_rx_pkt_t item);
    vif.rx_valid = valid;
    vif.rx_pkt = item;
  endfunction

endclass
