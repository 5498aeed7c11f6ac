`include "jv_defs.vh"

module jv_cvt_room_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  disp_valid,
    input wire [`JV_DISP_W-1:0] disp_bus,
    input wire                  cvt_done_valid,
    input wire [`JV_DONE_W-1:0] cvt_done,
    input wire [ `JV_CTX_N-1:0] flush,
    input wire [ `JV_CTX_N-1:0] cvt_room
);

  localparam integer COUNT_W = 8;

  import "DPI-C" function void jv_cvt_room_state(input int room);
  import "DPI-C" function void jv_chk_fail(
    input string what,
    input int ctx
  );

  wire [`JV_UOPC_W-1:0] opcode = disp_bus[`JV_DISP_OPC];
  wire two_groups = opcode == `JV_UOPC_CVT_N || opcode == `JV_UOPC_CVT_W;
  wire one_group = opcode == `JV_UOPC_MOV;

  always @(posedge clk) begin
    if (rst_n) jv_cvt_room_state(int'(cvt_room));
  end

  genvar c;
  for (c = 0; c < `JV_CTX_N; c = c + 1) begin : g_ctx
    wire dispatch = disp_valid && disp_bus[`JV_DISP_CTX] == c && (two_groups || one_group);
    wire done = cvt_done_valid && cvt_done[`JV_DONE_CTX] == c;
    reg [COUNT_W-1:0] groups_open_reg;

    // convert groups dispatched and not yet reported done
    always @(posedge clk) begin
      if (!rst_n || flush[c]) begin
        groups_open_reg <= {COUNT_W{1'b0}};
      end else begin
        groups_open_reg <= groups_open_reg + (dispatch ? (two_groups ? 8'd2 : 8'd1) : 8'd0) -
            COUNT_W'(done);
      end
    end

    // every op of a full queue still has a group that has not reported done
    cvt_room_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cvt_room[c] && !flush[c] |-> groups_open_reg >= COUNT_W'(`JV_UQ_DEPTH))
    else jv_chk_fail("cvt_room_full", c);
  end

endmodule

bind jv_top jv_cvt_room_chk u_cvt_room_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .disp_valid    (disp_valid),
    .disp_bus      (disp_bus),
    .cvt_done_valid(cvt_done_valid),
    .cvt_done      (cvt_done),
    .flush         (flush),
    .cvt_room      (cvt_room)
);
