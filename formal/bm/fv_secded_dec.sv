// cs_secded_dec for the proofs on the top level: the data bits pass through
// and no error is flagged. The proofs inject no RAM error, and the shadow
// state checks every address a read returns, so the decoder's logic only
// slows the solver down.
module cs_secded_dec (
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        sbe_o,
    output logic        dbe_o
);

  assign data_o = code_i[63:0];
  assign sbe_o  = 1'b0;
  assign dbe_o  = 1'b0;

endmodule
