`include "jv_defs.vh"

module jv_vmem_load_formal (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  s_axis_load_tvalid,
    input wire [`JV_HALF_W-1:0] s_axis_load_tdata,
    input wire [ `JV_CTX_W-1:0] s_axis_load_tid,
    input wire                  s_axis_load_tlast,
    input wire [`JV_LANE_N-1:0] s_axis_load_tuser,
    input wire [ `JV_CTX_N-1:0] ld_note_valid,
    input wire [ `JV_CTX_N-1:0] ld_note_live,
    input wire                  disp_valid,
    input wire [`JV_DISP_W-1:0] disp_bus,
    input wire [ `JV_CTX_N-1:0] flush,
    input wire                  ld_wr_gnt,
    input wire [ `JV_CTX_W-1:0] track_ctx,
    input wire                  track_pick
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam HALF_W = `JV_HALF_W;
  localparam LANE_N = `JV_LANE_N;
  localparam LANE_W = `JV_LANE_W;
  localparam PREG_W = `JV_PREG_W;
  localparam ROB_W = `JV_ROB_W;
  localparam SEQ_W = `JV_LDSEQ_W;
  localparam INDEX_W = PREG_W - CTX_W;
  localparam SEQ_N = 1 << SEQ_W;
  localparam OWED_W = SEQ_W + 1;
  localparam LABEL_W = 8;
  localparam LABEL_N = HALF_W / LABEL_W;
  localparam [OWED_W-1:0] OWED_MAX = 2 * ((1 << SEQ_W) - 2);
  localparam LAND_PTR_W = $clog2(`JV_LAND_DEPTH) + 1;
  localparam [LAND_PTR_W-1:0] LAND_DEPTH = `JV_LAND_DEPTH;
  localparam LDQ_PTR_W = $clog2(`JV_UQ_DEPTH) + 1;
  localparam [LDQ_PTR_W-1:0] LDQ_DEPTH = `JV_UQ_DEPTH;

  // outputs that these proofs do not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   s_axis_load_tready;
  wire [      CTX_N-1:0] ld_room;
  wire                   ld_wr_req;
  wire [     PREG_W-1:0] ld_wr_pd;
  wire                   ld_wr_half;
  wire [     HALF_W-1:0] ld_wr_data;
  wire                   ld_wr_aged;
  wire                   ld_done_valid;
  wire [ `JV_DONE_W-1:0] ld_done;
  wire [      CTX_N-1:0] err_ldproto;
  wire [CTX_N*SEQ_W-1:0] ld_note_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_vmem_load u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_load_tvalid(s_axis_load_tvalid),
      .s_axis_load_tready(s_axis_load_tready),
      .s_axis_load_tdata (s_axis_load_tdata),
      .s_axis_load_tid   (s_axis_load_tid),
      .s_axis_load_tlast (s_axis_load_tlast),
      .s_axis_load_tuser (s_axis_load_tuser),
      .ld_note_valid     (ld_note_valid),
      .ld_note_seq       (ld_note_seq),
      .ld_note_live      (ld_note_live),
      .disp_valid        (disp_valid),
      .disp_bus          (disp_bus),
      .ld_room           (ld_room),
      .flush             (flush),
      .ld_wr_req         (ld_wr_req),
      .ld_wr_pd          (ld_wr_pd),
      .ld_wr_half        (ld_wr_half),
      .ld_wr_data        (ld_wr_data),
      .ld_wr_aged        (ld_wr_aged),
      .ld_wr_gnt         (ld_wr_gnt),
      .ld_done_valid     (ld_done_valid),
      .ld_done           (ld_done),
      .err_ldproto       (err_ldproto)
  );

  // start in reset, and keep the tracked context fixed
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg              init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg [ CTX_W-1:0] track_ctx_reg;
  reg              stream_wait_reg;
  reg [HALF_W-1:0] stream_data_reg;
  reg [ CTX_W-1:0] stream_tid_reg;
  reg              stream_last_reg;
  reg [LANE_N-1:0] stream_user_reg;

  always @(posedge clk) begin
    init_reg        <= 1'b0;
    track_ctx_reg   <= track_ctx;
    stream_wait_reg <= rst_n && s_axis_load_tvalid && !s_axis_load_tready;
    stream_data_reg <= s_axis_load_tdata;
    stream_tid_reg  <= s_axis_load_tid;
    stream_last_reg <= s_axis_load_tlast;
    stream_user_reg <= s_axis_load_tuser;
  end

  // the load-store unit is reset with the block and holds a beat until it is taken
  always @* begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (track_ctx == track_ctx_reg);
    if (!rst_n) assume (!s_axis_load_tvalid && flush == {CTX_N{1'b0}});
    if (!init_reg && rst_n && stream_wait_reg)
      assume (s_axis_load_tvalid && s_axis_load_tdata == stream_data_reg &&
              s_axis_load_tid == stream_tid_reg && s_axis_load_tlast == stream_last_reg &&
              s_axis_load_tuser == stream_user_reg);
  end

  wire                  beat_fire = s_axis_load_tvalid && s_axis_load_tready;
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire [     CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire                  disp_load = disp_valid && (disp_opc == `JV_UOPC_LD);
  wire [     CTX_W-1:0] write_ctx = ld_done[`JV_DONE_CTX];

`ifdef TWO_CONTEXTS
  // two contexts are enough to interleave, and the bound is the cheaper for it
  always @* begin
    assume (!track_ctx[1] && !s_axis_load_tid[1] && ld_note_valid[3:2] == 2'b00);
    if (disp_load) assume (!disp_ctx[1]);
  end
`endif

  // per-context reference: load numbers, owed beats, live loads, dispatch and write order
  wire [CTX_N*INDEX_W-1:0] live_seen;
  wire [CTX_N*INDEX_W-1:0] dispatched;
  wire [CTX_N*INDEX_W-1:0] write_index;
  wire [        CTX_N-1:0] write_half;
  wire [CTX_N*LABEL_W-1:0] next_label;

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX = c;
      reg  [  SEQ_W-1:0] seq_reg;
      reg  [ OWED_W-1:0] owed_reg;
      reg  [ OWED_W-1:0] arrive_reg;
      reg  [INDEX_W-1:0] live_seen_reg;
      reg  [INDEX_W-1:0] dispatched_reg;
      reg  [INDEX_W-1:0] write_index_reg;
      reg                write_half_reg;
      reg  [  SEQ_N-1:0] table_live_reg;
      reg  [INDEX_W-1:0] table_index_reg                              [0:SEQ_N-1];
      wire [  SEQ_W-1:0] arrive_seq = arrive_reg[OWED_W-1:1];
      wire               note = rst_n && ld_note_valid[c];
      wire               arrive = beat_fire && (s_axis_load_tid == c);
      wire               dispatch = disp_load && (disp_ctx == c);
      wire               write = ld_done_valid && (write_ctx == c);

      assign ld_note_seq[c*SEQ_W+:SEQ_W] = seq_reg;
      assign live_seen[c*INDEX_W+:INDEX_W] = live_seen_reg;
      assign dispatched[c*INDEX_W+:INDEX_W] = dispatched_reg;
      assign write_index[c*INDEX_W+:INDEX_W] = write_index_reg;
      assign write_half[c] = write_half_reg;
      assign next_label[c*LABEL_W+:LABEL_W] = {
        !table_live_reg[arrive_seq], arrive_reg[0], table_index_reg[arrive_seq]
      };

      // issue numbers every written load, rename dispatches the live ones in order
      always @* begin
        if (!rst_n) assume (!ld_note_valid[c] && !ld_note_live[c]);
        if (ld_note_live[c]) assume (ld_note_valid[c] && !flush[c]);
        if (ld_note_valid[c]) assume (owed_reg <= OWED_MAX);
        if (s_axis_load_tvalid && s_axis_load_tid == c) assume (owed_reg != {OWED_W{1'b0}});
        if (dispatch) begin
          assume (rst_n && !flush[c] && ld_room[c] && dispatched_reg != live_seen_reg);
          assume (disp_bus[`JV_DISP_PD0] == {CTX, dispatched_reg});
          assume (disp_bus[`JV_DISP_ROB] == dispatched_reg[ROB_W-1:0]);
        end
      end

      always @(posedge clk) begin
        if (note) begin
          table_live_reg[seq_reg]  <= ld_note_live[c];
          table_index_reg[seq_reg] <= live_seen_reg;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          seq_reg         <= {SEQ_W{1'b0}};
          owed_reg        <= {OWED_W{1'b0}};
          arrive_reg      <= {OWED_W{1'b0}};
          live_seen_reg   <= {INDEX_W{1'b0}};
          dispatched_reg  <= {INDEX_W{1'b0}};
          write_index_reg <= {INDEX_W{1'b0}};
          write_half_reg  <= 1'b0;
        end else begin
          seq_reg <= seq_reg + {{(SEQ_W - 1) {1'b0}}, note};
          owed_reg   <= owed_reg + {{(OWED_W - 2) {1'b0}}, note, 1'b0} -
              {{(OWED_W - 1) {1'b0}}, arrive};
          arrive_reg <= arrive_reg + {{(OWED_W - 1) {1'b0}}, arrive};
          live_seen_reg <= live_seen_reg + {{(INDEX_W - 1) {1'b0}}, ld_note_live[c]};

          // a flush squashes every load that has not written both beats
          if (flush[c]) begin
            dispatched_reg  <= live_seen_reg;
            write_index_reg <= live_seen_reg;
            write_half_reg  <= 1'b0;
          end else begin
            if (dispatch) begin
              dispatched_reg <= dispatched_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
            end
            if (write) begin
              write_half_reg <= !write_half_reg;
              if (write_half_reg) begin
                write_index_reg <= write_index_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
              end
            end
          end
        end
      end
    end
  endgenerate

  // every beat carries its own label in every byte, dead or live, beat and live index
  wire [LABEL_W-1:0] beat_label = next_label[s_axis_load_tid*LABEL_W+:LABEL_W];

  always @* begin
    if (s_axis_load_tvalid) assume (s_axis_load_tdata == {LABEL_N{beat_label}});
  end

`ifndef POINTERS_ONLY
  // beats are written per context in dispatch order, half 0 then half 1, once each
  wire [INDEX_W-1:0] expect_index = write_index[write_ctx*INDEX_W+:INDEX_W];
  wire               expect_half = write_half[write_ctx];
  wire [LABEL_W-1:0] expect_label = {1'b0, expect_half, expect_index};

  a_write_order :
  assert property (@(posedge clk) init_reg || !ld_done_valid ||
                   (ld_wr_pd == {write_ctx, expect_index} && ld_wr_half == expect_half &&
                    ld_done[`JV_DONE_GRP] == expect_half &&
                    ld_done[`JV_DONE_ROB] == expect_index[ROB_W-1:0]));
  a_write_data :
  assert property (@(posedge clk) init_reg || !ld_done_valid ||
                   ld_wr_data == {LABEL_N{expect_label}});
  a_write_dispatched :
  assert property (@(posedge clk) init_reg || !ld_done_valid ||
                   expect_index != dispatched[write_ctx*INDEX_W+:INDEX_W]);
  a_write_not_flushed :
  assert property (@(posedge clk) init_reg || !ld_done_valid || !flush[write_ctx]);
  a_write_granted :
  assert property (@(posedge clk) init_reg || ld_done_valid == (ld_wr_req && ld_wr_gnt));

  // one live load, chosen by the solver at its note, followed to both its writes
  reg track_active_reg;
  reg [INDEX_W-1:0] track_index_reg;
  reg [1:0] track_arrived_reg;
  reg [1:0] track_written_reg;
  reg [2*LANE_N-1:0] track_user_reg;
  wire               track_arrive = beat_fire && (s_axis_load_tid == track_ctx) &&
      !beat_label[LABEL_W-1] && (beat_label[INDEX_W-1:0] == track_index_reg);
  wire track_write = ld_done_valid && (write_ctx == track_ctx) && (expect_index == track_index_reg);
  wire [  LANE_N-1:0] track_user = ld_wr_half ? track_user_reg[LANE_N+:LANE_N] :
      track_user_reg[0+:LANE_N];
  reg [LANE_W-1:0] track_lane;

  integer slot;

  always @* begin
    track_lane = {LANE_W{1'b0}};
    for (slot = LANE_N - 1; slot >= 0; slot = slot - 1) begin
      if (track_user[slot]) track_lane = slot[LANE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush[track_ctx] || (track_written_reg == 2'b11)) begin
      track_active_reg <= 1'b0;
    end else if (!track_active_reg) begin
      if (track_pick && ld_note_live[track_ctx]) begin
        track_active_reg  <= 1'b1;
        track_index_reg   <= live_seen[track_ctx*INDEX_W+:INDEX_W];
        track_arrived_reg <= 2'b00;
        track_written_reg <= 2'b00;
      end
    end else begin
      if (track_arrive) begin
        track_arrived_reg[beat_label[INDEX_W]] <= 1'b1;
        if (beat_label[INDEX_W]) begin
          track_user_reg[LANE_N+:LANE_N] <= s_axis_load_tuser;
        end else begin
          track_user_reg[0+:LANE_N] <= s_axis_load_tuser;
        end
      end
      if (track_write) begin
        track_written_reg[ld_wr_half] <= 1'b1;
      end
    end
  end

  a_track_arrived :
  assert property (@(posedge clk) init_reg || !track_active_reg || !track_write ||
                   track_arrived_reg[ld_wr_half]);
  a_track_fault :
  assert property (@(posedge clk) init_reg || !track_active_reg || !track_write ||
                   (ld_done[`JV_DONE_EXC] == (track_user != {LANE_N{1'b0}}) &&
                    (track_user == {LANE_N{1'b0}} || ld_done[`JV_DONE_LANE] == track_lane)));
  a_track_once :
  assert property (@(posedge clk) init_reg || !track_active_reg || !track_write ||
                   !track_written_reg[ld_wr_half]);
`endif

  // landing and load-queue bounds, and nothing of a context in the request buffer after its flush
  reg [CTX_N-1:0] flush_prev_reg;

  always @(posedge clk) begin
    flush_prev_reg <= rst_n ? flush : {CTX_N{1'b0}};
  end

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_bound
      wire [LAND_PTR_W-1:0] land_used = u_load.land_wptr_reg[c*LAND_PTR_W+:LAND_PTR_W] -
          u_load.land_rptr_reg[c*LAND_PTR_W+:LAND_PTR_W];
      wire [ LDQ_PTR_W-1:0] ldq_used = u_load.ldq_wptr_reg[c*LDQ_PTR_W+:LDQ_PTR_W] -
          u_load.ldq_rptr_reg[c*LDQ_PTR_W+:LDQ_PTR_W];
      wire buffer_held = (u_load.out_valid_reg[0] && u_load.out_ctx_reg[0+:CTX_W] == c) ||
          (u_load.out_valid_reg[1] && u_load.out_ctx_reg[CTX_W+:CTX_W] == c) ||
          (u_load.out_valid_reg[2] && u_load.out_ctx_reg[2*CTX_W+:CTX_W] == c) ||
          (u_load.inflight_valid_reg && u_load.inflight_ctx_reg == c);

      a_land_bound :
      assert property (@(posedge clk) init_reg || land_used <= LAND_DEPTH);
      a_ldq_bound :
      assert property (@(posedge clk) init_reg || ldq_used <= LDQ_DEPTH);
      a_flush_buffer :
      assert property (@(posedge clk) init_reg || !flush_prev_reg[c] || !buffer_held);
    end
  endgenerate

  a_land_write_room :
  assert property (@(posedge clk) init_reg || !u_load.land_wr_en ||
                   !u_load.land_full[u_load.head_ctx_reg]);
  a_land_read_ready :
  assert property (@(posedge clk) init_reg || !u_load.read_fire ||
                   (!u_load.land_empty[u_load.read_ctx] && !u_load.ldq_empty[u_load.read_ctx]));
  a_buffer_room :
  assert property (@(posedge clk) init_reg || !u_load.out_push || u_load.out_placed);
  a_buffer_packed :
  assert property (@(posedge clk) init_reg ||
                   (u_load.out_valid_reg & (u_load.out_valid_reg + 3'd1)) == 3'd0);
  a_buffer_inflight :
  assert property (@(posedge clk) init_reg || !u_load.inflight_valid_reg ||
                   !u_load.out_valid_reg[2]);

  // a write request is aged exactly when it has waited eight cycles
  reg [3:0] request_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !ld_wr_req || ld_wr_gnt) begin
      request_wait_reg <= 4'd0;
    end else if (request_wait_reg != 4'd15) begin
      request_wait_reg <= request_wait_reg + 4'd1;
    end
  end

  a_aged :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   ld_wr_aged == (ld_wr_req && request_wait_reg >= 4'd8));
  a_aged_count :
  assert property (@(posedge clk) init_reg || !rst_n ||
                   (u_load.out_valid_reg[0] ? (!ld_wr_req || u_load.age_reg ==
                    ((request_wait_reg >= 4'd8) ? 4'd8 : request_wait_reg)) :
                    u_load.age_reg == 4'd0));

`ifndef POINTERS_ONLY
  // reachability
  c_aged_grant :
  cover property (@(posedge clk) !init_reg && ld_wr_aged && ld_wr_gnt);
  c_both_written :
  cover property (@(posedge clk) !init_reg && track_active_reg && track_written_reg == 2'b01 &&
                  track_write && ld_wr_half);
  c_flush_buffered :
  cover property (@(posedge clk) !init_reg && u_load.out_valid_reg[0] &&
                  flush[u_load.out_ctx_reg[CTX_W-1:0]]);
  c_early_beat :
  cover property (@(posedge clk) !init_reg && !u_load.land_empty[track_ctx] &&
                  u_load.ldq_empty[track_ctx] && track_active_reg && track_written_reg == 2'b01);
  c_dead_dropped :
  cover property (@(posedge clk) !init_reg && track_active_reg && u_load.head_pop &&
                  !u_load.head_live && u_load.head_ctx_reg == track_ctx && track_write);
`endif

endmodule
