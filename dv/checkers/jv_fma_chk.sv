`include "jv_defs.vh"

module jv_fma_chk #(
    parameter TAG_W = `JV_XTAG_W
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `JV_CTX_N-1:0] flush,
    input wire                             in_valid,
    input wire [                TAG_W-1:0] in_tag,
    input wire [             `JV_RM_W-1:0] in_rm,
    input wire                             out_valid,
    input wire [                TAG_W-1:0] out_tag,
    input wire [             `JV_VLEN-1:0] out_result,
    input wire [           `JV_FLAG_W-1:0] out_flags,
    input wire                             out_ovf,
    input wire [           `JV_LANE_W-1:0] out_ovf_lane,
    input wire                             mark,
    input wire                             last_valid,
    input wire [           `JV_LANE_N-1:0] lane_mark,
    input wire [`JV_LANE_N*`JV_FLAG_W-1:0] lane_flags
);

  localparam LATENCY = 5;
  localparam LANE_N = `JV_LANE_N;
  localparam F32_W = `JV_VLEN / LANE_N;

  default clocking cb @(posedge clk);
  endclocking

  // context masks and the cycles a group spends inside the unit
  wire [`JV_CTX_N-1:0] in_ctx_mask = `JV_CTX_N'(1) << in_tag[`JV_XTAG_CTX];
  wire [`JV_CTX_N-1:0] out_ctx_mask = `JV_CTX_N'(1) << out_tag[`JV_XTAG_CTX];
  wire [`JV_CTX_N-1:0] flush_window = flush | $past(
      flush
  ) | $past(
      flush, 2
  ) | $past(
      flush, 3
  ) | $past(
      flush, 4
  ) | $past(
      flush, 5
  );
  wire reset_window = !rst_n || !$past(
      rst_n
  ) || !$past(
      rst_n, 2
  ) || !$past(
      rst_n, 3
  ) || !$past(
      rst_n, 4
  ) || !$past(
      rst_n, 5
  );

  // lane result classes
  function automatic logic nans_canonical(input logic [`JV_VLEN-1:0] result);
    logic ok;
    ok = 1'b1;
    for (int lane = 0; lane < LANE_N; lane++) begin
      if (&result[lane*F32_W+23+:8] && |result[lane*F32_W+:23]) begin
        ok &= result[lane*F32_W+:F32_W] == `JV_F32_QNAN;
      end
    end
    return ok;
  endfunction

  function automatic logic any_nan(input logic [`JV_VLEN-1:0] result);
    logic found;
    found = 1'b0;
    for (int lane = 0; lane < LANE_N; lane++) begin
      found |= result[lane*F32_W+:F32_W] == `JV_F32_QNAN;
    end
    return found;
  endfunction

  wire [F32_W-2:0] ovf_magnitude = out_result[out_ovf_lane*F32_W+:F32_W-1];

  // requests
  a_rm :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_rm <= `JV_RM_RMM);
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (flush & $past(flush)) == '0);
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      in_valid
  ) && !$isunknown(
      flush
  ) && (!in_valid || !$isunknown(
      {in_tag, in_rm}
  )));

  // five-cycle pipe with flush
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid);
  a_origin :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid, LATENCY
  ) && out_tag == $past(
      in_tag, LATENCY
  ));
  a_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (flush_window & out_ctx_mask) == '0);
  a_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_valid, LATENCY
  ) && !reset_window && (flush_window & $past(
      in_ctx_mask, LATENCY
  )) == '0 |-> out_valid);
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      out_valid
  ) && (!out_valid || !$isunknown(
      {out_tag, out_flags, out_ovf, out_ovf_lane}
  )));

  // result and flag rules
  a_quiet_flags :
  assert property (@(posedge clk) !out_valid |-> out_flags == '0 && !out_ovf && out_ovf_lane == '0);
  a_no_dz :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out_flags[`JV_FLAG_DZ]);
  a_ovf_is_of :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_ovf == out_flags[`JV_FLAG_OF]);
  a_nx_with_of_uf :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && (out_flags[`JV_FLAG_OF] || out_flags[`JV_FLAG_UF]) |-> out_flags[`JV_FLAG_NX]);
  a_ovf_lane_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_ovf |-> ovf_magnitude == 31'h7f800000 || ovf_magnitude == 31'h7f7fffff);
  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> nans_canonical(out_result));
  a_nv_gives_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_flags[`JV_FLAG_NV] |-> any_nan(
      out_result
  ));

  // early overflow mark: every group and every lane that overflows was marked in its first stage
  a_mark_origin :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> $past(in_valid));
  a_mark_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !mark);
  a_mark_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ovf |-> $past(
      mark, LATENCY - 1
  ));

  genvar lane;
  generate
    for (lane = 0; lane < LANE_N; lane = lane + 1) begin : g_lane
      a_lane_mark_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        last_valid && lane_flags[lane*`JV_FLAG_W+`JV_FLAG_OF] |-> $past(
          lane_mark[lane], LATENCY - 1
      ));
    end
  endgenerate

endmodule

bind jv_fma jv_fma_chk #(.TAG_W(TAG_W)) u_jv_fma_chk (.*);
