`include "jv_defs.vh"

module jv_lsu_load_formal (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    ld_open_valid,
    input wire [                   `JV_CTX_W-1:0] ld_open_ctx,
    input wire                                    rd_valid,
    input wire [                   `JV_CTX_W-1:0] rd_ctx,
    input wire [                    `JV_PA_W-1:0] rd_addr,
    input wire [                             1:0] rd_len,
    input wire                                    rd_unit,
    input wire [                             1:0] rd_block,
    input wire [                 `JV_BLOCK_W-1:0] rd_shift,
    input wire                                    rd_size,
    input wire [                             2:0] rd_count,
    input wire [ `JV_ACCESS_ELEMS*`JV_ELEM_W-1:0] rd_elem,
    input wire [`JV_ACCESS_ELEMS*`JV_BLOCK_W-1:0] rd_offset,
    input wire                                    ld_close_valid,
    input wire [                   `JV_CTX_W-1:0] ld_close_ctx,
    input wire [                 `JV_CHECK_W-1:0] ld_close_fault,
    input wire                                    ld_close_dead,
    input wire                                    m_axi_arready,
    input wire                                    m_axi_rvalid,
    input wire [                `JV_AXI_ID_W-1:0] m_axi_rid,
    input wire [              `JV_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [                             1:0] m_axi_rresp,
    input wire                                    m_axi_rlast,
    input wire                                    m_axis_load_tready,
    input wire                                    track_pick
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam OP_N = `JV_LOAD_ROWS / 2;
  localparam CHECK_W = `JV_CHECK_W;
  localparam USER_W = `JV_LANE_N;
  localparam SLOT_W = $clog2(CHECK_W);
  // op counts per context, wide enough for every op held and the reads owed
  localparam N_W = 8;

  wire [         CTX_N-1:0] ld_room;
  wire [         CTX_N-1:0] rd_room;
  wire                      m_axi_arvalid;
  wire [  `JV_AXI_ID_W-1:0] m_axi_arid;
  wire [`JV_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen;
  wire [               2:0] m_axi_arsize;
  wire [               1:0] m_axi_arburst;
  wire                      m_axi_arlock;
  wire [               3:0] m_axi_arcache;
  wire [               2:0] m_axi_arprot;
  wire                      m_axi_rready;
  wire                      m_axis_load_tvalid;
  wire [    `JV_HALF_W-1:0] m_axis_load_tdata;
  wire [     `JV_CTX_W-1:0] m_axis_load_tid;
  wire                      m_axis_load_tlast;
  wire [    `JV_LANE_N-1:0] m_axis_load_tuser;
  wire [         CTX_N-1:0] ev_load_op;
  wire [         CTX_N-1:0] ev_read_beat;
  wire [         CTX_N-1:0] load_idle;

  jv_lsu_load u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_room           (ld_room),
      .ld_open_valid     (ld_open_valid),
      .ld_open_ctx       (ld_open_ctx),
      .rd_room           (rd_room),
      .rd_valid          (rd_valid),
      .rd_ctx            (rd_ctx),
      .rd_addr           (rd_addr),
      .rd_len            (rd_len),
      .rd_unit           (rd_unit),
      .rd_block          (rd_block),
      .rd_shift          (rd_shift),
      .rd_size           (rd_size),
      .rd_count          (rd_count),
      .rd_elem           (rd_elem),
      .rd_offset         (rd_offset),
      .ld_close_valid    (ld_close_valid),
      .ld_close_ctx      (ld_close_ctx),
      .ld_close_fault    (ld_close_fault),
      .ld_close_dead     (ld_close_dead),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axis_load_tvalid(m_axis_load_tvalid),
      .m_axis_load_tready(m_axis_load_tready),
      .m_axis_load_tdata (m_axis_load_tdata),
      .m_axis_load_tid   (m_axis_load_tid),
      .m_axis_load_tlast (m_axis_load_tlast),
      .m_axis_load_tuser (m_axis_load_tuser),
      .ev_load_op        (ev_load_op),
      .ev_read_beat      (ev_read_beat),
      .load_idle         (load_idle)
  );

  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // per-context reference counts: ops opened, closed and delivered, bursts owed
  reg  [CTX_N*N_W-1:0] opened_reg;
  reg  [CTX_N*N_W-1:0] closed_reg;
  reg  [CTX_N*N_W-1:0] freed_reg;
  reg  [CTX_N*N_W-1:0] bursts_reg;
  reg  [    CTX_N-1:0] half_reg;

  wire                 ar_sent = m_axi_arvalid && m_axi_arready;
  wire                 beat_out = m_axis_load_tvalid && m_axis_load_tready;

  function automatic [N_W-1:0] field;
    input [CTX_N*N_W-1:0] bits;
    input [CTX_W-1:0] ctx;
    begin
      field = bits[ctx*N_W+:N_W];
    end
  endfunction

  // access generation opens with room, reads and closes only an op it has open,
  // and reads only with read room; the subordinate answers only bursts it has
  // taken, with no read error
  always @* begin
    if (init_reg) assume (!rst_n);
    if (ld_open_valid) assume (ld_room[ld_open_ctx]);
    if (rd_valid) begin
      assume (rd_room[rd_ctx]);
      assume (field(opened_reg, rd_ctx) != field(closed_reg, rd_ctx));
    end
    if (ld_close_valid) begin
      assume (rst_n);
      assume (field(opened_reg, ld_close_ctx) != field(closed_reg, ld_close_ctx));
    end
    if (m_axi_rvalid) begin
      assume (rst_n);
      assume (field(bursts_reg, m_axi_rid) != {N_W{1'b0}});
    end
    assume (!m_axi_rresp[1]);
  end

  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      opened_reg <= {(CTX_N * N_W) {1'b0}};
      closed_reg <= {(CTX_N * N_W) {1'b0}};
      freed_reg  <= {(CTX_N * N_W) {1'b0}};
      bursts_reg <= {(CTX_N * N_W) {1'b0}};
      half_reg   <= {CTX_N{1'b0}};
    end else begin
      for (c = 0; c < CTX_N; c = c + 1) begin
        opened_reg[c*N_W+:N_W] <= opened_reg[c*N_W+:N_W] +
            {{(N_W - 1) {1'b0}}, ld_open_valid && ld_open_ctx == c[CTX_W-1:0]};
        closed_reg[c*N_W+:N_W] <= closed_reg[c*N_W+:N_W] +
            {{(N_W - 1) {1'b0}}, ld_close_valid && ld_close_ctx == c[CTX_W-1:0]};
        freed_reg[c*N_W+:N_W] <= freed_reg[c*N_W+:N_W] + {{(N_W - 1) {1'b0}},
            beat_out && m_axis_load_tlast && m_axis_load_tid == c[CTX_W-1:0]};
        bursts_reg[c*N_W+:N_W] <= bursts_reg[c*N_W+:N_W] +
            {{(N_W - 1) {1'b0}}, ar_sent && m_axi_arid == c[CTX_W-1:0]} -
            {{(N_W - 1) {1'b0}}, m_axi_rvalid && m_axi_rlast && m_axi_rid == c[CTX_W-1:0]};
        if (beat_out && m_axis_load_tid == c[CTX_W-1:0]) begin
          half_reg[c] <= !half_reg[c];
        end
      end
    end
  end

  // reservation, read addresses and the read channel
  genvar g;
  generate
    for (g = 0; g < CTX_N; g = g + 1) begin : g_ctx
      wire [N_W-1:0] in_use = opened_reg[g*N_W+:N_W] - freed_reg[g*N_W+:N_W];

      a_rows :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       (in_use <= OP_N && u_load.free_reg[g*($clog2(
          OP_N
      )+1)+:$clog2(
          OP_N
      )+1] == OP_N - in_use && ld_room[g] == (in_use < OP_N)));
      a_read_rows :
      assert property (@(posedge clk) init_reg || !rst_n || !m_axi_arvalid ||
                       m_axi_arid != g || in_use != {N_W{1'b0}});

      // beats leave half 0 then half 1, and only for an op already closed
      a_halves :
      assert property (@(posedge clk) init_reg || !rst_n || !beat_out || m_axis_load_tid != g ||
                       m_axis_load_tlast == half_reg[g]);
      a_closed_first :
      assert property (@(posedge clk) init_reg || !rst_n || !beat_out || m_axis_load_tid != g ||
                       closed_reg[g*N_W+:N_W] != freed_reg[g*N_W+:N_W]);

      c_full :
      cover property (@(posedge clk) !init_reg && rst_n && in_use == OP_N && beat_out &&
                      m_axis_load_tid == g && m_axis_load_tlast);
    end
  endgenerate

  a_rready :
  assert property (@(posedge clk) init_reg || !rst_n || m_axi_rready);

  // one op, chosen by the solver at its open, followed to its two beats: its close
  // is the one after the ops opened before it, and its beats the pair after theirs
  reg track_active_reg;
  reg [CTX_W-1:0] track_ctx_reg;
  reg [N_W-1:0] track_close_ahead_reg;
  reg [N_W-1:0] track_out_ahead_reg;
  reg track_closed_reg;
  reg track_dead_reg;
  reg track_fault_reg;
  reg [SLOT_W-1:0] track_slot_reg;

  wire track_open = !track_active_reg && track_pick && ld_open_valid && rst_n;
  wire [CTX_W-1:0] tctx = track_open ? ld_open_ctx : track_ctx_reg;
  wire close_here = ld_close_valid && ld_close_ctx == tctx;
  wire free_here = beat_out && m_axis_load_tlast && m_axis_load_tid == tctx;
  wire              track_beat = track_active_reg && beat_out && m_axis_load_tid == track_ctx_reg &&
      track_out_ahead_reg == {N_W{1'b0}};
  reg [SLOT_W-1:0] close_slot;

  integer s;
  always @* begin
    close_slot = {SLOT_W{1'b0}};
    for (s = CHECK_W - 1; s >= 0; s = s - 1) begin
      if (ld_close_fault[s]) close_slot = s[SLOT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      track_active_reg <= 1'b0;
    end else if (track_open) begin
      track_active_reg <= 1'b1;
      track_ctx_reg <= ld_open_ctx;
      track_close_ahead_reg <= field(
          opened_reg, tctx
      ) - field(
          closed_reg, tctx
      ) - {{(N_W - 1) {1'b0}}, close_here};
      track_out_ahead_reg <= field(
          opened_reg, tctx
      ) - field(
          freed_reg, tctx
      ) - {{(N_W - 1) {1'b0}}, free_here};
      track_closed_reg <= 1'b0;
    end else if (track_active_reg) begin
      if (close_here && !track_closed_reg) begin
        if (track_close_ahead_reg == {N_W{1'b0}}) begin
          track_closed_reg <= 1'b1;
          track_dead_reg   <= ld_close_dead;
          track_fault_reg  <= |ld_close_fault;
          track_slot_reg   <= close_slot;
        end else begin
          track_close_ahead_reg <= track_close_ahead_reg - 1'b1;
        end
      end
      if (free_here) begin
        if (track_out_ahead_reg == {N_W{1'b0}}) begin
          track_active_reg <= 1'b0;
        end else begin
          track_out_ahead_reg <= track_out_ahead_reg - 1'b1;
        end
      end
    end
  end

  wire [SLOT_W-1:0] slot_in_half = track_slot_reg - (m_axis_load_tlast ? USER_W : 0);
  wire              slot_half = track_slot_reg >= USER_W;

  a_track_closed :
  assert property (@(posedge clk) init_reg || !rst_n || !track_beat || track_closed_reg);
  a_track_dead :
  assert property (@(posedge clk) init_reg || !rst_n || !track_beat || !track_dead_reg ||
                   (m_axis_load_tdata == 0 && m_axis_load_tuser == 0));
  a_track_fault :
  assert property (@(posedge clk) init_reg || !rst_n || !track_beat || track_dead_reg ||
                   !track_fault_reg || slot_half != m_axis_load_tlast ||
                   m_axis_load_tuser[slot_in_half]);

  // the followed op makes a read of its own: its context's oldest op not closed
  reg track_read_reg;

  always @(posedge clk) begin
    if (!rst_n || track_open) begin
      track_read_reg <= 1'b0;
    end else if (track_active_reg && !track_closed_reg && track_close_ahead_reg == {N_W{1'b0}} &&
                 rd_valid && rd_ctx == track_ctx_reg) begin
      track_read_reg <= 1'b1;
    end
  end

  c_track_read :
  cover property (@(posedge clk) !init_reg && rst_n && track_beat && m_axis_load_tlast &&
                  track_read_reg && !track_dead_reg && track_closed_reg);

  c_track_out :
  cover property (@(posedge clk) !init_reg && rst_n && track_beat && m_axis_load_tlast &&
                  track_fault_reg && !track_dead_reg && track_slot_reg >= USER_W);

endmodule
