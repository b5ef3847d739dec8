// rate_bounds proof on cs_rate_step, simulation form: r' in bounds, no cut over r/2
module sva_rate_bounds
  import cs_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input cs_param_t              params_i,
    input logic                   step_valid_i,
    input logic      [      63:0] r1_i,
    input logic      [RATE_W-1:0] r_in_i,
    input logic      [RATE_W-1:0] floor_i,
    input logic      [RATE_W-1:0] r_i
);

  logic [RATE_W-1:0] ceiling;
  logic [RATE_W-1:0] lowest;

  // A floor above r_max leaves only r_max, see the proof's notes
  assign ceiling = RATE_W'(params_i.r_max) << RATE_FRAC_W;
  assign lowest  = (floor_i > ceiling) ? ceiling : floor_i;

  rate_cut_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> r1_i >= 64'(r_in_i >> 1))
  else $error("cut from %0d to %0d takes more than half", r_in_i, r1_i);

  rate_ceiling_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> r_i <= ceiling)
  else $error("rate %0d above r_max", r_i);

  rate_floor_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> r_i >= lowest)
  else $error("rate %0d below the floor %0d", r_i, floor_i);

endmodule

bind cs_rate_step sva_rate_bounds u_sva_rate_bounds (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .params_i    (params_i),
    .step_valid_i(s9_valid),
    .r1_i        (s9_r1),
    .r_in_i      (s9_r_in),
    .floor_i     (s9_floor),
    .r_i         (r_o)
);
