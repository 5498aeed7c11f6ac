`include "jv_defs.vh"

module jv_lsu_tlb_chk (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           tlb_a_valid,
    input wire                           tlb_a_done,
    input wire                           tlb_a_hit,
    input wire                           tlb_a_map,
    input wire [          `JV_CTX_N-1:0] tlb_a_walk_done,
    input wire                           tlb_w_valid,
    input wire                           tlb_w_done,
    input wire                           tlb_w_hit,
    input wire                           tlb_w_map,
    input wire [          `JV_CTX_N-1:0] tlb_w_walk_done,
    input wire                           walk_req_valid,
    input wire                           walk_req_ready,
    input wire [     `JV_WALK_TAG_W-1:0] walk_req_tag,
    input wire [          `JV_VPN_W-1:0] walk_req_vpn,
    input wire                           walk_rsp_valid,
    input wire [     `JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input wire                           walk_rsp_nomap,
    input wire [          `JV_CTX_N-1:0] ev_tlb_miss,
    input wire [          `JV_TLB_N-1:0] entry_valid_reg,
    input wire [`JV_TLB_N*`JV_CTX_W-1:0] entry_ctx_reg,
    input wire [`JV_TLB_N*`JV_VPN_W-1:0] entry_vpn_reg,
    input wire [        2*`JV_TLB_N-1:0] lookup_match,
    input wire [          `JV_CTX_W-1:0] tlb_a_ctx,
    input wire [          `JV_VPN_W-1:0] tlb_a_vpn,
    input wire [          `JV_PPN_W-1:0] tlb_a_ppn,
    input wire                           tlb_a_read,
    input wire                           tlb_a_write,
    input wire [          `JV_CTX_W-1:0] tlb_w_ctx,
    input wire [          `JV_VPN_W-1:0] tlb_w_vpn,
    input wire [          `JV_PPN_W-1:0] tlb_w_ppn,
    input wire                           tlb_w_read,
    input wire                           tlb_w_write,
    input wire                           inval_valid,
    input wire [          `JV_CTX_N-1:0] inval_ctx,
    input wire                           inval_page,
    input wire [          `JV_VPN_W-1:0] inval_vpn,
    input wire [          `JV_PPN_W-1:0] walk_rsp_ppn,
    input wire                           walk_rsp_read,
    input wire                           walk_rsp_write,
    input wire                           fill,
    input wire [          `JV_TLB_N-1:0] fill_target,
    input wire [          `JV_VPN_W-1:0] fill_vpn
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
  assert property (@(posedge clk) disable iff (!rst_n) walk_sent |-> !outstanding_reg[walk_req_tag])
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

  // twin of the walk proof: each tag's page and whether an invalidation met its walk,
  // from the cycle its request is valid up to its response
  localparam TAG_W = `JV_WALK_TAG_W;
  localparam PPN_W = `JV_PPN_W;
  localparam MAP_W = PPN_W + 3;
  localparam KEY_W = CTX_W + VPN_W;
  localparam GEN_W = 32;

  reg [VPN_W-1:0] sent_vpn_reg[0:SLOT_N-1];
  reg [SLOT_N-1:0] overtaken_reg;
  reg [SLOT_N-1:0] overtaken;
  reg [SLOT_N-1:0] held_reg;
  reg [VPN_W-1:0] held_vpn_reg[0:SLOT_N-1];
  reg [MAP_W-1:0] held_map_reg[0:SLOT_N-1];
  wire [MAP_W-1:0] rsp_map = {!walk_rsp_nomap, walk_rsp_read, walk_rsp_write, walk_rsp_ppn};

  always @* begin : overtake
    integer tag;
    reg [VPN_W-1:0] vpn;
    for (tag = 0; tag < SLOT_N; tag = tag + 1) begin
      vpn = (walk_req_valid && walk_req_tag == tag[TAG_W-1:0]) ? walk_req_vpn : sent_vpn_reg[tag];
      overtaken[tag] = overtaken_reg[tag] || (inval_valid && inval_ctx[tag>>1] &&
          (!inval_page || inval_vpn == vpn));
    end
  end

  always @(posedge clk) begin : walks
    integer tag;
    for (tag = 0; tag < SLOT_N; tag = tag + 1) begin
      if (walk_req_valid && walk_req_tag == tag[TAG_W-1:0]) begin
        sent_vpn_reg[tag] <= walk_req_vpn;
      end
      if (!rst_n) begin
        overtaken_reg[tag] <= 1'b0;
        held_reg[tag] <= 1'b0;
      end else begin
        overtaken_reg[tag] <= ((walk_req_valid && walk_req_tag == tag[TAG_W-1:0]) ||
            outstanding_reg[tag]) && !answered_tag[tag] && overtaken[tag];
        if (answered_tag[tag]) begin
          held_reg[tag] <= 1'b1;
          held_vpn_reg[tag] <= sent_vpn_reg[tag];
          held_map_reg[tag] <= rsp_map;
        end else if (inval_valid && inval_ctx[tag>>1] &&
            (!inval_page || inval_vpn == held_vpn_reg[tag])) begin
          held_reg[tag] <= 1'b0;
        end
      end
    end
  end

  // translations as the cache may hold them, each stamped with its context's count of
  // whole-context invalidations so that one of those drops them all
  reg [GEN_W+MAP_W-1:0] shadow[bit [KEY_W-1:0]];
  reg [GEN_W-1:0] generation[0:CTX_N-1];
  reg [1:0] check_reg;
  reg [MAP_W-1:0] legal_map_reg[0:1][0:2];
  reg [2:0] legal_reg[0:1];

  always @(posedge clk) begin : translations
    integer port;
    integer ctx;
    reg [KEY_W-1:0] key;
    reg [TAG_W-1:0] tag;
    reg [CTX_W-1:0] lookup_ctx;
    reg [VPN_W-1:0] lookup_vpn;

    // legal answers of this cycle's lookups, before this cycle's updates
    for (port = 0; port < 2; port = port + 1) begin
      lookup_ctx = (port != 0) ? tlb_w_ctx : tlb_a_ctx;
      lookup_vpn = (port != 0) ? tlb_w_vpn : tlb_a_vpn;
      key = {lookup_ctx, lookup_vpn};
      tag = {lookup_ctx, port[0]};
      check_reg[port] <= rst_n && ((port != 0) ? tlb_w_valid : tlb_a_valid);
      legal_reg[port][0] <= rst_n && shadow.exists(
          key
      ) && shadow[key][GEN_W+MAP_W-1:MAP_W] == generation[lookup_ctx];
      legal_map_reg[port][0] <= shadow.exists(key) ? shadow[key][MAP_W-1:0] : {MAP_W{1'b0}};
      legal_reg[port][1] <= held_reg[tag] && held_vpn_reg[tag] == lookup_vpn;
      legal_map_reg[port][1] <= held_map_reg[tag];
      legal_reg[port][2] <= answered_tag[tag] && sent_vpn_reg[tag] == lookup_vpn;
      legal_map_reg[port][2] <= rsp_map;
    end

    if (!rst_n) begin
      shadow.delete();
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) generation[ctx] = {GEN_W{1'b0}};
    end else begin
      if (inval_valid) begin
        for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
          if (inval_ctx[ctx] && !inval_page) generation[ctx] = generation[ctx] + 1'b1;
          if (inval_ctx[ctx] && inval_page) shadow.delete({ctx[CTX_W-1:0], inval_vpn});
        end
      end
      if (walk_rsp_valid && !walk_rsp_nomap && !overtaken[walk_rsp_tag]) begin
        key = {walk_rsp_tag[`JV_WALK_TAG_CTX], sent_vpn_reg[walk_rsp_tag]};
        shadow[key] = {generation[walk_rsp_tag[`JV_WALK_TAG_CTX]], rsp_map};
      end
    end
  end

  wire [MAP_W-1:0] a_result = {tlb_a_map, tlb_a_read, tlb_a_write, tlb_a_ppn};
  wire [MAP_W-1:0] w_result = {tlb_w_map, tlb_w_read, tlb_w_write, tlb_w_ppn};
  wire [1:0] result_legal;
  assign result_legal[0] = (legal_reg[0][0] && a_result == legal_map_reg[0][0]) ||
      (legal_reg[0][1] && a_result == legal_map_reg[0][1]) ||
      (legal_reg[0][2] && a_result == legal_map_reg[0][2]);
  assign result_legal[1] = (legal_reg[1][0] && w_result == legal_map_reg[1][0]) ||
      (legal_reg[1][1] && w_result == legal_map_reg[1][1]) ||
      (legal_reg[1][2] && w_result == legal_map_reg[1][2]);

  // entries of one context and page, by pairs
  reg duplicate;
  always @* begin : pairs
    integer first;
    integer second;
    duplicate = 1'b0;
    for (first = 0; first < ENTRY_N; first = first + 1) begin
      for (second = first + 1; second < ENTRY_N; second = second + 1) begin
        duplicate = duplicate || (entry_valid_reg[first] && entry_valid_reg[second] &&
            entry_ctx_reg[first*CTX_W+:CTX_W] == entry_ctx_reg[second*CTX_W+:CTX_W] &&
            entry_vpn_reg[first*VPN_W+:VPN_W] == entry_vpn_reg[second*VPN_W+:VPN_W]);
      end
    end
  end

  a_fill_page :
  assert property (@(posedge clk) disable iff (!rst_n) fill |->
      fill_vpn == sent_vpn_reg[walk_rsp_tag])
  else $error("tlb: fill of a page that tag %0d did not walk", walk_rsp_tag);

  a_fill_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) fill |->
      !overtaken[walk_rsp_tag] && !walk_rsp_nomap)
  else $error("tlb: walk of tag %0d cached after an invalidation met it", walk_rsp_tag);

  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("tlb: two valid entries of one context and page");

  a_hit_mapping :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(check_reg[0] && tlb_a_done && tlb_a_hit) || result_legal[0]) &&
      (!(check_reg[1] && tlb_w_done && tlb_w_hit) || result_legal[1]))
  else $error("tlb: hit returns neither the cached, the held nor the arriving translation");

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
    .tlb_a_ctx      (tlb_a_ctx),
    .tlb_a_vpn      (tlb_a_vpn),
    .tlb_a_ppn      (tlb_a_ppn),
    .tlb_a_read     (tlb_a_read),
    .tlb_a_write    (tlb_a_write),
    .tlb_w_ctx      (tlb_w_ctx),
    .tlb_w_vpn      (tlb_w_vpn),
    .tlb_w_ppn      (tlb_w_ppn),
    .tlb_w_read     (tlb_w_read),
    .tlb_w_write    (tlb_w_write),
    .inval_valid    (inval_valid),
    .inval_ctx      (inval_ctx),
    .inval_page     (inval_page),
    .inval_vpn      (inval_vpn),
    .walk_rsp_ppn   (walk_rsp_ppn),
    .walk_rsp_read  (walk_rsp_read),
    .walk_rsp_write (walk_rsp_write),
    .fill           (fill),
    .fill_target    (fill_target),
    .fill_vpn       (fill_vpn)
);
