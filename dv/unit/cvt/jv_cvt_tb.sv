`include "jv_defs.vh"

module jv_cvt_tb (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [            `JV_CTX_N-1:0] cvt_flush,
    input  wire                             cvt_in_valid,
    input  wire [           `JV_XTAG_W-1:0] cvt_in_tag,
    input  wire [           `JV_CVTK_W-1:0] cvt_in_kind,
    input  wire [             `JV_RM_W-1:0] cvt_in_rm,
    input  wire [             `JV_VLEN-1:0] cvt_in_data,
    output wire                             cvt_out_valid,
    output wire [           `JV_XTAG_W-1:0] cvt_out_tag,
    output wire [           `JV_CVTK_W-1:0] cvt_out_kind,
    output wire [             `JV_VLEN-1:0] cvt_out_result,
    output wire [           `JV_FLAG_W-1:0] cvt_out_flags,
    output wire                             cvt_out_ovf,
    output wire [           `JV_LANE_W-1:0] cvt_out_ovf_lane,
    input  wire [           `JV_PORT_N-1:0] vrf_rd_en,
    input  wire [ `JV_PORT_N*`JV_ROW_W-1:0] vrf_rd_row,
    output wire [`JV_PORT_N*`JV_HALF_W-1:0] vrf_rd_data,
    input  wire [           `JV_PORT_N-1:0] vrf_wr_en,
    input  wire [ `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row,
    input  wire [`JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data,
    input  wire                             ram_rd_en,
    input  wire [                      3:0] ram_rd_addr,
    output wire [                    127:0] ram_rd_data,
    input  wire                             ram_wr_en,
    input  wire [                      3:0] ram_wr_addr,
    input  wire [                    127:0] ram_wr_data
);

  jv_cvt u_cvt (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (cvt_flush),
      .in_valid    (cvt_in_valid),
      .in_tag      (cvt_in_tag),
      .in_kind     (cvt_in_kind),
      .in_rm       (cvt_in_rm),
      .in_data     (cvt_in_data),
      .out_valid   (cvt_out_valid),
      .out_tag     (cvt_out_tag),
      .out_kind    (cvt_out_kind),
      .out_result  (cvt_out_result),
      .out_flags   (cvt_out_flags),
      .out_ovf     (cvt_out_ovf),
      .out_ovf_lane(cvt_out_ovf_lane)
  );

  jv_vrf u_vrf (
      .clk    (clk),
      .rd_en  (vrf_rd_en),
      .rd_row (vrf_rd_row),
      .rd_data(vrf_rd_data),
      .wr_en  (vrf_wr_en),
      .wr_row (vrf_wr_row),
      .wr_data(vrf_wr_data)
  );

  // a shallow, narrow wrapper as the landing ram would not use it
  jv_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(128)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

endmodule
