`include "jv_defs.vh"

module jv_lsu_tlb (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [              `JV_LSU_PORT_N-1:0] lookup_valid,
    input  wire [    `JV_LSU_PORT_N*`JV_CTX_W-1:0] lookup_ctx,
    input  wire [`JV_LSU_PORT_N*`JV_LSU_VPN_W-1:0] lookup_vpn,
    output wire [              `JV_LSU_PORT_N-1:0] result_valid,
    output wire [              `JV_LSU_PORT_N-1:0] result_miss,
    output wire [              `JV_LSU_PORT_N-1:0] result_nomap,
    output wire [`JV_LSU_PORT_N*`JV_LSU_PPN_W-1:0] result_ppn,
    output wire [              `JV_LSU_PORT_N-1:0] result_read,
    output wire [              `JV_LSU_PORT_N-1:0] result_write,
    output wire [    `JV_CTX_N*`JV_LSU_PORT_N-1:0] walk_wait,
    input  wire                                    inv_valid,
    input  wire                                    inv_page,
    input  wire [                   `JV_CTX_W-1:0] inv_ctx,
    input  wire [               `JV_LSU_VPN_W-1:0] inv_vpn,
    output wire                                    m_walk_valid,
    input  wire                                    m_walk_ready,
    output wire [          `JV_LSU_WALK_TAG_W-1:0] m_walk_tag,
    output wire [               `JV_LSU_VPN_W-1:0] m_walk_vpn,
    input  wire                                    s_walk_valid,
    input  wire [          `JV_LSU_WALK_TAG_W-1:0] s_walk_tag,
    input  wire [               `JV_LSU_PPN_W-1:0] s_walk_ppn,
    input  wire                                    s_walk_read,
    input  wire                                    s_walk_write,
    input  wire                                    s_walk_nomap,
    output wire [                   `JV_CTX_N-1:0] ev_walk
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PORT_N = `JV_LSU_PORT_N;
  localparam PORT_W = (PORT_N > 1) ? $clog2(PORT_N) : 1;
  localparam VPN_W = `JV_LSU_VPN_W;
  localparam PPN_W = `JV_LSU_PPN_W;
  localparam TAG_W = `JV_LSU_WALK_TAG_W;
  localparam ENTRY_N = `JV_LSU_TLB_N;
  localparam LEVEL_N = $clog2(ENTRY_N);

  // one walk slot per context and port, numbered as the walk tag
  localparam SLOT_N = CTX_N * PORT_N;
  localparam SLOT_W = $clog2(SLOT_N);
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_IDLE = 2'd0;
  localparam [STATE_W-1:0] SLOT_REQUEST = 2'd1;
  localparam [STATE_W-1:0] SLOT_WALK = 2'd2;
  localparam [STATE_W-1:0] SLOT_DONE = 2'd3;

  // entries
  reg  [       ENTRY_N-1:0] entry_valid_reg;
  reg  [       ENTRY_N-1:0] entry_valid_next;
  reg  [ ENTRY_N*CTX_W-1:0] entry_ctx_reg;
  reg  [ ENTRY_N*VPN_W-1:0] entry_vpn_reg;
  reg  [ ENTRY_N*PPN_W-1:0] entry_ppn_reg;
  reg  [       ENTRY_N-1:0] entry_read_reg;
  reg  [       ENTRY_N-1:0] entry_write_reg;
  reg  [       ENTRY_N-1:0] written_reg;
  reg  [       ENTRY_N-1:1] plru_reg;
  reg  [       ENTRY_N-1:1] plru_next;

  // walk slots
  reg  [SLOT_N*STATE_W-1:0] slot_state_reg;
  reg  [SLOT_N*STATE_W-1:0] slot_state_next;
  reg  [  SLOT_N*VPN_W-1:0] slot_vpn_reg;
  reg  [  SLOT_N*VPN_W-1:0] slot_vpn_next;
  reg  [        SLOT_N-1:0] slot_nocache_reg;
  reg  [        SLOT_N-1:0] slot_nocache_next;
  reg  [  SLOT_N*PPN_W-1:0] slot_ppn_reg;
  reg  [        SLOT_N-1:0] slot_read_reg;
  reg  [        SLOT_N-1:0] slot_write_reg;
  reg  [        SLOT_N-1:0] slot_nomap_reg;
  reg  [        SLOT_N-1:0] slot_respond;
  reg  [        SLOT_N-1:0] slot_inv_hit;

  // lookup stage 1, after the compare
  reg  [        PORT_N-1:0] s1_valid_reg;
  reg  [  PORT_N*CTX_W-1:0] s1_ctx_reg;
  reg  [  PORT_N*VPN_W-1:0] s1_vpn_reg;
  reg  [PORT_N*ENTRY_N-1:0] s1_match_reg;
  reg  [        PORT_N-1:0] s1_serve_reg;
  reg  [  PORT_N*PPN_W-1:0] s1_serve_ppn_reg;
  reg  [        PORT_N-1:0] s1_serve_read_reg;
  reg  [        PORT_N-1:0] s1_serve_write_reg;
  reg  [        PORT_N-1:0] s1_serve_nomap_reg;

  // lookup results
  reg  [        PORT_N-1:0] result_valid_reg;
  reg  [        PORT_N-1:0] result_miss_reg;
  reg  [        PORT_N-1:0] result_nomap_reg;
  reg  [  PORT_N*PPN_W-1:0] result_ppn_reg;
  reg  [        PORT_N-1:0] result_read_reg;
  reg  [        PORT_N-1:0] result_write_reg;

  // fill stage, one walk response behind
  reg                       fill_valid_reg;
  reg  [         CTX_W-1:0] fill_ctx_reg;
  reg  [         VPN_W-1:0] fill_vpn_reg;
  reg  [         PPN_W-1:0] fill_ppn_reg;
  reg                       fill_read_reg;
  reg                       fill_write_reg;

  // walk request
  reg                       walk_valid_reg;
  reg  [         TAG_W-1:0] walk_tag_reg;
  reg  [         VPN_W-1:0] walk_vpn_reg;
  reg  [        SLOT_W-1:0] walk_turn_reg;

  // stage 0 compare and slot check
  reg  [PORT_N*ENTRY_N-1:0] lookup_match;
  reg  [        PORT_N-1:0] lookup_serve;
  reg  [        SLOT_N-1:0] slot_consume;
  reg  [  PORT_N*PPN_W-1:0] lookup_slot_ppn;
  reg  [        PORT_N-1:0] lookup_slot_read;
  reg  [        PORT_N-1:0] lookup_slot_write;
  reg  [        PORT_N-1:0] lookup_slot_nomap;

  // stage 1 read
  reg  [PORT_N*ENTRY_N-1:0] live_match;
  reg  [        PORT_N-1:0] s1_miss;
  reg  [  PORT_N*PPN_W-1:0] s1_ppn;
  reg  [        PORT_N-1:0] s1_read;
  reg  [        PORT_N-1:0] s1_write;
  reg  [        PORT_N-1:0] s1_nomap;
  reg  [        SLOT_N-1:0] slot_start;

  // fill and invalidation
  reg  [       ENTRY_N-1:0] inv_match;
  reg  [       ENTRY_N-1:0] fill_match;
  reg  [       ENTRY_N-1:0] free_first;
  reg  [       ENTRY_N-1:0] plru_victim;
  reg  [       ENTRY_N-1:0] fill_target;
  reg                       fill_inv_hit;
  wire                      fill_write;
  wire                      respond_cacheable;
  wire [        SLOT_W-1:0] respond_slot;

  // walk request pick
  wire                      walk_load;
  reg  [        SLOT_N-1:0] walk_pick;
  reg  [         TAG_W-1:0] walk_pick_tag;
  reg  [         VPN_W-1:0] walk_pick_vpn;
  reg  [        SLOT_W-1:0] walk_turn_next;

  // points every node on the path of the touched entry away from it
  function automatic [ENTRY_N-1:1] plru_touch;
    input [ENTRY_N-1:1] bits;
    input [ENTRY_N-1:0] touched;
    integer node;
    integer level;
    integer first;
    integer span;
    integer leaf;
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

  // stage 0
  always @* begin : lookup_compare
    integer port;
    integer entry;
    integer slot;
    reg [CTX_W-1:0] ctx;
    reg [VPN_W-1:0] vpn;

    lookup_match = {(PORT_N * ENTRY_N) {1'b0}};
    lookup_serve = {PORT_N{1'b0}};
    slot_consume = {SLOT_N{1'b0}};
    lookup_slot_ppn = {(PORT_N * PPN_W) {1'b0}};
    lookup_slot_read = {PORT_N{1'b0}};
    lookup_slot_write = {PORT_N{1'b0}};
    lookup_slot_nomap = {PORT_N{1'b0}};

    for (port = 0; port < PORT_N; port = port + 1) begin
      ctx = lookup_ctx[port*CTX_W+:CTX_W];
      vpn = lookup_vpn[port*VPN_W+:VPN_W];

      for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
        lookup_match[port*ENTRY_N+entry] = entry_valid_reg[entry] &&
            (entry_ctx_reg[entry*CTX_W+:CTX_W] == ctx) &&
            (entry_vpn_reg[entry*VPN_W+:VPN_W] == vpn);
      end

      // a finished walk serves the first lookup of its slot with the same page,
      // and any lookup of the slot retires the result
      for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
        if (lookup_valid[port] && (slot[SLOT_W-1:PORT_W] == ctx) &&
            (slot[PORT_W-1:0] == port[PORT_W-1:0]) &&
            (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_DONE)) begin
          slot_consume[slot] = 1'b1;
          if (slot_vpn_reg[slot*VPN_W+:VPN_W] == vpn) begin
            lookup_serve[port] = 1'b1;
            lookup_slot_ppn[port*PPN_W+:PPN_W] = slot_ppn_reg[slot*PPN_W+:PPN_W];
            lookup_slot_read[port] = slot_read_reg[slot];
            lookup_slot_write[port] = slot_write_reg[slot];
            lookup_slot_nomap[port] = slot_nomap_reg[slot];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    s1_ctx_reg         <= lookup_ctx;
    s1_vpn_reg         <= lookup_vpn;
    s1_match_reg       <= lookup_match;
    s1_serve_ppn_reg   <= lookup_slot_ppn;
    s1_serve_read_reg  <= lookup_slot_read;
    s1_serve_write_reg <= lookup_slot_write;
    s1_serve_nomap_reg <= lookup_slot_nomap;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= {PORT_N{1'b0}};
      s1_serve_reg <= {PORT_N{1'b0}};
    end else begin
      s1_valid_reg <= lookup_valid;
      s1_serve_reg <= lookup_serve & lookup_valid;
    end
  end

  // stage 1
  always @* begin : lookup_read
    integer port;
    integer entry;
    integer slot;

    live_match = {(PORT_N * ENTRY_N) {1'b0}};
    s1_miss = {PORT_N{1'b0}};
    s1_ppn = {(PORT_N * PPN_W) {1'b0}};
    s1_read = {PORT_N{1'b0}};
    s1_write = {PORT_N{1'b0}};
    s1_nomap = {PORT_N{1'b0}};
    slot_start = {SLOT_N{1'b0}};

    for (port = 0; port < PORT_N; port = port + 1) begin
      // an entry invalidated or given to another page since the compare no
      // longer counts; a refill of the same page is read as it stands
      live_match[port*ENTRY_N+:ENTRY_N] = s1_match_reg[port*ENTRY_N+:ENTRY_N] &
          entry_valid_reg & ~written_reg & {ENTRY_N{s1_valid_reg[port]}};

      if (s1_serve_reg[port]) begin
        s1_ppn[port*PPN_W+:PPN_W] = s1_serve_ppn_reg[port*PPN_W+:PPN_W];
        s1_read[port] = s1_serve_read_reg[port];
        s1_write[port] = s1_serve_write_reg[port];
        s1_nomap[port] = s1_serve_nomap_reg[port];
      end else begin
        for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
          s1_ppn[port*PPN_W+:PPN_W] = s1_ppn[port*PPN_W+:PPN_W] |
              (entry_ppn_reg[entry*PPN_W+:PPN_W] & {PPN_W{live_match[port*ENTRY_N+entry]}});
          s1_read[port] = s1_read[port] | (entry_read_reg[entry] & live_match[port*ENTRY_N+entry]);
          s1_write[port] = s1_write[port] |
              (entry_write_reg[entry] & live_match[port*ENTRY_N+entry]);
        end
      end

      s1_miss[port] = s1_valid_reg[port] && !s1_serve_reg[port] &&
          !(|live_match[port*ENTRY_N+:ENTRY_N]);

      // a miss starts a walk only from an idle slot; otherwise the requester
      // waits for the slot and looks up again
      for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
        if (s1_miss[port] && (slot[SLOT_W-1:PORT_W] == s1_ctx_reg[port*CTX_W+:CTX_W]) &&
            (slot[PORT_W-1:0] == port[PORT_W-1:0]) &&
            (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_IDLE)) begin
          slot_start[slot] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    result_ppn_reg   <= s1_ppn;
    result_read_reg  <= s1_read;
    result_write_reg <= s1_write;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= {PORT_N{1'b0}};
      result_miss_reg  <= {PORT_N{1'b0}};
      result_nomap_reg <= {PORT_N{1'b0}};
    end else begin
      result_valid_reg <= s1_valid_reg;
      result_miss_reg  <= s1_miss;
      result_nomap_reg <= s1_nomap & s1_valid_reg;
    end
  end

  // walk responses
  assign respond_slot = s_walk_tag[SLOT_W-1:0];

  always @* begin : invalidation_compare
    integer entry;
    integer slot;

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      inv_match[entry] = inv_valid && entry_valid_reg[entry] &&
          (entry_ctx_reg[entry*CTX_W+:CTX_W] == inv_ctx) &&
          (!inv_page || (entry_vpn_reg[entry*VPN_W+:VPN_W] == inv_vpn));
    end

    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      slot_inv_hit[slot] = inv_valid && (slot[SLOT_W-1:PORT_W] == inv_ctx) &&
          (!inv_page || (slot_vpn_reg[slot*VPN_W+:VPN_W] == inv_vpn));
      slot_respond[slot] = s_walk_valid && (respond_slot == slot[SLOT_W-1:0]) &&
          (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_WALK);
    end

    fill_inv_hit = inv_valid && (fill_ctx_reg == inv_ctx) &&
        (!inv_page || (fill_vpn_reg == inv_vpn));
  end

  // a walk that an invalidation overtook still serves its slot but is not cached
  assign respond_cacheable = (|slot_respond) && !s_walk_nomap &&
      !(|(slot_respond & (slot_nocache_reg | slot_inv_hit)));

  always @(posedge clk) begin
    if (|slot_respond) begin
      fill_ctx_reg   <= respond_slot[SLOT_W-1:PORT_W];
      fill_vpn_reg   <= slot_vpn_reg[respond_slot*VPN_W+:VPN_W];
      fill_ppn_reg   <= s_walk_ppn;
      fill_read_reg  <= s_walk_read;
      fill_write_reg <= s_walk_write;
    end
  end

  // fill target: the entry already holding the page, else the first free
  // entry, else the tree's choice
  always @* begin : fill_choice
    integer entry;
    reg taken;

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      fill_match[entry] = entry_valid_reg[entry] &&
          (entry_ctx_reg[entry*CTX_W+:CTX_W] == fill_ctx_reg) &&
          (entry_vpn_reg[entry*VPN_W+:VPN_W] == fill_vpn_reg);
    end

    taken = 1'b0;
    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      free_first[entry] = !entry_valid_reg[entry] && !taken;
      taken = taken || !entry_valid_reg[entry];
    end

    plru_victim = plru_pick(plru_reg);

    if (|fill_match) begin
      fill_target = fill_match;
    end else if (|free_first) begin
      fill_target = free_first;
    end else begin
      fill_target = plru_victim;
    end
  end

  assign fill_write = fill_valid_reg && !fill_inv_hit;

  always @* begin : entry_update
    integer port;

    entry_valid_next = entry_valid_reg & ~inv_match;
    if (fill_write) begin
      entry_valid_next = entry_valid_next | fill_target;
    end

    // hits in port order, then the fill, as the most recent use
    plru_next = plru_reg;
    for (port = 0; port < PORT_N; port = port + 1) begin
      plru_next = plru_touch(plru_next, live_match[port*ENTRY_N+:ENTRY_N]);
    end
    if (fill_write) begin
      plru_next = plru_touch(plru_next, fill_target);
    end
  end

  always @(posedge clk) begin : entry_write
    integer entry;

    for (entry = 0; entry < ENTRY_N; entry = entry + 1) begin
      if (fill_write && fill_target[entry]) begin
        entry_ctx_reg[entry*CTX_W+:CTX_W] <= fill_ctx_reg;
        entry_vpn_reg[entry*VPN_W+:VPN_W] <= fill_vpn_reg;
        entry_ppn_reg[entry*PPN_W+:PPN_W] <= fill_ppn_reg;
        entry_read_reg[entry]             <= fill_read_reg;
        entry_write_reg[entry]            <= fill_write_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRY_N{1'b0}};
      written_reg     <= {ENTRY_N{1'b0}};
      plru_reg        <= {(ENTRY_N - 1) {1'b0}};
      fill_valid_reg  <= 1'b0;
    end else begin
      entry_valid_reg <= entry_valid_next;
      written_reg     <= (fill_write && !(|fill_match)) ? fill_target : {ENTRY_N{1'b0}};
      plru_reg        <= plru_next;
      fill_valid_reg  <= respond_cacheable;
    end
  end

  // walk request, round robin over slots waiting to send
  assign walk_load = !walk_valid_reg || m_walk_ready;

  always @* begin : walk_request_pick
    integer step;
    integer slot;
    reg found;

    walk_pick = {SLOT_N{1'b0}};
    walk_pick_tag = {TAG_W{1'b0}};
    walk_pick_vpn = {VPN_W{1'b0}};
    walk_turn_next = walk_turn_reg;
    found = 1'b0;

    // the turn is the slot after the last one sent
    for (step = 0; step < 2 * SLOT_N; step = step + 1) begin
      slot = step & (SLOT_N - 1);
      if (!found && (step >= SLOT_N || slot >= walk_turn_reg) &&
          (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_REQUEST)) begin
        found = 1'b1;
        walk_pick[slot] = 1'b1;
        walk_pick_tag = slot[TAG_W-1:0];
        walk_turn_next = slot[SLOT_W-1:0] + 1'b1;
        walk_pick_vpn = slot_vpn_reg[slot*VPN_W+:VPN_W];
      end
    end

    if (!walk_load) begin
      walk_turn_next = walk_turn_reg;
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_tag_reg <= walk_pick_tag;
      walk_vpn_reg <= walk_pick_vpn;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
      walk_turn_reg  <= {SLOT_W{1'b0}};
    end else begin
      if (walk_load) begin
        walk_valid_reg <= |walk_pick;
      end
      walk_turn_reg <= walk_turn_next;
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
      port = slot & (PORT_N - 1);

      case (slot_state_reg[slot*STATE_W+:STATE_W])
        SLOT_IDLE: begin
          if (slot_start[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_REQUEST;
            slot_vpn_next[slot*VPN_W+:VPN_W] = s1_vpn_reg[port*VPN_W+:VPN_W];
            slot_nocache_next[slot] = 1'b0;
          end
        end
        SLOT_REQUEST: begin
          if (walk_load && walk_pick[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_WALK;
          end
          if (slot_inv_hit[slot]) begin
            slot_nocache_next[slot] = 1'b1;
          end
        end
        SLOT_WALK: begin
          if (slot_respond[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_DONE;
          end
          if (slot_inv_hit[slot]) begin
            slot_nocache_next[slot] = 1'b1;
          end
        end
        default: begin
          if (slot_consume[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin : slot_result
    integer slot;

    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      if (slot_respond[slot]) begin
        slot_ppn_reg[slot*PPN_W+:PPN_W] <= s_walk_ppn;
        slot_read_reg[slot]             <= s_walk_read;
        slot_write_reg[slot]            <= s_walk_write;
        slot_nomap_reg[slot]            <= s_walk_nomap;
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
    end else begin
      slot_state_reg   <= slot_state_next;
      slot_nocache_reg <= slot_nocache_next;
    end
  end

  // outputs
  genvar s;
  generate
    for (s = 0; s < SLOT_N; s = s + 1) begin : g_wait
      assign walk_wait[s] = (slot_state_reg[s*STATE_W+:STATE_W] == SLOT_REQUEST) ||
          (slot_state_reg[s*STATE_W+:STATE_W] == SLOT_WALK);
    end
  endgenerate

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_event
      assign ev_walk[c] = |slot_start[c*PORT_N+:PORT_N];
    end
  endgenerate

  assign result_valid = result_valid_reg;
  assign result_miss  = result_miss_reg;
  assign result_nomap = result_nomap_reg;
  assign result_ppn   = result_ppn_reg;
  assign result_read  = result_read_reg;
  assign result_write = result_write_reg;
  assign m_walk_valid = walk_valid_reg;
  assign m_walk_tag   = walk_tag_reg;
  assign m_walk_vpn   = walk_vpn_reg;

endmodule
