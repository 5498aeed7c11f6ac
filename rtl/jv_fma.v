`include "jv_defs.vh"

module jv_fma #(
    parameter TAG_W = `JV_XTAG_W
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ `JV_CTX_N-1:0] flush,
    input  wire                  in_valid,
    input  wire [     TAG_W-1:0] in_tag,
    input  wire [  `JV_RM_W-1:0] in_rm,
    input  wire [  `JV_VLEN-1:0] in_a,
    input  wire [  `JV_VLEN-1:0] in_b,
    input  wire [  `JV_VLEN-1:0] in_c,
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [  `JV_VLEN-1:0] out_result,
    output wire [`JV_FLAG_W-1:0] out_flags,
    output wire                  out_ovf,
    output wire [`JV_LANE_W-1:0] out_ovf_lane,
    output wire                  mark
);

  localparam LANE_N = `JV_LANE_N;
  localparam LANE_W = `JV_LANE_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam CTX_N = `JV_CTX_N;
  localparam F32_W = `JV_VLEN / LANE_N;
  localparam STAGE_N = 4;

  // lane pipelines, rounded in the last cycle ahead of the output stage
  wire [     `JV_VLEN-1:0] lane_result;
  wire [LANE_N*FLAG_W-1:0] lane_flags;
  wire [       LANE_N-1:0] lane_mark;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin : g_lane
      jv_fma_lane u_lane (
          .clk   (clk),
          .in_rm (in_rm),
          .in_a  (in_a[lane*F32_W+:F32_W]),
          .in_b  (in_b[lane*F32_W+:F32_W]),
          .in_c  (in_c[lane*F32_W+:F32_W]),
          .result(lane_result[lane*F32_W+:F32_W]),
          .flags (lane_flags[lane*FLAG_W+:FLAG_W]),
          .mark  (lane_mark[lane])
      );
    end
  endgenerate

  // valid and tag through the lane stages; a flush drops its context's groups
  reg     [      STAGE_N-1:0] stage_valid_reg;
  reg     [      STAGE_N-1:0] stage_valid_next;
  reg     [STAGE_N*TAG_W-1:0] stage_tag_reg;
  wire    [STAGE_N*TAG_W-1:0] stage_tag_next = {stage_tag_reg[(STAGE_N-1)*TAG_W-1:0], in_tag};
  wire    [        CTX_N-1:0] in_ctx_mask = {{(CTX_N - 1) {1'b0}}, 1'b1} << in_tag[`JV_XTAG_CTX];

  integer                     stage;

  always @* begin
    stage_valid_next[0] = in_valid & ~|(flush & in_ctx_mask);
    for (stage = 1; stage < STAGE_N; stage = stage + 1) begin
      stage_valid_next[stage] = stage_valid_reg[stage-1] &
                                ~flush[stage_tag_reg[(stage-1)*TAG_W+:`JV_CTX_W]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGE_N{1'b0}};
      stage_tag_reg   <= {(STAGE_N * TAG_W) {1'b0}};
    end else begin
      stage_valid_reg <= stage_valid_next;
      stage_tag_reg   <= stage_tag_next;
    end
  end

  // the scheduler reads the mark in its select path, so nothing follows the stage-1 registers
  reg group_mark_reg;

  always @(posedge clk) begin
    group_mark_reg <= |lane_mark;
  end

  assign mark = stage_valid_reg[0] & group_mark_reg;

  // group flags and the lowest overflowing lane
  wire                 last_valid = stage_valid_reg[STAGE_N-1];
  wire    [ TAG_W-1:0] last_tag = stage_tag_reg[(STAGE_N-1)*TAG_W+:TAG_W];
  reg     [FLAG_W-1:0] group_flags;
  reg     [LANE_N-1:0] lane_overflow;
  reg     [LANE_W-1:0] lowest_lane;

  integer              lane_index;

  always @* begin
    group_flags = {FLAG_W{1'b0}};
    for (lane_index = 0; lane_index < LANE_N; lane_index = lane_index + 1) begin
      group_flags = group_flags | lane_flags[lane_index*FLAG_W+:FLAG_W];
      lane_overflow[lane_index] = lane_flags[lane_index*FLAG_W+`JV_FLAG_OF];
    end

    lowest_lane = {LANE_W{1'b0}};
    for (lane_index = LANE_N - 1; lane_index >= 0; lane_index = lane_index - 1) begin
      if (lane_overflow[lane_index]) begin
        lowest_lane = lane_index[LANE_W-1:0];
      end
    end
  end

  // output stage
  reg                 out_valid_reg;
  wire                out_valid_next = last_valid & ~flush[last_tag[`JV_XTAG_CTX]];
  reg  [   TAG_W-1:0] out_tag_reg;
  reg  [`JV_VLEN-1:0] out_result_reg;
  reg  [  FLAG_W-1:0] out_flags_reg;
  wire [  FLAG_W-1:0] out_flags_next = last_valid ? group_flags : {FLAG_W{1'b0}};
  reg                 out_ovf_reg;
  wire                out_ovf_next = last_valid & (|lane_overflow);
  reg  [  LANE_W-1:0] out_ovf_lane_reg;
  wire [  LANE_W-1:0] out_ovf_lane_next = last_valid ? lowest_lane : {LANE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_tag_reg      <= {TAG_W{1'b0}};
      out_flags_reg    <= {FLAG_W{1'b0}};
      out_ovf_reg      <= 1'b0;
      out_ovf_lane_reg <= {LANE_W{1'b0}};
    end else begin
      out_valid_reg    <= out_valid_next;
      out_tag_reg      <= last_tag;
      out_flags_reg    <= out_flags_next;
      out_ovf_reg      <= out_ovf_next;
      out_ovf_lane_reg <= out_ovf_lane_next;
    end
  end

  always @(posedge clk) begin
    out_result_reg <= lane_result;
  end

  // a flush or a reset in the writeback cycle still squashes the group and its flags on
  // their way out
  assign out_valid    = rst_n & out_valid_reg & ~flush[out_tag_reg[`JV_XTAG_CTX]];
  assign out_tag      = out_tag_reg;
  assign out_result   = out_result_reg;
  assign out_flags    = {FLAG_W{out_valid}} & out_flags_reg;
  assign out_ovf      = out_valid & out_ovf_reg;
  assign out_ovf_lane = {LANE_W{out_valid}} & out_ovf_lane_reg;

endmodule
