`include "jv_defs.vh"

module jv_vrf (
    input  wire                             clk,
    input  wire [           `JV_PORT_N-1:0] rd_en,
    input  wire [ `JV_PORT_N*`JV_ROW_W-1:0] rd_row,
    output wire [`JV_PORT_N*`JV_HALF_W-1:0] rd_data,
    input  wire [           `JV_PORT_N-1:0] wr_en,
    input  wire [ `JV_PORT_N*`JV_ROW_W-1:0] wr_row,
    input  wire [`JV_PORT_N*`JV_HALF_W-1:0] wr_data
);

  localparam ROW_W = `JV_ROW_W;
  localparam HALF_W = `JV_HALF_W;

  // one ram per bank half
  genvar port;
  generate
    for (port = 0; port < `JV_PORT_N; port = port + 1) begin : g_port
      // the macros are not read at the row written in the same cycle, and the read data are
      // then undefined. only a write-buffer drain meets a read this way, and the scheduler
      // takes that read's data from the buffer entry
      wire same_row = wr_en[port] & (rd_row[port*ROW_W+:ROW_W] == wr_row[port*ROW_W+:ROW_W]);

      jv_ram_1r1w #(
          .DEPTH(1 << ROW_W),
          .WIDTH(HALF_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en[port] & ~same_row),
          .rd_addr(rd_row[port*ROW_W+:ROW_W]),
          .rd_data(rd_data[port*HALF_W+:HALF_W]),
          .wr_en  (wr_en[port]),
          .wr_addr(wr_row[port*ROW_W+:ROW_W]),
          .wr_data(wr_data[port*HALF_W+:HALF_W])
      );
    end
  endgenerate

endmodule
