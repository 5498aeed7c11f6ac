`include "jv_defs.vh"

module jv_cvt_lane (
    input  wire [  `JV_RM_W-1:0] rm,
    input  wire [          31:0] narrow_in,
    input  wire [          15:0] widen_in,
    output wire [          15:0] narrow_out,
    output wire [`JV_FLAG_W-1:0] narrow_flags,
    output wire [          31:0] widen_out,
    output wire [`JV_FLAG_W-1:0] widen_flags
);

  localparam F32_W = 32;
  localparam BF16_W = 16;
  localparam EXP_W = 8;
  localparam F32_FRAC_W = 23;
  localparam BF16_FRAC_W = 7;
  localparam MAG_W = BF16_W - 1;
  localparam DROP_W = F32_W - BF16_W;
  localparam [EXP_W-1:0] EXP_SPECIAL = {EXP_W{1'b1}};
  localparam [MAG_W-1:0] BF16_MAX_MAG = 15'h7f7f;

  function rounds_up;
    input [`JV_RM_W-1:0] mode;
    input sign;
    input lsb;
    input guard;
    input sticky;
    begin
      case (mode)
        `JV_RM_RTZ: rounds_up = 1'b0;
        `JV_RM_RDN: rounds_up = sign & (guard | sticky);
        `JV_RM_RUP: rounds_up = ~sign & (guard | sticky);
        `JV_RM_RMM: rounds_up = guard;
        default:    rounds_up = guard & (sticky | lsb);
      endcase
    end
  endfunction

  // narrow fields
  wire sign = narrow_in[F32_W-1];
  wire [EXP_W-1:0] exponent = narrow_in[F32_W-2-:EXP_W];
  wire [F32_FRAC_W-1:0] fraction = narrow_in[F32_FRAC_W-1:0];
  wire [MAG_W-1:0] kept = narrow_in[F32_W-2-:MAG_W];
  wire lsb = narrow_in[DROP_W];
  wire guard = narrow_in[DROP_W-1];
  wire sticky = |narrow_in[DROP_W-2:0];

  wire is_nan = (exponent == EXP_SPECIAL) & (|fraction);
  wire is_snan = is_nan & ~fraction[F32_FRAC_W-1];
  wire inexact = ~is_nan & (guard | sticky);

  // round at the bf16 lsb
  wire round_up = rounds_up(rm, sign, lsb, guard, sticky);
  wire [MAG_W-1:0] rounded = kept + {{(MAG_W - 1) {1'b0}}, round_up};
  wire overflow = round_up & (kept == BF16_MAX_MAG);

  // a subnormal input is tiny unless rounding it to eight significant bits,
  // one place below the subnormal lsb, carries into the smallest normal
  wire top_ones = &fraction[F32_FRAC_W-1-:BF16_FRAC_W+1];
  wire wide_round_up = rounds_up(rm, sign, guard, narrow_in[DROP_W-2], |narrow_in[DROP_W-3:0]);
  wire tiny = (exponent == {EXP_W{1'b0}}) & ~(top_ones & wide_round_up);

  assign narrow_out = is_nan ? `JV_BF16_QNAN : {sign, rounded};

  assign narrow_flags[`JV_FLAG_NX] = inexact;
  assign narrow_flags[`JV_FLAG_UF] = tiny & inexact;
  assign narrow_flags[`JV_FLAG_OF] = overflow;
  assign narrow_flags[`JV_FLAG_DZ] = 1'b0;
  assign narrow_flags[`JV_FLAG_NV] = is_snan;

  // widen
  wire widen_nan = (widen_in[BF16_W-2-:EXP_W] == EXP_SPECIAL) & (|widen_in[BF16_FRAC_W-1:0]);

  assign widen_out = widen_nan ? `JV_F32_QNAN : {widen_in, {DROP_W{1'b0}}};

  assign widen_flags[`JV_FLAG_NX] = 1'b0;
  assign widen_flags[`JV_FLAG_UF] = 1'b0;
  assign widen_flags[`JV_FLAG_OF] = 1'b0;
  assign widen_flags[`JV_FLAG_DZ] = 1'b0;
  assign widen_flags[`JV_FLAG_NV] = widen_nan & ~widen_in[BF16_FRAC_W-1];

endmodule
