`include "jv_defs.vh"

module jv_vrf_chk (
    input wire                            clk,
    input wire [          `JV_PORT_N-1:0] rd_en,
    input wire [`JV_PORT_N*`JV_ROW_W-1:0] rd_row,
    input wire [          `JV_PORT_N-1:0] wr_en,
    input wire [`JV_PORT_N*`JV_ROW_W-1:0] wr_row
);

  // rows below the row count; checks start at the second edge because the first
  // samples the scheduler before its reset
  genvar port;
  generate
    for (port = 0; port < `JV_PORT_N; port = port + 1) begin : g_port
      wire [`JV_ROW_W-1:0] read_row = rd_row[port*`JV_ROW_W+:`JV_ROW_W];
      wire [`JV_ROW_W-1:0] write_row = wr_row[port*`JV_ROW_W+:`JV_ROW_W];

      a_rd_row :
      assert property (@(posedge clk) ##1 !rd_en[port] || int'(read_row) < `JV_ROW_N);
      a_wr_row :
      assert property (@(posedge clk) ##1 !wr_en[port] || int'(write_row) < `JV_ROW_N);
    end
  endgenerate

endmodule

bind jv_vrf jv_vrf_chk u_jv_vrf_chk (.*);
