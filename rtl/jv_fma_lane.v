`include "jv_defs.vh"

module jv_fma_lane (
    input  wire                  clk,
    input  wire [  `JV_RM_W-1:0] in_rm,
    input  wire [          31:0] in_a,
    input  wire [          31:0] in_b,
    input  wire [          31:0] in_c,
    output reg  [          31:0] result,
    output reg  [`JV_FLAG_W-1:0] flags,
    output wire                  mark
);

  localparam RM_W = `JV_RM_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam PROD_W = 2 * SIG_W;
  localparam PP_N = SIG_W;

  // vectors left after each level of 3:2 compressors
  localparam LEVEL1_N = 16;
  localparam LEVEL2_N = 11;
  localparam LEVEL3_N = 8;
  localparam LEVEL4_N = 6;
  localparam LEVEL5_N = 4;
  localparam LEVEL6_N = 3;
  localparam LEVEL7_N = 2;

  // the sum field holds the addend at [75:52] before alignment and the
  // product at [49:2]; bit 77 is the sign of a subtraction
  localparam SUM_W = 77;
  localparam FIELD_W = SUM_W + 1;
  localparam PROD_LSB = 2;
  localparam ADDEND_W = SUM_W - 1;
  localparam ALIGN_W = ADDEND_W + SIG_W;
  localparam SHIFT_W = 7;
  localparam LOW_W = 35;
  localparam HIGH_W = FIELD_W - LOW_W;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 7'd76;

  // exponents of field bit 75 and alignment shifts are kept in ten bits, wide
  // enough for every finite product; the product's bit 75 exponent is ea + eb - 100
  localparam WIDE_EXP_W = 10;
  localparam [WIDE_EXP_W-1:0] ANCHOR_BIAS = 10'd100;
  localparam [WIDE_EXP_W-1:0] EXP_MAX = 10'd255;

  localparam PROBE_LOG2 = 7;
  localparam PROBE_W = 1 << PROBE_LOG2;
  localparam COUNT_W = PROBE_LOG2 + 1;

  localparam [31:0] F32_QNAN = `JV_F32_QNAN;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [EXP_W-1:0] EXP_TOP = EXP_ONES - 1'b1;

  // early overflow mark bounds on the exponent fields
  localparam [EXP_W:0] MARK_PRODUCT_SUM = 9'd380;
  localparam [EXP_W-1:0] MARK_ADDEND = 8'd254;

  function round_up;
    input [RM_W-1:0] rm;
    input sign;
    input lsb;
    input rnd;
    input sticky;
    begin
      case (rm)
        `JV_RM_RNE: round_up = rnd & (sticky | lsb);
        `JV_RM_RDN: round_up = sign & (rnd | sticky);
        `JV_RM_RUP: round_up = ~sign & (rnd | sticky);
        `JV_RM_RMM: round_up = rnd;
        default:    round_up = 1'b0;
      endcase
    end
  endfunction

  // operand fields
  wire             a_sign;
  wire [EXP_W-1:0] a_exp;
  wire [SIG_W-1:0] a_sig;
  wire             a_inf;
  wire             a_nan;
  wire             a_snan;
  wire             b_sign;
  wire [EXP_W-1:0] b_exp;
  wire [SIG_W-1:0] b_sig;
  wire             b_inf;
  wire             b_nan;
  wire             b_snan;
  wire             c_sign;
  wire [EXP_W-1:0] c_exp;
  wire [SIG_W-1:0] c_sig;
  wire             c_inf;
  wire             c_nan;
  wire             c_snan;

  jv_fma_unpack u_unpack_a (
      .value      (in_a),
      .sign       (a_sign),
      .exponent   (a_exp),
      .significand(a_sig),
      .is_inf     (a_inf),
      .is_nan     (a_nan),
      .is_snan    (a_snan)
  );

  jv_fma_unpack u_unpack_b (
      .value      (in_b),
      .sign       (b_sign),
      .exponent   (b_exp),
      .significand(b_sig),
      .is_inf     (b_inf),
      .is_nan     (b_nan),
      .is_snan    (b_snan)
  );

  jv_fma_unpack u_unpack_c (
      .value      (in_c),
      .sign       (c_sign),
      .exponent   (c_exp),
      .significand(c_sig),
      .is_inf     (c_inf),
      .is_nan     (c_nan),
      .is_snan    (c_snan)
  );

  // partial products and the first five compressor levels
  wire [    PP_N*PROD_W-1:0] pp_vectors;
  wire [LEVEL1_N*PROD_W-1:0] tree1_vectors;
  wire [LEVEL2_N*PROD_W-1:0] tree2_vectors;
  wire [LEVEL3_N*PROD_W-1:0] tree3_vectors;
  wire [LEVEL4_N*PROD_W-1:0] tree4_vectors;
  wire [LEVEL5_N*PROD_W-1:0] tree5_vectors;

  genvar row;
  generate
    for (row = 0; row < PP_N; row = row + 1) begin : g_row
      assign pp_vectors[row*PROD_W+:PROD_W] = {{SIG_W{1'b0}}, b_sig & {SIG_W{a_sig[row]}}} << row;
    end
  endgenerate

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(PP_N)
  ) u_tree1 (
      .in_vectors (pp_vectors),
      .out_vectors(tree1_vectors)
  );

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL1_N)
  ) u_tree2 (
      .in_vectors (tree1_vectors),
      .out_vectors(tree2_vectors)
  );

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL2_N)
  ) u_tree3 (
      .in_vectors (tree2_vectors),
      .out_vectors(tree3_vectors)
  );

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL3_N)
  ) u_tree4 (
      .in_vectors (tree3_vectors),
      .out_vectors(tree4_vectors)
  );

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL4_N)
  ) u_tree5 (
      .in_vectors (tree4_vectors),
      .out_vectors(tree5_vectors)
  );

  // alignment shift and the exponent of field bit 75
  wire a_zero = ~|a_sig;
  wire b_zero = ~|b_sig;
  wire prod_zero = a_zero | b_zero;
  wire [WIDE_EXP_W-1:0] prod_anchor = {2'b00, a_exp} + {2'b00, b_exp} - ANCHOR_BIAS;
  wire [WIDE_EXP_W-1:0] shift_raw = prod_anchor - {2'b00, c_exp};
  wire shift_negative = shift_raw[WIDE_EXP_W-1];
  wire align_low = shift_negative | prod_zero;
  wire align_high = ~shift_negative & (shift_raw > {3'b000, SHIFT_MAX});

  wire [   SHIFT_W-1:0] shift_next = align_low ? {SHIFT_W{1'b0}} :
                                     align_high ? SHIFT_MAX : shift_raw[SHIFT_W-1:0];
  wire [WIDE_EXP_W-1:0] anchor_next = align_low ? {2'b00, c_exp} : prod_anchor;

  // special operands
  wire prod_sign = a_sign ^ b_sign;
  wire prod_inf = (a_inf & ~b_nan & ~b_zero) | (b_inf & ~a_nan & ~a_zero);
  wire inf_times_zero = (a_inf & b_zero) | (a_zero & b_inf);
  wire inf_cancel = prod_inf & c_inf & (prod_sign ^ c_sign);
  wire invalid_next = a_snan | b_snan | c_snan | inf_times_zero | inf_cancel;
  wire nan_next = a_nan | b_nan | c_nan | invalid_next;
  wire inf_next = ~nan_next & (prod_inf | c_inf);
  wire inf_sign_next = prod_inf ? prod_sign : c_sign;

  // early overflow mark from the raw exponent fields, kept off the unpack logic of the
  // alignment path; counting a zero field as one changes neither comparison
  wire [EXP_W-1:0] a_field = in_a[FRAC_W+:EXP_W];
  wire [EXP_W-1:0] b_field = in_b[FRAC_W+:EXP_W];
  wire [EXP_W-1:0] c_field = in_c[FRAC_W+:EXP_W];
  wire [EXP_W:0] mark_product_sum = {1'b0, a_field} + {1'b0, b_field};
  assign mark = (mark_product_sum >= MARK_PRODUCT_SUM) | (c_field >= MARK_ADDEND);

  // stage 1
  reg [RM_W-1:0] p1_rm_reg;
  reg p1_prod_sign_reg;
  reg p1_addend_sign_reg;
  reg p1_subtract_reg;
  reg [LEVEL5_N*PROD_W-1:0] p1_tree_reg;
  reg [SIG_W-1:0] p1_addend_reg;
  reg [SHIFT_W-1:0] p1_shift_reg;
  reg [WIDE_EXP_W-1:0] p1_anchor_reg;
  reg p1_nan_reg;
  reg p1_inf_reg;
  reg p1_inf_sign_reg;
  reg p1_invalid_reg;

  always @(posedge clk) begin
    p1_rm_reg          <= in_rm;
    p1_prod_sign_reg   <= prod_sign;
    p1_addend_sign_reg <= c_sign;
    p1_subtract_reg    <= prod_sign ^ c_sign;
    p1_tree_reg        <= tree5_vectors;
    p1_addend_reg      <= c_sig;
    p1_shift_reg       <= shift_next;
    p1_anchor_reg      <= anchor_next;
    p1_nan_reg         <= nan_next;
    p1_inf_reg         <= inf_next;
    p1_inf_sign_reg    <= inf_sign_next;
    p1_invalid_reg     <= invalid_next;
  end

  // last product levels
  wire [LEVEL6_N*PROD_W-1:0] tree6_vectors;
  wire [LEVEL7_N*PROD_W-1:0] tree7_vectors;

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL5_N)
  ) u_tree6 (
      .in_vectors (p1_tree_reg),
      .out_vectors(tree6_vectors)
  );

  jv_fma_csa #(
      .WIDTH   (PROD_W),
      .IN_COUNT(LEVEL6_N)
  ) u_tree7 (
      .in_vectors (tree6_vectors),
      .out_vectors(tree7_vectors)
  );

  // addend alignment; bits shifted below the field only count as sticky
  wire [ALIGN_W-1:0] align_window = {p1_addend_reg, {ADDEND_W{1'b0}}} >> p1_shift_reg;
  wire align_sticky_next = |align_window[SIG_W-1:0];
  wire [FIELD_W-1:0] addend_field = {2'b00, align_window[ALIGN_W-1:SIG_W]};
  wire [FIELD_W-1:0] prod_sum_field = {
    {(FIELD_W - PROD_W - PROD_LSB) {1'b0}}, tree7_vectors[0+:PROD_W], {PROD_LSB{1'b0}}
  };
  wire [FIELD_W-1:0] prod_carry_field = {
    {(FIELD_W - PROD_W - PROD_LSB) {1'b0}}, tree7_vectors[PROD_W+:PROD_W], {PROD_LSB{1'b0}}
  };
  wire [FIELD_W-1:0] addend_term = p1_subtract_reg ? ~addend_field : addend_field;
  wire [3*FIELD_W-1:0] field_terms = {addend_term, prod_carry_field, prod_sum_field};
  wire [2*FIELD_W-1:0] field_vectors;

  jv_fma_csa #(
      .WIDTH   (FIELD_W),
      .IN_COUNT(3)
  ) u_field (
      .in_vectors (field_terms),
      .out_vectors(field_vectors)
  );

  // the carry-propagate add is split over two cycles: the low half here, with
  // and without a carry in, and the high half with carry select next cycle
  wire [FIELD_W-1:0] field_sum = field_vectors[0+:FIELD_W];
  wire [FIELD_W-1:0] field_carry = field_vectors[FIELD_W+:FIELD_W];
  wire [LOW_W:0] low_total_next = {1'b0, field_sum[LOW_W-1:0]} + {1'b0, field_carry[LOW_W-1:0]};
  wire [   LOW_W:0] low_plus_one_next = {1'b0, field_sum[LOW_W-1:0]} +
                                        {1'b0, field_carry[LOW_W-1:0]} + 1'b1;

  // stage 2
  reg [RM_W-1:0] p2_rm_reg;
  reg p2_prod_sign_reg;
  reg p2_addend_sign_reg;
  reg p2_subtract_reg;
  reg [HIGH_W-1:0] p2_high_sum_reg;
  reg [HIGH_W-1:0] p2_high_carry_reg;
  reg [LOW_W:0] p2_low_total_reg;
  reg [LOW_W:0] p2_low_plus_one_reg;
  reg p2_sticky_reg;
  reg [WIDE_EXP_W-1:0] p2_anchor_reg;
  reg p2_nan_reg;
  reg p2_inf_reg;
  reg p2_inf_sign_reg;
  reg p2_invalid_reg;

  always @(posedge clk) begin
    p2_rm_reg           <= p1_rm_reg;
    p2_prod_sign_reg    <= p1_prod_sign_reg;
    p2_addend_sign_reg  <= p1_addend_sign_reg;
    p2_subtract_reg     <= p1_subtract_reg;
    p2_high_sum_reg     <= field_sum[FIELD_W-1:LOW_W];
    p2_high_carry_reg   <= field_carry[FIELD_W-1:LOW_W];
    p2_low_total_reg    <= low_total_next;
    p2_low_plus_one_reg <= low_plus_one_next;
    p2_sticky_reg       <= align_sticky_next;
    p2_anchor_reg       <= p1_anchor_reg;
    p2_nan_reg          <= p1_nan_reg;
    p2_inf_reg          <= p1_inf_reg;
    p2_inf_sign_reg     <= p1_inf_sign_reg;
    p2_invalid_reg      <= p1_invalid_reg;
  end

  // high half of the add; a subtraction forms P + ~C, which is P - C - 1, so
  // the +1 is chosen afterwards and a negative sum is one complement away
  // from C - P; with shifted-out addend bits the truncated P - C - 1 is kept
  wire [HIGH_W-1:0] high_total = p2_high_sum_reg + p2_high_carry_reg;
  wire [HIGH_W-1:0] high_plus_one = p2_high_sum_reg + p2_high_carry_reg + 1'b1;
  wire [FIELD_W-1:0] total = {
    p2_low_total_reg[LOW_W] ? high_plus_one : high_total, p2_low_total_reg[LOW_W-1:0]
  };
  wire [SUM_W-1:0] total_plus_one = {
    p2_low_plus_one_reg[LOW_W] ? high_plus_one[HIGH_W-2:0] : high_total[HIGH_W-2:0],
    p2_low_plus_one_reg[LOW_W-1:0]
  };
  wire negative = p2_subtract_reg & total[FIELD_W-1];
  wire take_plus_one = p2_subtract_reg & ~p2_sticky_reg;
  wire [  SUM_W-1:0] magnitude_next = negative ? ~total[SUM_W-1:0] :
                                      take_plus_one ? total_plus_one :
                                      total[SUM_W-1:0];
  wire sum_sign_next = negative ? p2_addend_sign_reg : p2_prod_sign_reg;
  wire zero_sign_next = p2_subtract_reg ? (p2_rm_reg == `JV_RM_RDN) : p2_prod_sign_reg;

  // stage 3
  reg [RM_W-1:0] p3_rm_reg;
  reg [SUM_W-1:0] p3_magnitude_reg;
  reg p3_sticky_reg;
  reg p3_sum_sign_reg;
  reg p3_zero_sign_reg;
  reg [WIDE_EXP_W-1:0] p3_anchor_reg;
  reg p3_nan_reg;
  reg p3_inf_reg;
  reg p3_inf_sign_reg;
  reg p3_invalid_reg;

  always @(posedge clk) begin
    p3_rm_reg        <= p2_rm_reg;
    p3_magnitude_reg <= magnitude_next;
    p3_sticky_reg    <= p2_sticky_reg;
    p3_sum_sign_reg  <= sum_sign_next;
    p3_zero_sign_reg <= zero_sign_next;
    p3_anchor_reg    <= p2_anchor_reg;
    p3_nan_reg       <= p2_nan_reg;
    p3_inf_reg       <= p2_inf_reg;
    p3_inf_sign_reg  <= p2_inf_sign_reg;
    p3_invalid_reg   <= p2_invalid_reg;
  end

  // normalization; a marker bit at 76 - anchor stops the shift where the
  // exponent reaches the subnormal range, and a bit below the field bounds
  // the count for a zero sum
  wire [  SUM_W-1:0] limit_mask = {1'b1, {(SUM_W - 1) {1'b0}}} >> p3_anchor_reg;
  wire [PROBE_W-1:0] probe = {p3_magnitude_reg | limit_mask, 1'b1, {(PROBE_W - SUM_W - 1) {1'b0}}};
  wire [COUNT_W-1:0] lead_zeros;

  jv_fma_lzc #(
      .LOG2_WIDTH(PROBE_LOG2)
  ) u_lzc (
      .value(probe),
      .count(lead_zeros)
  );

  wire [     SUM_W-1:0] normal_next = p3_magnitude_reg << lead_zeros;
  wire [WIDE_EXP_W-1:0] exp_next = p3_anchor_reg - {{(WIDE_EXP_W - COUNT_W) {1'b0}}, lead_zeros};
  wire                  zero_next = ~|p3_magnitude_reg;
  wire                  sign_next = zero_next ? p3_zero_sign_reg : p3_sum_sign_reg;

  // stage 4
  reg  [      RM_W-1:0] p4_rm_reg;
  reg  [     SUM_W-1:0] p4_normal_reg;
  reg                   p4_sticky_reg;
  reg  [WIDE_EXP_W-1:0] p4_exp_reg;
  reg                   p4_zero_reg;
  reg                   p4_sign_reg;
  reg                   p4_nan_reg;
  reg                   p4_inf_reg;
  reg                   p4_inf_sign_reg;
  reg                   p4_invalid_reg;

  always @(posedge clk) begin
    p4_rm_reg       <= p3_rm_reg;
    p4_normal_reg   <= normal_next;
    p4_sticky_reg   <= p3_sticky_reg;
    p4_exp_reg      <= exp_next;
    p4_zero_reg     <= zero_next;
    p4_sign_reg     <= sign_next;
    p4_nan_reg      <= p3_nan_reg;
    p4_inf_reg      <= p3_inf_reg;
    p4_inf_sign_reg <= p3_inf_sign_reg;
    p4_invalid_reg  <= p3_invalid_reg;
  end

  // rounding; p4_exp_reg is the biased exponent less one, so the hidden bit
  // and a carry out of the fraction both step it up
  wire [SIG_W-1:0] significand = p4_normal_reg[SUM_W-1-:SIG_W];
  wire lsb = p4_normal_reg[SUM_W-SIG_W];
  wire rnd = p4_normal_reg[SUM_W-SIG_W-1];
  wire sticky = p4_sticky_reg | (|p4_normal_reg[SUM_W-SIG_W-2:0]);
  wire inexact = rnd | sticky;
  wire increment = round_up(p4_rm_reg, p4_sign_reg, lsb, rnd, sticky);

  wire [SIG_W-1:0] fraction_sum = {1'b0, significand[FRAC_W-1:0]} + {{FRAC_W{1'b0}}, increment};
  wire [WIDE_EXP_W-1:0] exp_rounded = p4_exp_reg + {{(WIDE_EXP_W - 1) {1'b0}}, significand[FRAC_W]} +
                                      {{(WIDE_EXP_W - 1) {1'b0}}, fraction_sum[FRAC_W]};
  wire overflow = exp_rounded >= EXP_MAX;

  // tininess after rounding: a subnormal-range result is tiny unless it is
  // 24 ones below 2**-126 that round up at full precision
  wire wide_lsb = p4_normal_reg[SUM_W-SIG_W-1];
  wire wide_rnd = p4_normal_reg[SUM_W-SIG_W-2];
  wire wide_sticky = p4_sticky_reg | (|p4_normal_reg[SUM_W-SIG_W-3:0]);
  wire wide_carry = (&p4_normal_reg[SUM_W-2-:SIG_W]) & round_up(
      p4_rm_reg, p4_sign_reg, wide_lsb, wide_rnd, wide_sticky
  );
  wire tiny = ~significand[FRAC_W] & ~wide_carry;

  wire             overflow_to_inf = (p4_rm_reg == `JV_RM_RNE) | (p4_rm_reg == `JV_RM_RMM) |
                                     ((p4_rm_reg == `JV_RM_RUP) & ~p4_sign_reg) |
                                     ((p4_rm_reg == `JV_RM_RDN) & p4_sign_reg);

  always @* begin
    flags = {FLAG_W{1'b0}};
    if (p4_nan_reg) begin
      result = F32_QNAN;
      flags[`JV_FLAG_NV] = p4_invalid_reg;
    end else if (p4_inf_reg) begin
      result = {p4_inf_sign_reg, EXP_ONES, {FRAC_W{1'b0}}};
    end else if (p4_zero_reg) begin
      result = {p4_sign_reg, {(EXP_W + FRAC_W) {1'b0}}};
    end else if (overflow) begin
      result = overflow_to_inf ? {p4_sign_reg, EXP_ONES, {FRAC_W{1'b0}}} :
                                 {p4_sign_reg, EXP_TOP, {FRAC_W{1'b1}}};
      flags[`JV_FLAG_OF] = 1'b1;
      flags[`JV_FLAG_NX] = 1'b1;
    end else begin
      result = {p4_sign_reg, exp_rounded[EXP_W-1:0], fraction_sum[FRAC_W-1:0]};
      flags[`JV_FLAG_NX] = inexact;
      flags[`JV_FLAG_UF] = tiny & inexact;
    end
  end

endmodule
