// fb_in channel source
class cs_fb_source extends cs_credit_source #(cs_fb_in_t);

  function new(virtual cs_dut_if vif, int unsigned depth);
    super.new("fb_in", vif, depth);
  endfunction

  virtual function void put_pins(bit valid, cs_fb_in_t item);
    vif.fb_valid = valid;
    vif.fb_in = item;
  endfunction

endclass
