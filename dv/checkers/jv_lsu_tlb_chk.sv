`include "jv_defs.vh"

module jv_lsu_tlb_chk (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          tlb_a_valid,
    input wire                          tlb_a_done,
    input wire                          tlb_a_hit,
    input wire                          tlb_a_map,
    input wire [         `JV_CTX_N-1:0] tlb_a_walk_done,
    input wire                          tlb_w_valid,
    input wire                          tlb_w_done,
    input wire                          tlb_w_hit,
    input wire                          tlb_w_map,
    input wire [         `JV_CTX_N-1:0] tlb_w_walk_done,
    input wire                          walk_req_valid,
    input wire                          walk_req_ready,
    input wire [    `JV_WALK_TAG_W-1:0] walk_req_tag,
    input wire [         `JV_VPN_W-1:0] walk_req_vpn,
    input wire                          walk_rsp_valid,
    input wire [    `JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input wire                          walk_rsp_nomap,
    input wire [         `JV_CTX_N-1:0] ev_tlb_miss,
    input wire [          `JV_TLB_N-1:0] entry_valid_reg,
    input wire [`JV_TLB_N*`JV_CTX_W-1:0] entry_ctx_reg,
    input wire [`JV_TLB_N*`JV_VPN_W-1:0] entry_vpn_reg,
    input wire [        2*`JV_TLB_N-1:0] lookup_match,
    input wire                          fill,
    input wire [          `JV_TLB_N-1:0] fill_target,
    input wire [         `JV_VPN_W-1:0] fill_vpn
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam VPN_W = `JV_VPN_W;
  localparam ENTRY_N = `JV_TLB_N;
  localparam SLOT_N = 2 * `JV_CTX_N;

  // walks sent and not answered, by tag
  reg  [ SLOT_N-1:0] outstanding_reg;
  reg  [        1:0] lookup_reg;
  reg  [ SLOT_N-1:0] respond_reg;
  reg                armed_reg;
  reg  [ENTRY_N-1:0] fill_page_match;

  wire               walk_sent = walk_req_valid && walk_req_ready;
  wire [ SLOT_N-1:0] sent_tag = {{(SLOT_N - 1) {1'b0}}, walk_sent} << walk_req_tag;
  wire [ SLOT_N-1:0] answered_tag = {{(SLOT_N - 1) {1'b0}}, walk_rsp_valid} << walk_rsp_tag;
  wire [ SLOT_N-1:0] walk_done_slots;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_slot
      assign walk_done_slots[2*c]   = tlb_a_walk_done[c];
      assign walk_done_slots[2*c+1] = tlb_w_walk_done[c];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {SLOT_N{1'b0}};
      lookup_reg      <= 2'b00;
      respond_reg     <= {SLOT_N{1'b0}};
      armed_reg       <= 1'b0;
    end else begin
      outstanding_reg <= (outstanding_reg | sent_tag) & ~answered_tag;
      lookup_reg      <= {tlb_w_valid, tlb_a_valid};
      respond_reg     <= answered_tag;
      armed_reg       <= 1'b1;
    end
  end

  // entries that hold the page being filled, found by a compare of their own
  always @* begin : fill_page
    integer entry;

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      fill_page_match[entry] = entry_valid_reg[entry] &&
          (entry_ctx_reg[entry*CTX_W+:CTX_W] == walk_rsp_tag[`JV_WALK_TAG_CTX]) &&
          (entry_vpn_reg[entry*VPN_W+:VPN_W] == fill_vpn);
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !tlb_a_done && !tlb_w_done && !walk_req_valid &&
      tlb_a_walk_done == 0 && tlb_w_walk_done == 0 && ev_tlb_miss == 0)
  else $error("tlb: output active after a reset cycle");

  // walk request channel
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !walk_req_ready |=>
      walk_req_valid && $stable(
      walk_req_tag
  ) && $stable(
      walk_req_vpn
  ))
  else $error("tlb: walk request changed before it was taken");

  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n) walk_sent |->
      !outstanding_reg[walk_req_tag])
  else $error("tlb: second walk of tag %0d", walk_req_tag);

  a_walk_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_valid |->
      32'(walk_req_tag) < SLOT_N)
  else $error("tlb: walk tag out of range");

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |->
      outstanding_reg[walk_rsp_tag])
  else $error("tlb: walk response for tag %0d with no walk", walk_rsp_tag);

  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> walk_done_slots == respond_reg)
  else $error("tlb: walk-done pulses disagree with the responses");

  // lookup results, one cycle after the lookup
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
      {tlb_w_done, tlb_a_done} == lookup_reg)
  else $error("tlb: result not in the cycle after the lookup");

  a_result_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (tlb_a_done || !tlb_a_hit) &&
      (tlb_w_done || !tlb_w_hit) && (tlb_a_hit || !tlb_a_map) && (tlb_w_hit || !tlb_w_map))
  else $error("tlb: hit or map without a result");

  // entries
  a_match_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      lookup_match[ENTRY_N-1:0]
  ) && $onehot0(
      lookup_match[2*ENTRY_N-1:ENTRY_N]
  ))
  else $error("tlb: a lookup matches two entries");

  a_fill_single :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> $onehot(fill_target))
  else $error("tlb: fill target not one entry");

  a_fill_no_copy :
  assert property (@(posedge clk) disable iff (!rst_n) fill && (|fill_page_match) |->
      fill_target == fill_page_match)
  else $error("tlb: fill makes a second entry of a cached page");

  a_nomap_uncached :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && walk_rsp_nomap |-> !fill)
  else $error("tlb: walk with no mapping cached");

  a_miss_event :
  assert property (@(posedge clk) disable iff (!rst_n) walk_sent |=>
      ev_tlb_miss == ({{(CTX_N - 1) {1'b0}}, 1'b1} << $past(
      walk_req_tag[`JV_WALK_TAG_CTX]
  )))
  else $error("tlb: miss event does not follow the accepted walk");

endmodule

bind jv_lsu_tlb jv_lsu_tlb_chk u_jv_lsu_tlb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tlb_a_valid    (tlb_a_valid),
    .tlb_a_done     (tlb_a_done),
    .tlb_a_hit      (tlb_a_hit),
    .tlb_a_map      (tlb_a_map),
    .tlb_a_walk_done(tlb_a_walk_done),
    .tlb_w_valid    (tlb_w_valid),
    .tlb_w_done     (tlb_w_done),
    .tlb_w_hit      (tlb_w_hit),
    .tlb_w_map      (tlb_w_map),
    .tlb_w_walk_done(tlb_w_walk_done),
    .walk_req_valid (walk_req_valid),
    .walk_req_ready (walk_req_ready),
    .walk_req_tag   (walk_req_tag),
    .walk_req_vpn   (walk_req_vpn),
    .walk_rsp_valid (walk_rsp_valid),
    .walk_rsp_tag   (walk_rsp_tag),
    .walk_rsp_nomap (walk_rsp_nomap),
    .ev_tlb_miss    (ev_tlb_miss),
    .entry_valid_reg(entry_valid_reg),
    .entry_ctx_reg  (entry_ctx_reg),
    .entry_vpn_reg  (entry_vpn_reg),
    .lookup_match   (lookup_match),
    .fill           (fill),
    .fill_target    (fill_target),
    .fill_vpn       (fill_vpn)
);
