`include "jv_defs.vh"

module jv_lsu_tlb_formal (
    input wire                      clk,
    input wire                      rst_n,
    input wire [     `JV_CTX_N-1:0] kill,
    input wire                      tlb_a_valid,
    input wire [     `JV_CTX_W-1:0] tlb_a_ctx,
    input wire [     `JV_VPN_W-1:0] tlb_a_vpn,
    input wire                      tlb_w_valid,
    input wire [     `JV_CTX_W-1:0] tlb_w_ctx,
    input wire [     `JV_VPN_W-1:0] tlb_w_vpn,
    input wire                      inval_valid,
    input wire [     `JV_CTX_N-1:0] inval_ctx,
    input wire                      inval_page,
    input wire [     `JV_VPN_W-1:0] inval_vpn,
    input wire                      walk_req_ready,
    input wire                      walk_rsp_valid,
    input wire [`JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input wire [     `JV_PPN_W-1:0] walk_rsp_ppn,
    input wire                      walk_rsp_read,
    input wire                      walk_rsp_write,
    input wire                      walk_rsp_nomap,
    input wire [     `JV_CTX_W-1:0] track_ctx,
    input wire [     `JV_VPN_W-1:0] track_vpn
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam VPN_W = `JV_VPN_W;
  localparam PPN_W = `JV_PPN_W;
  localparam TAG_W = `JV_WALK_TAG_W;
  localparam ENTRY_N = `JV_TLB_N;
  localparam SLOT_N = 2 * CTX_N;
  // mapping as returned: map, read, write, ppn
  localparam MAP_W = PPN_W + 3;

  wire             tlb_a_done;
  wire             tlb_a_hit;
  wire             tlb_a_map;
  wire [PPN_W-1:0] tlb_a_ppn;
  wire             tlb_a_read;
  wire             tlb_a_write;
  wire [CTX_N-1:0] tlb_a_walk_done;
  wire             tlb_w_done;
  wire             tlb_w_hit;
  wire             tlb_w_map;
  wire [PPN_W-1:0] tlb_w_ppn;
  wire             tlb_w_read;
  wire             tlb_w_write;
  wire [CTX_N-1:0] tlb_w_walk_done;
  wire             walk_req_valid;
  wire [TAG_W-1:0] walk_req_tag;
  wire [VPN_W-1:0] walk_req_vpn;
  wire [CTX_N-1:0] ev_tlb_miss;

  jv_lsu_tlb u_tlb (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .tlb_a_valid    (tlb_a_valid),
      .tlb_a_ctx      (tlb_a_ctx),
      .tlb_a_vpn      (tlb_a_vpn),
      .tlb_a_done     (tlb_a_done),
      .tlb_a_hit      (tlb_a_hit),
      .tlb_a_map      (tlb_a_map),
      .tlb_a_ppn      (tlb_a_ppn),
      .tlb_a_read     (tlb_a_read),
      .tlb_a_write    (tlb_a_write),
      .tlb_a_walk_done(tlb_a_walk_done),
      .tlb_w_valid    (tlb_w_valid),
      .tlb_w_ctx      (tlb_w_ctx),
      .tlb_w_vpn      (tlb_w_vpn),
      .tlb_w_done     (tlb_w_done),
      .tlb_w_hit      (tlb_w_hit),
      .tlb_w_map      (tlb_w_map),
      .tlb_w_ppn      (tlb_w_ppn),
      .tlb_w_read     (tlb_w_read),
      .tlb_w_write    (tlb_w_write),
      .tlb_w_walk_done(tlb_w_walk_done),
      .inval_valid    (inval_valid),
      .inval_ctx      (inval_ctx),
      .inval_page     (inval_page),
      .inval_vpn      (inval_vpn),
      .walk_req_valid (walk_req_valid),
      .walk_req_ready (walk_req_ready),
      .walk_req_tag   (walk_req_tag),
      .walk_req_vpn   (walk_req_vpn),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp_tag   (walk_rsp_tag),
      .walk_rsp_ppn   (walk_rsp_ppn),
      .walk_rsp_read  (walk_rsp_read),
      .walk_rsp_write (walk_rsp_write),
      .walk_rsp_nomap (walk_rsp_nomap),
      .ev_tlb_miss    (ev_tlb_miss)
  );

  // start in reset; the tracked page is fixed after reset
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg [CTX_W-1:0] track_ctx_reg;
  reg [VPN_W-1:0] track_vpn_reg;

  always @(posedge clk) begin
    init_reg      <= 1'b0;
    track_ctx_reg <= track_ctx;
    track_vpn_reg <= track_vpn;
  end

  // walks sent and not answered, by tag
  reg [SLOT_N-1:0] outstanding_reg;
  wire walk_sent = walk_req_valid && walk_req_ready;
  wire [SLOT_N-1:0] sent_tag = {{(SLOT_N - 1) {1'b0}}, walk_sent} << walk_req_tag;
  wire [SLOT_N-1:0] answered_tag = {{(SLOT_N - 1) {1'b0}}, walk_rsp_valid && rst_n} << walk_rsp_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {SLOT_N{1'b0}};
    end else begin
      outstanding_reg <= (outstanding_reg | sent_tag) & ~answered_tag;
    end
  end

  // the walker answers only walks it has taken, once each
  always @* begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (track_ctx == track_ctx_reg && track_vpn == track_vpn_reg);
    if (walk_rsp_valid && rst_n) assume (outstanding_reg[walk_rsp_tag]);
  end

  a_walk_single :
  assert property (@(posedge clk) init_reg || !rst_n || !walk_sent ||
                   !outstanding_reg[walk_req_tag]);

  // each tag's walk: its page, and an invalidation that met it from the cycle
  // its request was valid up to and including its response
  reg [SLOT_N*VPN_W-1:0] sent_vpn_reg;
  reg [SLOT_N-1:0] overtaken_reg;
  reg [SLOT_N-1:0] overtaken;
  reg [SLOT_N*VPN_W-1:0] walk_vpn;

  // the legal held answer of each tag, kept until an invalidation after its response
  reg [SLOT_N-1:0] held_reg;
  reg [SLOT_N*VPN_W-1:0] held_vpn_reg;
  reg [SLOT_N*MAP_W-1:0] held_map_reg;

  // the tracked page's translation, as the cache may hold it
  reg shadow_valid_reg;
  reg [MAP_W-1:0] shadow_map_reg;
  wire track_inval = inval_valid && inval_ctx[track_ctx] && (!inval_page || inval_vpn == track_vpn);
  wire [MAP_W-1:0] rsp_map = {!walk_rsp_nomap, walk_rsp_read, walk_rsp_write, walk_rsp_ppn};
  wire                        rsp_tracked = walk_rsp_valid && rst_n &&
      walk_rsp_tag[`JV_WALK_TAG_CTX] == track_ctx &&
      sent_vpn_reg[walk_rsp_tag*VPN_W+:VPN_W] == track_vpn;

  integer t;
  always @* begin
    for (t = 0; t < SLOT_N; t = t + 1) begin
      walk_vpn[t*VPN_W+:VPN_W] = (walk_req_valid && walk_req_tag == t[TAG_W-1:0]) ?
          walk_req_vpn : sent_vpn_reg[t*VPN_W+:VPN_W];
      overtaken[t] = overtaken_reg[t] || (inval_valid && inval_ctx[t>>1] &&
          (!inval_page || inval_vpn == walk_vpn[t*VPN_W+:VPN_W]));
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < SLOT_N; t = t + 1) begin
      if (walk_req_valid && walk_req_tag == t[TAG_W-1:0]) begin
        sent_vpn_reg[t*VPN_W+:VPN_W] <= walk_req_vpn;
      end
    end
    if (!rst_n) begin
      overtaken_reg    <= {SLOT_N{1'b0}};
      held_reg         <= {SLOT_N{1'b0}};
      shadow_valid_reg <= 1'b0;
    end else begin
      for (t = 0; t < SLOT_N; t = t + 1) begin
        overtaken_reg[t] <= ((walk_req_valid && walk_req_tag == t[TAG_W-1:0]) ||
            outstanding_reg[t]) && !answered_tag[t] && overtaken[t];
        if (answered_tag[t]) begin
          held_reg[t] <= 1'b1;
          held_vpn_reg[t*VPN_W+:VPN_W] <= sent_vpn_reg[t*VPN_W+:VPN_W];
          held_map_reg[t*MAP_W+:MAP_W] <= rsp_map;
        end else if (inval_valid && inval_ctx[t>>1] &&
            (!inval_page || inval_vpn == held_vpn_reg[t*VPN_W+:VPN_W])) begin
          held_reg[t] <= 1'b0;
        end
      end
      if (rsp_tracked && !walk_rsp_nomap && !overtaken[walk_rsp_tag]) begin
        shadow_valid_reg <= 1'b1;
        shadow_map_reg   <= rsp_map;
      end else if (track_inval) begin
        shadow_valid_reg <= 1'b0;
      end
    end
  end

  // a response fills only with the page its own tag walked, and never after an invalidation met it
  a_fill_page :
  assert property (@(posedge clk) init_reg || !u_tlb.fill ||
                   u_tlb.fill_vpn == sent_vpn_reg[walk_rsp_tag*VPN_W+:VPN_W]);
  a_fill_fresh :
  assert property (@(posedge clk) init_reg || !u_tlb.fill ||
                   (!overtaken[walk_rsp_tag] && !walk_rsp_nomap));

  // no two valid entries of one context and page
  genvar i, j;
  generate
    for (i = 0; i < ENTRY_N; i = i + 1) begin : g_entry
      for (j = i + 1; j < ENTRY_N; j = j + 1) begin : g_other
        a_unique :
        assert property (@(posedge clk) init_reg || !rst_n ||
                         !(u_tlb.entry_valid_reg[i] && u_tlb.entry_valid_reg[j] &&
                         u_tlb.entry_ctx_reg[i*CTX_W+:CTX_W] == u_tlb.entry_ctx_reg[j*CTX_W+:CTX_W] &&
                         u_tlb.entry_vpn_reg[i*VPN_W+:VPN_W] == u_tlb.entry_vpn_reg[j*VPN_W+:VPN_W]));
      end
    end
  endgenerate

  // a hit on the tracked page returns the cached translation, the held answer of
  // the lookup's own context and port, or its response arriving in the lookup cycle
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      wire valid = p ? tlb_w_valid : tlb_a_valid;
      wire [CTX_W-1:0] ctx = p ? tlb_w_ctx : tlb_a_ctx;
      wire [VPN_W-1:0] vpn = p ? tlb_w_vpn : tlb_a_vpn;
      wire [TAG_W-1:0] tag = {ctx, p[0]};
      wire done = p ? tlb_w_done : tlb_a_done;
      wire hit = p ? tlb_w_hit : tlb_a_hit;
      wire [MAP_W-1:0] result = p ? {tlb_w_map, tlb_w_read, tlb_w_write, tlb_w_ppn} :
          {tlb_a_map, tlb_a_read, tlb_a_write, tlb_a_ppn};
      reg lookup_reg;
      reg cached_reg;
      reg held_ok_reg;
      reg own_ok_reg;
      reg [MAP_W-1:0] cached_map_reg;
      reg [MAP_W-1:0] held_map_copy_reg;
      reg [MAP_W-1:0] own_map_reg;

      always @(posedge clk) begin
        lookup_reg <= rst_n && valid && ctx == track_ctx && vpn == track_vpn;
        cached_reg <= shadow_valid_reg;
        cached_map_reg <= shadow_map_reg;
        held_ok_reg <= held_reg[tag] && held_vpn_reg[tag*VPN_W+:VPN_W] == track_vpn;
        held_map_copy_reg <= held_map_reg[tag*MAP_W+:MAP_W];
        own_ok_reg <= answered_tag[tag] && sent_vpn_reg[tag*VPN_W+:VPN_W] == track_vpn;
        own_map_reg <= rsp_map;
      end

      a_hit_mapping :
      assert property (@(posedge clk) init_reg || !rst_n || !lookup_reg || !done || !hit ||
                       (cached_reg && result == cached_map_reg) ||
                       (held_ok_reg && result == held_map_copy_reg) ||
                       (own_ok_reg && result == own_map_reg));

      c_hit_cached :
      cover property (@(posedge clk) !init_reg && rst_n && lookup_reg && done && hit &&
                      !held_ok_reg && !own_ok_reg);
      c_hit_held :
      cover property (@(posedge clk) !init_reg && rst_n && lookup_reg && done && hit && held_ok_reg &&
                      !cached_reg);
    end
  endgenerate


  // inductive strengthening: each slot against the walk channel, its held result, the
  // entries it knows to hold its page, and the tracked page's entries against the shadow
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_REQUEST = 2'd1;
  localparam [STATE_W-1:0] SLOT_WALK = 2'd2;
  localparam [STATE_W-1:0] SLOT_HELD = 2'd3;

  genvar k, e;
  generate
    for (k = 0; k < SLOT_N; k = k + 1) begin : g_slot
      localparam [TAG_W-1:0] TAG = k;
      wire [STATE_W-1:0] state = u_tlb.slot_state_reg[k*STATE_W+:STATE_W];
      wire [VPN_W-1:0] vpn = u_tlb.slot_vpn_reg[k*VPN_W+:VPN_W];
      wire presented = u_tlb.walk_valid_reg && u_tlb.walk_tag_reg == TAG;
      wire [MAP_W-1:0] slot_map = {
        !u_tlb.slot_nomap_reg[k],
        u_tlb.slot_read_reg[k],
        u_tlb.slot_write_reg[k],
        u_tlb.slot_ppn_reg[k*PPN_W+:PPN_W]
      };

      a_walk_state :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       ((state == SLOT_WALK) == (outstanding_reg[k] || presented) &&
                       !(outstanding_reg[k] && presented)));
      a_walk_vpn :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       ((!presented || u_tlb.walk_vpn_reg == vpn) &&
                       (!outstanding_reg[k] || sent_vpn_reg[k*VPN_W+:VPN_W] == vpn)));
      a_walk_nocache :
      assert property (@(posedge clk) init_reg || !rst_n || state != SLOT_WALK ||
                       u_tlb.slot_nocache_reg[k] == overtaken_reg[k]);
      a_walk_idle :
      assert property (@(posedge clk) init_reg || !rst_n || state == SLOT_WALK ||
                       !overtaken_reg[k]);
      a_request_clean :
      assert property (@(posedge clk) init_reg || !rst_n || state != SLOT_REQUEST ||
                       !u_tlb.slot_nocache_reg[k]);
      a_held :
      assert property (@(posedge clk) init_reg || !rst_n || state != SLOT_HELD ||
                       (held_reg[k] && held_vpn_reg[k*VPN_W+:VPN_W] == vpn &&
                       held_map_reg[k*MAP_W+:MAP_W] == slot_map));

      for (e = 0; e < ENTRY_N; e = e + 1) begin : g_copy
        wire holds = u_tlb.entry_valid_reg[e] &&
            u_tlb.entry_ctx_reg[e*CTX_W+:CTX_W] == TAG[TAG_W-1:1] &&
            u_tlb.entry_vpn_reg[e*VPN_W+:VPN_W] == vpn;
        wire copy = u_tlb.slot_copy_reg[k*ENTRY_N+e];

        a_copy_holds :
        assert property (@(posedge clk) init_reg || !rst_n || !copy || holds);
        a_copy_known :
        assert property (@(posedge clk) init_reg || !rst_n ||
                         !(state == SLOT_REQUEST || state == SLOT_WALK) || !holds || copy);
      end
    end

    for (e = 0; e < ENTRY_N; e = e + 1) begin : g_shadow
      wire [MAP_W-1:0] entry_map = {
        1'b1, u_tlb.entry_read_reg[e], u_tlb.entry_write_reg[e], u_tlb.entry_ppn_reg[e*PPN_W+:PPN_W]
      };

      a_shadow :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       !(u_tlb.entry_valid_reg[e] && u_tlb.entry_ctx_reg[e*CTX_W+:CTX_W] == track_ctx &&
                       u_tlb.entry_vpn_reg[e*VPN_W+:VPN_W] == track_vpn) ||
                       (shadow_valid_reg && shadow_map_reg == entry_map));
    end
  endgenerate

  c_overtaken :
  cover property (@(posedge clk) !init_reg && rst_n && rsp_tracked && overtaken[walk_rsp_tag] &&
                  !walk_rsp_nomap);

endmodule
