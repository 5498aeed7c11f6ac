`include "jv_defs.vh"

module jv_lsu_tlb (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      tlb_a_valid,
    input  wire [     `JV_CTX_W-1:0] tlb_a_ctx,
    input  wire [     `JV_VPN_W-1:0] tlb_a_vpn,
    output wire                      tlb_a_done,
    output wire                      tlb_a_hit,
    output wire                      tlb_a_map,
    output wire [     `JV_PPN_W-1:0] tlb_a_ppn,
    output wire                      tlb_a_read,
    output wire                      tlb_a_write,
    output wire [     `JV_CTX_N-1:0] tlb_a_walk_done,
    input  wire                      tlb_w_valid,
    input  wire [     `JV_CTX_W-1:0] tlb_w_ctx,
    input  wire [     `JV_VPN_W-1:0] tlb_w_vpn,
    output wire                      tlb_w_done,
    output wire                      tlb_w_hit,
    output wire                      tlb_w_map,
    output wire [     `JV_PPN_W-1:0] tlb_w_ppn,
    output wire                      tlb_w_read,
    output wire                      tlb_w_write,
    output wire [     `JV_CTX_N-1:0] tlb_w_walk_done,
    input  wire                      inval_valid,
    input  wire [     `JV_CTX_N-1:0] inval_ctx,
    input  wire                      inval_page,
    input  wire [     `JV_VPN_W-1:0] inval_vpn,
    output wire                      walk_req_valid,
    input  wire                      walk_req_ready,
    output wire [`JV_WALK_TAG_W-1:0] walk_req_tag,
    output wire [     `JV_VPN_W-1:0] walk_req_vpn,
    input  wire                      walk_rsp_valid,
    input  wire [`JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input  wire [     `JV_PPN_W-1:0] walk_rsp_ppn,
    input  wire                      walk_rsp_read,
    input  wire                      walk_rsp_write,
    input  wire                      walk_rsp_nomap,
    output wire [     `JV_CTX_N-1:0] ev_tlb_miss
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam VPN_W = `JV_VPN_W;
  localparam PPN_W = `JV_PPN_W;
  localparam TAG_W = `JV_WALK_TAG_W;
  localparam ENTRY_N = `JV_TLB_N;
  localparam LEVEL_N = `JV_TLB_W;

  // lookup ports in the order of the walk tag's port bit
  localparam PORT_N = 2;
  localparam PORT_ACCESS = 0;
  localparam PORT_WRITE = 1;

  // one walk slot per context and port, numbered as the walk tag
  localparam SLOT_N = CTX_N * PORT_N;
  localparam SLOT_W = TAG_W;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_IDLE = 2'd0;
  localparam [STATE_W-1:0] SLOT_REQUEST = 2'd1;
  localparam [STATE_W-1:0] SLOT_WALK = 2'd2;
  localparam [STATE_W-1:0] SLOT_HELD = 2'd3;

  // lookup ports as arrays
  wire [        PORT_N-1:0] lookup_valid;
  wire [  PORT_N*CTX_W-1:0] lookup_ctx;
  wire [  PORT_N*VPN_W-1:0] lookup_vpn;

  // entries
  reg  [       ENTRY_N-1:0] entry_valid_reg;
  reg  [       ENTRY_N-1:0] entry_valid_next;
  reg  [ ENTRY_N*CTX_W-1:0] entry_ctx_reg;
  reg  [ ENTRY_N*VPN_W-1:0] entry_vpn_reg;
  reg  [ ENTRY_N*PPN_W-1:0] entry_ppn_reg;
  reg  [       ENTRY_N-1:0] entry_read_reg;
  reg  [       ENTRY_N-1:0] entry_write_reg;
  reg  [       ENTRY_N-1:1] plru_reg;
  reg  [       ENTRY_N-1:1] plru_next;

  // walk slots; the copy vector marks the entries that already hold the
  // slot's page, which only the other port's walk can have filled
  reg  [SLOT_N*STATE_W-1:0] slot_state_reg;
  reg  [SLOT_N*STATE_W-1:0] slot_state_next;
  reg  [  SLOT_N*VPN_W-1:0] slot_vpn_reg;
  reg  [  SLOT_N*VPN_W-1:0] slot_vpn_next;
  reg  [        SLOT_N-1:0] slot_nocache_reg;
  reg  [        SLOT_N-1:0] slot_nocache_next;
  reg  [SLOT_N*ENTRY_N-1:0] slot_copy_reg;
  reg  [SLOT_N*ENTRY_N-1:0] slot_copy_next;
  reg  [  SLOT_N*PPN_W-1:0] slot_ppn_reg;
  reg  [        SLOT_N-1:0] slot_read_reg;
  reg  [        SLOT_N-1:0] slot_write_reg;
  reg  [        SLOT_N-1:0] slot_nomap_reg;

  // lookup results
  reg  [        PORT_N-1:0] done_reg;
  reg  [        PORT_N-1:0] hit_reg;
  reg  [        PORT_N-1:0] map_reg;
  reg  [  PORT_N*PPN_W-1:0] ppn_reg;
  reg  [        PORT_N-1:0] read_reg;
  reg  [        PORT_N-1:0] write_reg;
  reg  [        SLOT_N-1:0] walk_done_reg;
  reg  [         CTX_N-1:0] miss_event_reg;

  // walk request
  reg                       walk_valid_reg;
  reg  [         TAG_W-1:0] walk_tag_reg;
  reg  [         VPN_W-1:0] walk_vpn_reg;
  reg  [        SLOT_W-1:0] walk_turn_reg;
  reg  [        SLOT_W-1:0] walk_turn_next;
  wire                      walk_load;
  reg  [        SLOT_N-1:0] walk_pick;
  reg  [         TAG_W-1:0] walk_pick_tag;
  reg  [         VPN_W-1:0] walk_pick_vpn;

  // walk response
  reg  [        SLOT_N-1:0] respond;
  reg  [        SLOT_N-1:0] slot_inval;
  wire                      respond_any;
  wire                      fill;
  reg  [       ENTRY_N-1:0] fill_copy;
  reg  [         VPN_W-1:0] fill_vpn;
  reg  [       ENTRY_N-1:0] fill_free;
  reg  [       ENTRY_N-1:0] fill_target;

  // lookup
  reg  [PORT_N*ENTRY_N-1:0] lookup_match;
  reg  [        PORT_N-1:0] lookup_hit;
  reg  [        PORT_N-1:0] lookup_map;
  reg  [  PORT_N*PPN_W-1:0] lookup_ppn;
  reg  [        PORT_N-1:0] lookup_read;
  reg  [        PORT_N-1:0] lookup_write;
  reg  [        SLOT_N-1:0] slot_lookup;
  reg  [        SLOT_N-1:0] slot_start;
  reg  [        SLOT_N-1:0] slot_start_copy;
  reg  [       ENTRY_N-1:0] inval_match;

  assign lookup_valid = {tlb_w_valid, tlb_a_valid} & {PORT_N{rst_n}};
  assign lookup_ctx   = {tlb_w_ctx, tlb_a_ctx};
  assign lookup_vpn   = {tlb_w_vpn, tlb_a_vpn};

  // points every node on the path of the touched entry away from it
  function automatic [ENTRY_N-1:1] plru_touch;
    input [ENTRY_N-1:1] bits;
    input [ENTRY_N-1:0] touched;
    integer level;
    integer first;
    integer span;
    integer leaf;
    integer node;
    reg left_hit;
    reg right_hit;
    begin
      plru_touch = bits;
      for (level = 0; level < LEVEL_N; level = level + 1) begin
        span = ENTRY_N >> level;
        for (first = 0; first < ENTRY_N; first = first + span) begin
          node = (1 << level) + (first >> (LEVEL_N - level));
          left_hit = 1'b0;
          right_hit = 1'b0;
          for (leaf = first; leaf < first + span; leaf = leaf + 1) begin
            if (leaf < first + (span >> 1)) begin
              left_hit = left_hit | touched[leaf];
            end else begin
              right_hit = right_hit | touched[leaf];
            end
          end
          if (left_hit) begin
            plru_touch[node] = 1'b1;
          end else if (right_hit) begin
            plru_touch[node] = 1'b0;
          end
        end
      end
    end
  endfunction

  // entry the tree points to
  function automatic [ENTRY_N-1:0] plru_pick;
    input [ENTRY_N-1:1] bits;
    integer leaf;
    integer level;
    integer node;
    reg on_path;
    begin
      for (leaf = 0; leaf < ENTRY_N; leaf = leaf + 1) begin
        on_path = 1'b1;
        for (level = 0; level < LEVEL_N; level = level + 1) begin
          node = (1 << level) + (leaf >> (LEVEL_N - level));
          on_path = on_path && (bits[node] == leaf[LEVEL_N-1-level]);
        end
        plru_pick[leaf] = on_path;
      end
    end
  endfunction

  // walk response and invalidation
  always @* begin : response
    integer slot;
    integer entry;
    reg taken;

    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      respond[slot] = rst_n && walk_rsp_valid && (walk_rsp_tag == slot[SLOT_W-1:0]) &&
          (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_WALK);
      slot_inval[slot] = inval_valid && inval_ctx[slot>>1] &&
          (!inval_page || (slot_vpn_reg[slot*VPN_W+:VPN_W] == inval_vpn));
    end

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      inval_match[entry] = inval_valid && inval_ctx[entry_ctx_reg[entry*CTX_W+:CTX_W]] &&
          (!inval_page || (entry_vpn_reg[entry*VPN_W+:VPN_W] == inval_vpn));
    end

    // the entry already holding the page, else the first free one, else the tree's choice
    fill_copy = {ENTRY_N{1'b0}};
    fill_vpn  = {VPN_W{1'b0}};
    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      fill_copy = fill_copy | (slot_copy_reg[slot*ENTRY_N+:ENTRY_N] & {ENTRY_N{respond[slot]}});
      fill_vpn  = fill_vpn | (slot_vpn_reg[slot*VPN_W+:VPN_W] & {VPN_W{respond[slot]}});
    end

    // an entry invalidated in this cycle counts as free
    taken = 1'b0;
    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      fill_free[entry] = !(entry_valid_reg[entry] && !inval_match[entry]) && !taken;
      taken = taken || !(entry_valid_reg[entry] && !inval_match[entry]);
    end

    if (|fill_copy) begin
      fill_target = fill_copy;
    end else if (|fill_free) begin
      fill_target = fill_free;
    end else begin
      fill_target = plru_pick(plru_reg);
    end
  end

  assign respond_any = |respond;

  // a walk that an invalidation met in flight still serves its slot but is not cached
  assign fill = respond_any && !walk_rsp_nomap && !(|(respond & (slot_nocache_reg | slot_inval)));

  // lookups: compare, and the held walk result of the port's slot
  always @* begin : lookup
    integer port;
    integer entry;
    integer slot;
    reg [CTX_W-1:0] ctx;
    reg [VPN_W-1:0] vpn;
    reg held;
    reg own_response;

    lookup_match = {(PORT_N * ENTRY_N) {1'b0}};
    lookup_hit = {PORT_N{1'b0}};
    lookup_map = {PORT_N{1'b0}};
    lookup_ppn = {(PORT_N * PPN_W) {1'b0}};
    lookup_read = {PORT_N{1'b0}};
    lookup_write = {PORT_N{1'b0}};
    slot_lookup = {SLOT_N{1'b0}};
    slot_start = {SLOT_N{1'b0}};
    slot_start_copy = {SLOT_N{1'b0}};

    for (port = 0; port < PORT_N; port = port + 1) begin
      ctx = lookup_ctx[port*CTX_W+:CTX_W];
      vpn = lookup_vpn[port*VPN_W+:VPN_W];
      held = 1'b0;
      own_response = 1'b0;

      for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
        lookup_match[port*ENTRY_N+entry] = lookup_valid[port] && entry_valid_reg[entry] &&
            (entry_ctx_reg[entry*CTX_W+:CTX_W] == ctx) &&
            (entry_vpn_reg[entry*VPN_W+:VPN_W] == vpn);
      end

      for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
        lookup_ppn[port*PPN_W+:PPN_W] = lookup_ppn[port*PPN_W+:PPN_W] |
            (entry_ppn_reg[entry*PPN_W+:PPN_W] & {PPN_W{lookup_match[port*ENTRY_N+entry]}});
        lookup_read[port] = lookup_read[port] |
            (entry_read_reg[entry] & lookup_match[port*ENTRY_N+entry]);
        lookup_write[port] = lookup_write[port] |
            (entry_write_reg[entry] & lookup_match[port*ENTRY_N+entry]);
      end
      lookup_hit[port] = |lookup_match[port*ENTRY_N+:ENTRY_N];
      lookup_map[port] = 1'b1;

      // a lookup takes the held result of its slot, or the response arriving
      // in the same cycle, so a waiting access never misses its walk's result
      for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
        if (lookup_valid[port] && (slot[SLOT_W-1:1] == ctx) && ((slot & 1) == port)) begin
          own_response = respond[slot];
          held = own_response || (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_HELD);
          slot_lookup[slot] = held;
          if (held && (slot_vpn_reg[slot*VPN_W+:VPN_W] == vpn)) begin
            lookup_hit[port] = 1'b1;
            if (own_response) begin
              lookup_map[port] = !walk_rsp_nomap;
              lookup_ppn[port*PPN_W+:PPN_W] = walk_rsp_ppn;
              lookup_read[port] = walk_rsp_read;
              lookup_write[port] = walk_rsp_write;
            end else begin
              lookup_map[port] = !slot_nomap_reg[slot];
              lookup_ppn[port*PPN_W+:PPN_W] = slot_ppn_reg[slot*PPN_W+:PPN_W];
              lookup_read[port] = slot_read_reg[slot];
              lookup_write[port] = slot_write_reg[slot];
            end
          end

          // a miss walks unless the slot's walk is still outstanding
          if (!lookup_hit[port] &&
              ((slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_IDLE) || held)) begin
            slot_start[slot] = 1'b1;
          end

          // a fill of the same page in this cycle comes from the other port's slot
          slot_start_copy[slot] = fill && respond[slot^1] &&
              (slot_vpn_reg[(slot^1)*VPN_W+:VPN_W] == vpn);
        end
      end
    end
  end

  always @(posedge clk) begin
    ppn_reg   <= lookup_ppn;
    read_reg  <= lookup_read;
    write_reg <= lookup_write;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg      <= {PORT_N{1'b0}};
      hit_reg       <= {PORT_N{1'b0}};
      map_reg       <= {PORT_N{1'b0}};
      walk_done_reg <= {SLOT_N{1'b0}};
    end else begin
      done_reg      <= lookup_valid;
      hit_reg       <= lookup_hit & lookup_valid;
      map_reg       <= lookup_map & lookup_hit & lookup_valid;
      walk_done_reg <= respond;
    end
  end

  // entries
  always @* begin : entry_update
    integer port;

    entry_valid_next = entry_valid_reg & ~inval_match;
    if (fill) begin
      entry_valid_next = entry_valid_next | fill_target;
    end

    // hits in port order, then the fill, as the most recent use
    plru_next = plru_reg;
    for (port = 0; port < PORT_N; port = port + 1) begin
      plru_next = plru_touch(plru_next, lookup_match[port*ENTRY_N+:ENTRY_N]);
    end
    if (fill) begin
      plru_next = plru_touch(plru_next, fill_target);
    end
  end

  always @(posedge clk) begin : entry_write
    integer entry;

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      if (fill && fill_target[entry]) begin
        entry_ctx_reg[entry*CTX_W+:CTX_W] <= walk_rsp_tag[`JV_WALK_TAG_CTX];
        entry_vpn_reg[entry*VPN_W+:VPN_W] <= fill_vpn;
        entry_ppn_reg[entry*PPN_W+:PPN_W] <= walk_rsp_ppn;
        entry_read_reg[entry]             <= walk_rsp_read;
        entry_write_reg[entry]            <= walk_rsp_write;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRY_N{1'b0}};
      plru_reg        <= {(ENTRY_N - 1) {1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
      plru_reg        <= plru_next;
    end
  end

  // walk request, round robin over the slots waiting to send
  assign walk_load = !walk_valid_reg || walk_req_ready;

  always @* begin : walk_request
    integer step;
    integer slot;
    reg found;

    walk_pick = {SLOT_N{1'b0}};
    walk_pick_tag = {TAG_W{1'b0}};
    walk_pick_vpn = {VPN_W{1'b0}};
    walk_turn_next = walk_turn_reg;
    found = 1'b0;

    for (step = 0; step < 2 * SLOT_N; step = step + 1) begin
      slot = step & (SLOT_N - 1);
      if (!found && ((step >= SLOT_N) || (slot >= walk_turn_reg)) &&
          (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_REQUEST)) begin
        found = 1'b1;
        walk_pick[slot] = walk_load;
        walk_pick_tag = slot[TAG_W-1:0];
        walk_pick_vpn = slot_vpn_reg[slot*VPN_W+:VPN_W];
        if (walk_load) begin
          walk_turn_next = slot[SLOT_W-1:0] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_tag_reg <= walk_pick_tag;
      walk_vpn_reg <= walk_pick_vpn;
    end
  end

  always @(posedge clk) begin : walk_request_state
    integer ctx;

    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
      walk_turn_reg  <= {SLOT_W{1'b0}};
      miss_event_reg <= {CTX_N{1'b0}};
    end else begin
      if (walk_load) begin
        walk_valid_reg <= |walk_pick;
      end
      walk_turn_reg <= walk_turn_next;
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        miss_event_reg[ctx] <= walk_valid_reg && walk_req_ready &&
            (walk_tag_reg[`JV_WALK_TAG_CTX] == ctx[CTX_W-1:0]);
      end
    end
  end

  // walk slots
  always @* begin : slot_update
    integer slot;
    integer port;

    slot_state_next   = slot_state_reg;
    slot_vpn_next     = slot_vpn_reg;
    slot_nocache_next = slot_nocache_reg;

    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      port = slot & 1;

      // copies follow the fills of the slot's page and lose entries that are
      // invalidated or given to another page
      slot_copy_next[slot*ENTRY_N+:ENTRY_N] = slot_copy_reg[slot*ENTRY_N+:ENTRY_N] &
          ~inval_match & ~(fill_target & {ENTRY_N{fill}});
      if (fill && (respond[slot] || (respond[slot^1] &&
          (slot_vpn_reg[(slot^1)*VPN_W+:VPN_W] == slot_vpn_reg[slot*VPN_W+:VPN_W])))) begin
        slot_copy_next[slot*ENTRY_N+:ENTRY_N] = slot_copy_next[slot*ENTRY_N+:ENTRY_N] | fill_target;
      end

      case (slot_state_reg[slot*STATE_W+:STATE_W])
        SLOT_REQUEST: begin
          if (walk_pick[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_WALK;
          end
        end
        SLOT_WALK: begin
          if (slot_inval[slot]) begin
            slot_nocache_next[slot] = 1'b1;
          end
          if (respond[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = slot_lookup[slot] ? SLOT_IDLE : SLOT_HELD;
          end
        end
        default: begin
          if (slot_lookup[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_IDLE;
          end
        end
      endcase

      if (slot_start[slot]) begin
        slot_state_next[slot*STATE_W+:STATE_W] = SLOT_REQUEST;
        slot_vpn_next[slot*VPN_W+:VPN_W] = lookup_vpn[port*VPN_W+:VPN_W];
        slot_nocache_next[slot] = 1'b0;
        slot_copy_next[slot*ENTRY_N+:ENTRY_N] = slot_start_copy[slot] ? fill_target :
            {ENTRY_N{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : slot_result
    integer slot;

    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      if (respond[slot]) begin
        slot_ppn_reg[slot*PPN_W+:PPN_W] <= walk_rsp_ppn;
        slot_read_reg[slot]             <= walk_rsp_read;
        slot_write_reg[slot]            <= walk_rsp_write;
        slot_nomap_reg[slot]            <= walk_rsp_nomap;
      end
    end
  end

  always @(posedge clk) begin
    slot_vpn_reg <= slot_vpn_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_state_reg   <= {(SLOT_N * STATE_W) {1'b0}};
      slot_nocache_reg <= {SLOT_N{1'b0}};
      slot_copy_reg    <= {(SLOT_N * ENTRY_N) {1'b0}};
    end else begin
      slot_state_reg   <= slot_state_next;
      slot_nocache_reg <= slot_nocache_next;
      slot_copy_reg    <= slot_copy_next;
    end
  end

  // outputs
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_walk_done
      assign tlb_a_walk_done[c] = walk_done_reg[c*PORT_N+PORT_ACCESS];
      assign tlb_w_walk_done[c] = walk_done_reg[c*PORT_N+PORT_WRITE];
    end
  endgenerate

  assign tlb_a_done     = done_reg[PORT_ACCESS];
  assign tlb_a_hit      = hit_reg[PORT_ACCESS];
  assign tlb_a_map      = map_reg[PORT_ACCESS];
  assign tlb_a_ppn      = ppn_reg[PORT_ACCESS*PPN_W+:PPN_W];
  assign tlb_a_read     = read_reg[PORT_ACCESS];
  assign tlb_a_write    = write_reg[PORT_ACCESS];
  assign tlb_w_done     = done_reg[PORT_WRITE];
  assign tlb_w_hit      = hit_reg[PORT_WRITE];
  assign tlb_w_map      = map_reg[PORT_WRITE];
  assign tlb_w_ppn      = ppn_reg[PORT_WRITE*PPN_W+:PPN_W];
  assign tlb_w_read     = read_reg[PORT_WRITE];
  assign tlb_w_write    = write_reg[PORT_WRITE];
  assign walk_req_valid = walk_valid_reg && rst_n;
  assign walk_req_tag   = walk_tag_reg;
  assign walk_req_vpn   = walk_vpn_reg;
  assign ev_tlb_miss    = miss_event_reg;

endmodule
