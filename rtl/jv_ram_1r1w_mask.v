module jv_ram_1r1w_mask #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [        WIDTH-1:0] wr_mask
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_ADDR_W = 6;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_N = WIDTH / MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] macro_rd_addr;
  wire [MACRO_ADDR_W-1:0] macro_wr_addr;

  // shallow arrays use the low rows
  generate
    if (ADDR_W < MACRO_ADDR_W) begin : g_pad
      assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
    end else begin : g_full
      assign macro_rd_addr = rd_addr;
      assign macro_wr_addr = wr_addr;
    end
  endgenerate

  // macros side by side, each bit written only where its mask bit is set
  genvar column;
  generate
    for (column = 0; column < MACRO_N; column = column + 1) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .wen_in   (wr_en),
          .raddr_in (macro_rd_addr),
          .waddr_in (macro_wr_addr),
          .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  endgenerate

endmodule
