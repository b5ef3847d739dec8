// egress_obs channel source
class cs_egress_source extends cs_credit_source #(cs_egress_obs_t);

  function new(virtual cs_dut_if vif, int unsigned depth);
    super.new("egress_obs", vif, depth);
  endfunction

  virtual function void put_pins(bit valid, cs_egress_obs_t item);
    vif.egr_valid = valid;
    vif.egr_obs = item;
  endfunction

endclass
