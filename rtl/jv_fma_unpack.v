module jv_fma_unpack (
    input  wire [31:0] value,
    output wire        sign,
    output wire [ 7:0] exponent,
    output wire [23:0] significand,
    output wire        is_inf,
    output wire        is_nan,
    output wire        is_snan
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;

  wire [ EXP_W-1:0] exp_field = value[FRAC_W+:EXP_W];
  wire [FRAC_W-1:0] frac_field = value[FRAC_W-1:0];
  wire              exp_zero = ~|exp_field;
  wire              exp_ones = &exp_field;
  wire              frac_zero = ~|frac_field;

  // a subnormal scales like exponent 1 without the hidden bit
  assign sign        = value[31];
  assign exponent    = {exp_field[EXP_W-1:1], exp_field[0] | exp_zero};
  assign significand = {~exp_zero, frac_field};
  assign is_inf      = exp_ones & frac_zero;
  assign is_nan      = exp_ones & ~frac_zero;
  assign is_snan     = exp_ones & ~frac_zero & ~frac_field[FRAC_W-1];

endmodule
