`include "jv_defs.vh"

module jv_cvt #(
    parameter TAG_W = `JV_XTAG_W
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ `JV_CTX_N-1:0] flush,
    input  wire                  in_valid,
    input  wire [     TAG_W-1:0] in_tag,
    input  wire [`JV_CVTK_W-1:0] in_kind,
    input  wire [  `JV_RM_W-1:0] in_rm,
    input  wire [  `JV_VLEN-1:0] in_data,
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [`JV_CVTK_W-1:0] out_kind,
    output wire [  `JV_VLEN-1:0] out_result,
    output wire [`JV_FLAG_W-1:0] out_flags,
    output wire                  out_ovf,
    output wire [`JV_LANE_W-1:0] out_ovf_lane
);

  localparam LANE_N = `JV_LANE_N;
  localparam FLAG_W = `JV_FLAG_W;
  localparam F32_W = `JV_VLEN / LANE_N;
  localparam BF16_W = `JV_HALF_W / LANE_N;

  // lane stage
  reg                         lane_valid_reg;
  reg                         lane_valid_next;
  reg     [        TAG_W-1:0] lane_tag_reg;
  reg     [   `JV_CVTK_W-1:0] lane_kind_reg;
  reg     [     `JV_VLEN-1:0] lane_result_reg;
  reg     [     `JV_VLEN-1:0] lane_result_next;
  reg     [LANE_N*FLAG_W-1:0] lane_flags_reg;
  reg     [LANE_N*FLAG_W-1:0] lane_flags_next;

  // output stage
  reg                         out_valid_reg;
  reg                         out_valid_next;
  reg     [        TAG_W-1:0] out_tag_reg;
  reg     [   `JV_CVTK_W-1:0] out_kind_reg;
  reg     [     `JV_VLEN-1:0] out_result_reg;
  reg     [       FLAG_W-1:0] out_flags_reg;
  reg     [       FLAG_W-1:0] out_flags_next;
  reg                         out_ovf_reg;
  reg     [   `JV_LANE_W-1:0] out_ovf_lane_reg;
  reg     [   `JV_LANE_W-1:0] out_ovf_lane_next;

  wire    [   `JV_HALF_W-1:0] narrow_result;
  wire    [LANE_N*FLAG_W-1:0] narrow_flags;
  wire    [     `JV_VLEN-1:0] widen_result;
  wire    [LANE_N*FLAG_W-1:0] widen_flags;

  integer                     lane_index;

  // per-lane converts
  genvar lane;
  generate
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin : g_lane
      jv_cvt_lane u_lane (
          .rm          (in_rm),
          .narrow_in   (in_data[lane*F32_W+:F32_W]),
          .widen_in    (in_data[lane*BF16_W+:BF16_W]),
          .narrow_out  (narrow_result[lane*BF16_W+:BF16_W]),
          .narrow_flags(narrow_flags[lane*FLAG_W+:FLAG_W]),
          .widen_out   (widen_result[lane*F32_W+:F32_W]),
          .widen_flags (widen_flags[lane*FLAG_W+:FLAG_W])
      );
    end
  endgenerate

  always @* begin
    lane_valid_next = in_valid & ~flush[in_tag[`JV_XTAG_CTX]];

    case (in_kind)
      `JV_CVTK_NARROW: begin
        lane_result_next = {{(`JV_VLEN - `JV_HALF_W) {1'b0}}, narrow_result};
        lane_flags_next  = narrow_flags;
      end
      `JV_CVTK_WIDEN: begin
        lane_result_next = widen_result;
        lane_flags_next  = widen_flags;
      end
      default: begin
        lane_result_next = in_data;
        lane_flags_next  = {(LANE_N * FLAG_W) {1'b0}};
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= lane_valid_next;
    end
  end

  always @(posedge clk) begin
    lane_tag_reg    <= in_tag;
    lane_kind_reg   <= in_kind;
    lane_result_reg <= lane_result_next;
    lane_flags_reg  <= lane_flags_next;
  end

  // group flags and lowest overflowing lane
  always @* begin
    out_valid_next = lane_valid_reg & ~flush[lane_tag_reg[`JV_XTAG_CTX]];

    out_flags_next = {FLAG_W{1'b0}};
    for (lane_index = 0; lane_index < LANE_N; lane_index = lane_index + 1) begin
      out_flags_next = out_flags_next | lane_flags_reg[lane_index*FLAG_W+:FLAG_W];
    end

    out_ovf_lane_next = {`JV_LANE_W{1'b0}};
    for (lane_index = LANE_N - 1; lane_index >= 0; lane_index = lane_index - 1) begin
      if (lane_flags_reg[lane_index*FLAG_W+`JV_FLAG_OF]) begin
        out_ovf_lane_next = lane_index[`JV_LANE_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_tag_reg      <= lane_tag_reg;
    out_kind_reg     <= lane_kind_reg;
    out_result_reg   <= lane_result_reg;
    out_flags_reg    <= out_flags_next;
    out_ovf_reg      <= out_flags_next[`JV_FLAG_OF];
    out_ovf_lane_reg <= out_ovf_lane_next;
  end

  // a flush in the output cycle still cancels the group
  assign out_valid    = out_valid_reg & rst_n & ~flush[out_tag_reg[`JV_XTAG_CTX]];
  assign out_tag      = out_tag_reg;
  assign out_kind     = out_kind_reg;
  assign out_result   = out_result_reg;
  assign out_flags    = out_flags_reg;
  assign out_ovf      = out_ovf_reg;
  assign out_ovf_lane = out_ovf_lane_reg;

endmodule
