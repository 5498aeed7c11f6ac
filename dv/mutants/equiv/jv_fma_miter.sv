`include "jv_defs.vh"

module jv_fma_miter (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`JV_CTX_N-1:0] flush,
    input wire                 in_valid,
    input wire [`JV_XTAG_W-1:0] in_tag,
    input wire [  `JV_RM_W-1:0] in_rm,
    input wire [  `JV_VLEN-1:0] in_a,
    input wire [  `JV_VLEN-1:0] in_b,
    input wire [  `JV_VLEN-1:0] in_c
);

  localparam OUT_W = 1 + `JV_XTAG_W + `JV_VLEN + `JV_FLAG_W + 1 + `JV_LANE_W + 1;

  wire [OUT_W-1:0] out_ref;
  wire [OUT_W-1:0] out_mut;

  jv_fma u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (in_valid),
      .in_tag      (in_tag),
      .in_rm       (in_rm),
      .in_a        (in_a),
      .in_b        (in_b),
      .in_c        (in_c),
      .out_valid   (out_ref[0]),
      .out_tag     (out_ref[1+:`JV_XTAG_W]),
      .out_result  (out_ref[1+`JV_XTAG_W+:`JV_VLEN]),
      .out_flags   (out_ref[1+`JV_XTAG_W+`JV_VLEN+:`JV_FLAG_W]),
      .out_ovf     (out_ref[1+`JV_XTAG_W+`JV_VLEN+`JV_FLAG_W]),
      .out_ovf_lane(out_ref[2+`JV_XTAG_W+`JV_VLEN+`JV_FLAG_W+:`JV_LANE_W]),
      .mark        (out_ref[OUT_W-1])
  );

  jv_fma_mutant u_mut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (in_valid),
      .in_tag      (in_tag),
      .in_rm       (in_rm),
      .in_a        (in_a),
      .in_b        (in_b),
      .in_c        (in_c),
      .out_valid   (out_mut[0]),
      .out_tag     (out_mut[1+:`JV_XTAG_W]),
      .out_result  (out_mut[1+`JV_XTAG_W+:`JV_VLEN]),
      .out_flags   (out_mut[1+`JV_XTAG_W+`JV_VLEN+:`JV_FLAG_W]),
      .out_ovf     (out_mut[1+`JV_XTAG_W+`JV_VLEN+`JV_FLAG_W]),
      .out_ovf_lane(out_mut[2+`JV_XTAG_W+`JV_VLEN+`JV_FLAG_W+:`JV_LANE_W]),
      .mark        (out_mut[OUT_W-1])
  );

  // both start in reset, and every output agrees in every cycle after it
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    if (!started_reg) assume (!rst_n);
    if (started_reg && rst_n) assert (out_ref == out_mut);
  end

endmodule
