`include "jv_defs.vh"

module jv_cvt_chk #(
    parameter TAG_W = `JV_XTAG_W
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [ `JV_CTX_N-1:0] flush,
    input wire                  in_valid,
    input wire [     TAG_W-1:0] in_tag,
    input wire [`JV_CVTK_W-1:0] in_kind,
    input wire [  `JV_RM_W-1:0] in_rm,
    input wire [  `JV_VLEN-1:0] in_data,
    input wire                  out_valid,
    input wire [     TAG_W-1:0] out_tag,
    input wire [`JV_CVTK_W-1:0] out_kind,
    input wire [  `JV_VLEN-1:0] out_result,
    input wire [`JV_FLAG_W-1:0] out_flags,
    input wire                  out_ovf
);

  default clocking cb @(posedge clk);
  endclocking

  wire [ `JV_CTX_N-1:0] in_ctx_mask = `JV_CTX_N'(1) << in_tag[`JV_XTAG_CTX];
  wire [ `JV_CTX_N-1:0] out_ctx_mask = `JV_CTX_N'(1) << out_tag[`JV_XTAG_CTX];
  wire [ `JV_CTX_N-1:0] flush_window = flush | $past(flush) | $past(flush, 2);
  wire                  reset_window = !rst_n || !$past(rst_n) || !$past(rst_n, 2);

  // the group that entered two cycles ago
  wire                  sent_valid = $past(in_valid, 2);
  wire [     TAG_W-1:0] sent_tag = $past(in_tag, 2);
  wire [`JV_CVTK_W-1:0] sent_kind = $past(in_kind, 2);
  wire [  `JV_VLEN-1:0] sent_data = $past(in_data, 2);
  wire [ `JV_CTX_N-1:0] sent_ctx_mask = $past(in_ctx_mask, 2);

  // requests
  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_kind != 2'd3);
  a_rm :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_kind == `JV_CVTK_NARROW |-> in_rm <= `JV_RM_RMM);

  // two-cycle pipe with flush
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid);
  a_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> sent_valid && out_tag == sent_tag && out_kind == sent_kind);
  a_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (flush_window & out_ctx_mask) == '0);
  a_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_valid && !reset_window && (flush_window & sent_ctx_mask) == '0 |-> out_valid);

  // result and flag rules
  a_no_dz :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out_flags[`JV_FLAG_DZ]);
  a_ovf_is_of :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_ovf == out_flags[`JV_FLAG_OF]);
  a_nx_with_of_uf :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && (out_flags[`JV_FLAG_OF] || out_flags[`JV_FLAG_UF]) |-> out_flags[`JV_FLAG_NX]);
  a_widen_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_kind == `JV_CVTK_WIDEN |-> out_flags[`JV_FLAG_NV-1:0] == '0);
  a_move :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_kind == `JV_CVTK_MOVE |-> out_flags == '0 && out_result == sent_data);
  a_narrow_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_kind == `JV_CVTK_NARROW |-> out_result[`JV_VLEN-1:`JV_HALF_W] == '0);

endmodule

bind jv_cvt jv_cvt_chk #(.TAG_W(TAG_W)) u_jv_cvt_chk (.*);
