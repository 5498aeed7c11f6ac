module jv_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_ADDR_W = 6;
  localparam MACRO_DEPTH = 64;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_N = WIDTH / MACRO_WIDTH;
  localparam ROW_N = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;

  wire [MACRO_ADDR_W-1:0] macro_rd_addr;
  wire [MACRO_ADDR_W-1:0] macro_wr_addr;
  wire [       ROW_N-1:0] row_rd_en;
  wire [       ROW_N-1:0] row_wr_en;
  wire [ ROW_N*WIDTH-1:0] row_rd_data;

  // shallow arrays use the low rows
  generate
    if (ADDR_W < MACRO_ADDR_W) begin : g_pad
      assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
    end else begin : g_full
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
    end
  endgenerate

  // deep arrays stack rows of macros, picked by the high address bits
  generate
    if (ROW_N == 1) begin : g_one_row
      assign row_rd_en = rd_en;
      assign row_wr_en = wr_en;
      assign rd_data   = row_rd_data;
    end else begin : g_rows
      localparam ROW_W = ADDR_W - MACRO_ADDR_W;

      wire [ROW_W-1:0] rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      wire [ROW_W-1:0] wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      reg  [ROW_W-1:0] rd_row_reg;
      genvar row;

      for (row = 0; row < ROW_N; row = row + 1) begin : g_row_select
        assign row_rd_en[row] = rd_en && (rd_row == row);
        assign row_wr_en[row] = wr_en && (wr_row == row);
      end

      // the row of the last read drives the output, which then holds between
      // reads as a macro's output does; it is data path state and is not reset
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      assign rd_data = row_rd_data[rd_row_reg*WIDTH+:WIDTH];
    end
  endgenerate

  // macros side by side, first row
  genvar column;
  generate
    for (column = 0; column < MACRO_N; column = column + 1) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (row_rd_en[0]),
          .wen_in   (row_wr_en[0]),
          .raddr_in (macro_rd_addr),
          .waddr_in (macro_wr_addr),
          .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(row_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  endgenerate

  // further rows
  genvar stacked_row;
  genvar part;
  generate
    for (stacked_row = 1; stacked_row < ROW_N; stacked_row = stacked_row + 1) begin : g_stacked_row
      for (part = 0; part < MACRO_N; part = part + 1) begin : g_part
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_rd_en[stacked_row]),
            .wen_in   (row_wr_en[stacked_row]),
            .raddr_in (macro_rd_addr),
            .waddr_in (macro_wr_addr),
            .wdata_in (wr_data[part*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(row_rd_data[(stacked_row*MACRO_N+part)*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

endmodule
