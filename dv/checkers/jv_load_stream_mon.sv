`include "jv_defs.vh"

module jv_load_stream_mon (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_axis_load_tvalid,
    input wire                 s_axis_load_tready,
    input wire [`JV_CTX_W-1:0] s_axis_load_tid
);

  import "DPI-C" function void jv_load_stream_state(
    input int valid,
    input int ready,
    input int ctx
  );

  always @(posedge clk) begin
    if (rst_n) begin
      jv_load_stream_state(int'(s_axis_load_tvalid), int'(s_axis_load_tready),
                           int'(s_axis_load_tid));
    end
  end

endmodule

bind jv_top jv_load_stream_mon u_load_stream_mon (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_load_tvalid(s_axis_load_tvalid),
    .s_axis_load_tready(s_axis_load_tready),
    .s_axis_load_tid   (s_axis_load_tid)
);
