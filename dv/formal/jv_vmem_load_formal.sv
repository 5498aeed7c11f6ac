`include "jv_defs.vh"

`ifdef INDUCTION
// the landing-RAM rows, for the placement invariants
module jv_vmem_land_rows (
    input wire [63:0] rows[0:63]
);
endmodule

bind fakeregfile_64x64 jv_vmem_land_rows u_rows (.rows(mem));
`endif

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
  localparam POS_W = INDEX_W + 1;
  localparam LABEL_W = 8;
  localparam LABEL_N = HALF_W / LABEL_W;
  localparam [OWED_W-1:0] OWED_MAX = 2 * ((1 << SEQ_W) - 2);
  localparam LAND_PTR_W = $clog2(`JV_LAND_DEPTH) + 1;
  localparam [LAND_PTR_W-1:0] LAND_DEPTH = `JV_LAND_DEPTH;
  localparam LDQ_PTR_W = $clog2(`JV_UQ_DEPTH) + 1;
  localparam [LDQ_PTR_W-1:0] LDQ_DEPTH = `JV_UQ_DEPTH;
  localparam LDQ_N = `JV_UQ_DEPTH;
  localparam LAND_IDX = $clog2(`JV_LAND_DEPTH);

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
  // two contexts are enough to interleave, and the proofs are the cheaper for it
  always @* begin
    assume (!track_ctx[1] && !s_axis_load_tid[1] && ld_note_valid[3:2] == 2'b00);
    if (disp_load) assume (!disp_ctx[1]);
  end
`endif

`ifdef THREE_CONTEXTS
  // context 3 idles, so the landing read chooses among three
  always @* begin
    assume (track_ctx != 2'd3 && s_axis_load_tid != 2'd3 && !ld_note_valid[3]);
    if (disp_load) assume (disp_ctx != 2'd3);
  end
`endif

  // per-context reference: load numbers, owed beats, live loads, dispatch and write order
  wire [      CTX_N*INDEX_W-1:0] live_seen;
  wire [      CTX_N*INDEX_W-1:0] dispatched;
  wire [      CTX_N*INDEX_W-1:0] write_index;
  wire [              CTX_N-1:0] write_half;
  wire [      CTX_N*LABEL_W-1:0] next_label;
  wire [       CTX_N*OWED_W-1:0] owed;
  wire [       CTX_N*OWED_W-1:0] arrived;
  wire [        CTX_N*SEQ_W-1:0] note_seq;
  wire [        CTX_N*SEQ_N-1:0] alive;
  wire [        CTX_N*SEQ_N-1:0] noted_live;
  wire [        CTX_N*SEQ_N-1:0] owed_loads;
  wire [        CTX_N*SEQ_N-1:0] fresh;
  wire [CTX_N*SEQ_N*INDEX_W-1:0] noted_index;
  wire [      CTX_N*INDEX_W-1:0] flush_index;
  wire [        CTX_N*POS_W-1:0] next_pos;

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
      reg  [  SEQ_N-1:0] fresh_reg;
      reg  [  SEQ_N-1:0] owed_mask_reg;
      reg  [INDEX_W-1:0] table_index_reg                         [0:SEQ_N-1];
      reg  [INDEX_W-1:0] flush_index_reg;
      reg  [  POS_W-1:0] next_pos_reg;
      wire [  SEQ_N-1:0] alive_load = table_live_reg & fresh_reg;
      genvar seq;
      wire [SEQ_W-1:0] arrive_seq = arrive_reg[OWED_W-1:1];
      wire             note = rst_n && ld_note_valid[c];
      wire             arrive = beat_fire && (s_axis_load_tid == c);
      wire             dispatch = disp_load && (disp_ctx == c);
      wire             write = ld_done_valid && (write_ctx == c);

      assign ld_note_seq[c*SEQ_W+:SEQ_W] = seq_reg;
      assign live_seen[c*INDEX_W+:INDEX_W] = live_seen_reg;
      assign dispatched[c*INDEX_W+:INDEX_W] = dispatched_reg;
      assign write_index[c*INDEX_W+:INDEX_W] = write_index_reg;
      assign write_half[c] = write_half_reg;
      assign owed[c*OWED_W+:OWED_W] = owed_reg;
      assign arrived[c*OWED_W+:OWED_W] = arrive_reg;
      assign note_seq[c*SEQ_W+:SEQ_W] = seq_reg;
      assign alive[c*SEQ_N+:SEQ_N] = alive_load;
      assign noted_live[c*SEQ_N+:SEQ_N] = table_live_reg;
      assign fresh[c*SEQ_N+:SEQ_N] = fresh_reg;
      assign owed_loads[c*SEQ_N+:SEQ_N] = owed_mask_reg;
      assign flush_index[c*INDEX_W+:INDEX_W] = flush_index_reg;
      for (seq = 0; seq < SEQ_N; seq = seq + 1) begin : g_seq
        assign noted_index[(c*SEQ_N+seq)*INDEX_W+:INDEX_W] = table_index_reg[seq];
      end
      assign next_pos[c*POS_W+:POS_W] = next_pos_reg;

      // a live beat is named by its position among the live beats, two per live load
      assign next_label[c*LABEL_W+:LABEL_W] = {
        !alive_load[arrive_seq], arrive_reg[0], next_pos_reg[POS_W-1:1]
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
          fresh_reg       <= {SEQ_N{1'b0}};
          owed_mask_reg   <= {SEQ_N{1'b0}};
          flush_index_reg <= {INDEX_W{1'b0}};
          next_pos_reg    <= {POS_W{1'b0}};
        end else begin
          seq_reg <= seq_reg + {{(SEQ_W - 1) {1'b0}}, note};
          owed_reg   <= owed_reg + {{(OWED_W - 2) {1'b0}}, note, 1'b0} -
              {{(OWED_W - 1) {1'b0}}, arrive};
          arrive_reg <= arrive_reg + {{(OWED_W - 1) {1'b0}}, arrive};
          live_seen_reg <= live_seen_reg + {{(INDEX_W - 1) {1'b0}}, ld_note_live[c]};
          if (note) begin
            owed_mask_reg[seq_reg] <= 1'b1;
          end
          if (arrive && arrive_reg[0]) begin
            owed_mask_reg[arrive_seq] <= 1'b0;
          end

          // a flush squashes every load that has not written both beats
          if (flush[c]) begin
            dispatched_reg  <= live_seen_reg;
            write_index_reg <= live_seen_reg;
            write_half_reg  <= 1'b0;
            fresh_reg       <= {SEQ_N{1'b0}};
            flush_index_reg <= live_seen_reg;
            next_pos_reg    <= {live_seen_reg, 1'b0};
          end else begin
            if (note) begin
              fresh_reg[seq_reg] <= 1'b1;
            end
            if (arrive && alive_load[arrive_seq]) begin
              next_pos_reg <= next_pos_reg + {{(POS_W - 1) {1'b0}}, 1'b1};
            end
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

  // the data of every write is checked on the tracked load, which the solver may pick freely
  a_write_data :
  assert property (@(posedge clk) init_reg || !track_active_reg || !track_write ||
                   ld_wr_data == {LABEL_N{expect_label}});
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

`ifdef INDUCTION
  // positions of live beats per context, in units of beats: written, read, landed, next to arrive
  wire [     CTX_N*POS_W-1:0] write_pos;
  wire [     CTX_N*POS_W-1:0] read_pos;
  wire [     CTX_N*POS_W-1:0] land_pos;
  wire [         CTX_N*2-1:0] buffer_held;
  wire [           CTX_N-1:0] head_alive;
  wire [           CTX_N-1:0] skid_alive;
  wire [  CTX_N*LAND_IDX-1:0] land_first;
  wire [CTX_N*LAND_PTR_W-1:0] land_count;

  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_place
      localparam [CTX_W-1:0] CTX = c;
      wire [OWED_W-1:0] arrive_count = u_load.arrive_count_reg[c*OWED_W+:OWED_W];
      wire [SEQ_N-1:0] live_mask = u_load.live_mask_reg[c*SEQ_N+:SEQ_N];
      wire head_here = u_load.head_valid_reg && u_load.head_ctx_reg == CTX;
      wire skid_here = u_load.skid_valid_reg && u_load.skid_ctx_reg == CTX;
      wire [OWED_W-1:0] skid_count = arrive_count + {{(OWED_W - 1) {1'b0}}, head_here};
      wire [OWED_W-1:0] owed_beats = owed[c*OWED_W+:OWED_W];
      wire [OWED_W-1:0] arrive_beats = arrived[c*OWED_W+:OWED_W];
      wire [SEQ_N-1:0] alive_loads = alive[c*SEQ_N+:SEQ_N];
      wire [INDEX_W-1:0] seen = live_seen[c*INDEX_W+:INDEX_W];
      wire [INDEX_W-1:0] sent = dispatched[c*INDEX_W+:INDEX_W];
      wire [POS_W-1:0] next = next_pos[c*POS_W+:POS_W];
      wire [  POS_W-1:0] span = {1'b0, owed_beats} + {{(POS_W - 1) {1'b0}}, head_here} +
          {{(POS_W - 1) {1'b0}}, skid_here};
      wire [LAND_PTR_W-1:0] land_used = u_load.land_wptr_reg[c*LAND_PTR_W+:LAND_PTR_W] -
          u_load.land_rptr_reg[c*LAND_PTR_W+:LAND_PTR_W];
      wire [ LDQ_PTR_W-1:0] ldq_used = u_load.ldq_wptr_reg[c*LDQ_PTR_W+:LDQ_PTR_W] -
          u_load.ldq_rptr_reg[c*LDQ_PTR_W+:LDQ_PTR_W];
      wire ldq_half = u_load.ldq_half_reg[c];
      wire [INDEX_W-1:0] read_index = sent - {{(INDEX_W - LDQ_PTR_W) {1'b0}}, ldq_used};
      wire [POS_W-1:0] read = {read_index, ldq_half};
      wire [POS_W-1:0] land = read + {{(POS_W - LAND_PTR_W) {1'b0}}, land_used};
      wire [POS_W-1:0] written = {write_index[c*INDEX_W+:INDEX_W], write_half[c]};
      wire here_alive = head_here && live_mask[arrive_count[OWED_W-1:1]];
      wire there_alive = skid_here && live_mask[skid_count[OWED_W-1:1]];
      wire [POS_W-1:0] skid_pos = land + {{(POS_W - 1) {1'b0}}, here_alive};
      reg [SEQ_N-1:0] design_window;
      wire [SEQ_N-1:0] owed_window = owed_loads[c*SEQ_N+:SEQ_N];
      reg [1:0] held;
      reg [SEQ_W-1:0] offset;
      integer seq;
      integer entry;

      assign write_pos[c*POS_W+:POS_W] = written;
      assign read_pos[c*POS_W+:POS_W] = read;
      assign land_pos[c*POS_W+:POS_W] = land;
      assign buffer_held[c*2+:2] = held;
      assign head_alive[c] = here_alive;
      assign skid_alive[c] = there_alive;
      assign land_first[c*LAND_IDX+:LAND_IDX] = u_load.land_rptr_reg[c*LAND_PTR_W+:LAND_IDX];
      assign land_count[c*LAND_PTR_W+:LAND_PTR_W] = land_used;

      // loads whose beats are owed to the stream, and those not yet past the skid stage
      always @* begin
        for (seq = 0; seq < SEQ_N; seq = seq + 1) begin
          offset = seq[SEQ_W-1:0] - arrive_count[OWED_W-1:1];
          design_window[seq] = {1'b0, offset, 1'b1} - {{(POS_W - 1) {1'b0}}, arrive_count[0]} <
              span;
        end
        held = {1'b0, u_load.inflight_valid_reg && u_load.inflight_ctx_reg == CTX};
        for (entry = 0; entry < 3; entry = entry + 1) begin
          if (u_load.out_valid_reg[entry] && u_load.out_ctx_reg[entry*CTX_W+:CTX_W] == CTX) begin
            held = held + 1'b1;
          end
        end
      end

      a_arrival :
      assert property (@(posedge clk) init_reg || arrive_beats == arrive_count +
                       {{(OWED_W - 1) {1'b0}}, head_here} + {{(OWED_W - 1) {1'b0}}, skid_here});
      a_owed :
      assert property (@(posedge clk) init_reg ||
                       (owed_beats == {note_seq[c*SEQ_W+:SEQ_W], 1'b0} - arrive_beats &&
                        owed_beats <= OWED_MAX + 2'd2));
      a_live_mask :
      assert property (@(posedge clk) init_reg || live_mask == (alive_loads & design_window));
      a_next_pos :
      assert property (@(posedge clk) init_reg || next == skid_pos +
                       {{(POS_W - 1) {1'b0}}, there_alive});
      a_beat_parity :
      assert property (@(posedge clk) init_reg || next[0] ==
                       (arrive_beats[0] && alive_loads[arrive_beats[OWED_W-1:1]]));
      // the load numbers owed to the stream: live index at the note, unflushed loads last
      wire [  SEQ_W-1:0] arrive_seq = arrive_beats[OWED_W-1:1];
      wire [  SEQ_W-1:0] last_seq = note_seq[c*SEQ_W+:SEQ_W] - 1'b1;
      wire [  SEQ_N-1:0] table_live = noted_live[c*SEQ_N+:SEQ_N];
      wire [  SEQ_N-1:0] table_fresh = fresh[c*SEQ_N+:SEQ_N];
      wire [INDEX_W-1:0] flushed = flush_index[c*INDEX_W+:INDEX_W];
      wire [INDEX_W-1:0] arrive_index = noted_index[(c*SEQ_N+arrive_seq)*INDEX_W+:INDEX_W];
      wire [INDEX_W-1:0] last_index = noted_index[(c*SEQ_N+last_seq)*INDEX_W+:INDEX_W];
      wire               owing = owed_beats != {OWED_W{1'b0}};

      a_owed_last :
      assert property (@(posedge clk) init_reg || !owing ||
                       seen == last_index + {{(INDEX_W - 1) {1'b0}}, table_live[last_seq]});
      a_owed_flushed :
      assert property (@(posedge clk) init_reg || !owing || table_fresh[arrive_seq] ||
                       next == {flushed, 1'b0});
      a_owed_none :
      assert property (@(posedge clk) init_reg || owing || next == {seen, 1'b0});
      a_owed_quiet :
      assert property (@(posedge clk) init_reg || !owing || table_fresh[last_seq] ||
                       seen == flushed);
      a_owed_ends :
      assert property (@(posedge clk) init_reg || (owed_window[arrive_seq] == owing &&
                       !owed_window[note_seq[c*SEQ_W+:SEQ_W]]));

      genvar table_seq;
      for (table_seq = 0; table_seq < SEQ_N; table_seq = table_seq + 1) begin : g_table
        localparam [SEQ_W-1:0] SEQ = table_seq;
        localparam [SEQ_W-1:0] PREV = table_seq - 1;
        wire [INDEX_W-1:0] index = noted_index[(c*SEQ_N+table_seq)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] prev_index = noted_index[(c*SEQ_N+PREV)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] behind = seen - index;
        wire [  SEQ_W-1:0] from_last = note_seq[c*SEQ_W+:SEQ_W] - SEQ;
        localparam [SEQ_W-1:0] NEXT = table_seq + 1;
        wire inner = owed_window[table_seq] && arrive_seq != SEQ;
        wire               anchor = owed_window[table_seq] && table_fresh[table_seq] &&
            (arrive_seq == SEQ || !table_fresh[PREV]);

        a_table_index :
        assert property (@(posedge clk) init_reg || !owed_window[table_seq] ||
                         (behind >= {{(INDEX_W - 1) {1'b0}}, table_live[table_seq]} &&
                          behind <= {1'b0, from_last}));
        a_table_run :
        assert property (@(posedge clk) init_reg || !owed_window[table_seq] ||
                         ((arrive_seq == SEQ || owed_window[PREV]) &&
                          (note_seq[c*SEQ_W+:SEQ_W] == NEXT || owed_window[NEXT])));
        a_table_arrive :
        assert property (@(posedge clk) init_reg || !owed_window[table_seq] ||
                         arrive_seq != SEQ || !table_fresh[table_seq] ||
                         next == {index, 1'b0} +
                         {{(POS_W - 1) {1'b0}}, table_live[table_seq] && arrive_beats[0]});
        a_table_alive :
        assert property (@(posedge clk) init_reg || !anchor ||
                         {seen, 1'b0} - next <= {1'b0, owed_beats});
        a_table_chain :
        assert property (@(posedge clk) init_reg || !inner ||
                         index == prev_index + {{(INDEX_W - 1) {1'b0}}, table_live[PREV]});
        a_table_fresh :
        assert property (@(posedge clk) init_reg || !inner || !table_fresh[PREV] ||
                         table_fresh[table_seq]);
        a_table_flushed :
        assert property (@(posedge clk) init_reg || !inner || table_fresh[PREV] ||
                         !table_fresh[table_seq] || index == flushed);
      end
      a_ldq_half :
      assert property (@(posedge clk) init_reg || !ldq_half || ldq_used != {LDQ_PTR_W{1'b0}});
      a_dispatch_span :
      assert property (@(posedge clk) init_reg || {sent, 1'b0} - read <= {seen, 1'b0} - read);
      a_buffer_span :
      assert property (@(posedge clk) init_reg || read - written == {{(POS_W - 2) {1'b0}}, held});
      a_head_label :
      assert property (@(posedge clk) init_reg || !here_alive ||
                       u_load.head_data_reg == {LABEL_N{1'b0, land[0], land[POS_W-1:1]}});
      a_skid_label :
      assert property (@(posedge clk) init_reg || !there_alive ||
                       u_load.skid_data_reg == {LABEL_N{1'b0, skid_pos[0], skid_pos[POS_W-1:1]}});

      // load-queue entries hold the dispatched loads in order
      genvar queue_slot;
      for (queue_slot = 0; queue_slot < LDQ_N; queue_slot = queue_slot + 1) begin : g_queue
        localparam [LDQ_PTR_W-2:0] SLOT = queue_slot;
        wire [LDQ_PTR_W-1:0] queue_offset = {
          1'b0, SLOT - u_load.ldq_rptr_reg[c*LDQ_PTR_W+:LDQ_PTR_W-1]
        };
        wire [INDEX_W-1:0] queue_index = read_index +
            {{(INDEX_W - LDQ_PTR_W) {1'b0}}, queue_offset};
        wire [PREG_W-1:0] queue_pd = u_load.ldq_pd_reg[(c*LDQ_N+queue_slot)*PREG_W+:PREG_W];
        wire [ROB_W-1:0] queue_rob = u_load.ldq_rob_reg[(c*LDQ_N+queue_slot)*ROB_W+:ROB_W];

        a_queue_entry :
        assert property (@(posedge clk) init_reg || queue_offset >= ldq_used ||
                         (queue_pd == {CTX, queue_index} && queue_rob == queue_index[ROB_W-1:0]));
      end
    end
  endgenerate

  // request-buffer entries and the landing read in flight, in read order per context
  reg     [3*2-1:0] buffer_before;
  reg     [    1:0] inflight_before;
  integer           older;
  integer           entry;

  always @* begin
    buffer_before   = {3 * 2{1'b0}};
    inflight_before = 2'd0;
    for (entry = 0; entry < 3; entry = entry + 1) begin
      for (older = 0; older < entry; older = older + 1) begin
        if (u_load.out_valid_reg[older] && u_load.out_ctx_reg[older*CTX_W+:CTX_W] ==
            u_load.out_ctx_reg[entry*CTX_W+:CTX_W]) begin
          buffer_before[entry*2+:2] = buffer_before[entry*2+:2] + 1'b1;
        end
      end
      if (u_load.out_valid_reg[entry] && u_load.out_ctx_reg[entry*CTX_W+:CTX_W] ==
          u_load.inflight_ctx_reg) begin
        inflight_before = inflight_before + 1'b1;
      end
    end
  end

  genvar buffer_slot;
  generate
    for (buffer_slot = 0; buffer_slot < 3; buffer_slot = buffer_slot + 1) begin : g_buffer
      wire [ CTX_W-1:0] entry_ctx = u_load.out_ctx_reg[buffer_slot*CTX_W+:CTX_W];
      wire [PREG_W-1:0] entry_pd = u_load.out_pd_reg[buffer_slot*PREG_W+:PREG_W];
      wire [ POS_W-1:0] entry_pos = {entry_pd[INDEX_W-1:0], u_load.out_half_reg[buffer_slot]};

      a_buffer_entry :
      assert property (@(posedge clk) init_reg || !u_load.out_valid_reg[buffer_slot] ||
                       (entry_pd[PREG_W-1:INDEX_W] == entry_ctx &&
                        u_load.out_rob_reg[buffer_slot*ROB_W+:ROB_W] == entry_pd[ROB_W-1:0] &&
                        entry_pos == write_pos[entry_ctx*POS_W+:POS_W] +
                        {{(POS_W - 2) {1'b0}}, buffer_before[buffer_slot*2+:2]}));
    end
  endgenerate

  wire [POS_W-1:0] inflight_pos = {u_load.inflight_pd_reg[INDEX_W-1:0], u_load.inflight_half_reg};

  a_inflight_entry :
  assert property (@(posedge clk) init_reg || !u_load.inflight_valid_reg ||
                   (u_load.inflight_pd_reg[PREG_W-1:INDEX_W] == u_load.inflight_ctx_reg &&
                    u_load.inflight_rob_reg == u_load.inflight_pd_reg[ROB_W-1:0] &&
                    inflight_pos == write_pos[u_load.inflight_ctx_reg*POS_W+:POS_W] +
                    {{(POS_W - 2) {1'b0}}, inflight_before}));
  a_skid_behind_head :
  assert property (@(posedge clk) init_reg || !u_load.skid_valid_reg || u_load.head_valid_reg);

  // the tracked load: its beats are not yet sent, in the skid stage, landed, read or written
  wire [POS_W-1:0] track_written_pos = write_pos[track_ctx*POS_W+:POS_W];
  wire [POS_W-1:0] track_read_pos = read_pos[track_ctx*POS_W+:POS_W];
  wire [POS_W-1:0] track_land_pos = land_pos[track_ctx*POS_W+:POS_W];
  wire [POS_W-1:0] track_next_pos = next_pos[track_ctx*POS_W+:POS_W];
  wire [POS_W-1:0] track_seen_pos = {live_seen[track_ctx*INDEX_W+:INDEX_W], 1'b0};
  wire [POS_W-1:0] track_first = {track_index_reg, 1'b0};
  wire [POS_W-1:0] track_second = {track_index_reg, 1'b1};
  wire [      1:0] track_held = buffer_held[track_ctx*2+:2];

  a_track_order :
  assert property (@(posedge clk) init_reg || !track_active_reg ||
                   (track_written_reg == 2'b00 &&
                    {1'b0, track_first - track_written_pos} + 8'd2 <=
                    {1'b0, track_seen_pos - track_written_pos}) ||
                   (track_written_reg == 2'b01 && track_written_pos == track_second) ||
                   (track_written_reg == 2'b11 && track_written_pos == track_second + 1'b1));

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_track
      localparam HALF = half;
      wire [POS_W-1:0] pos = {track_index_reg, HALF[0]};
      wire [LANE_N-1:0] user = track_user_reg[half*LANE_N+:LANE_N];
      wire [POS_W-1:0] land_offset = pos - track_read_pos;
      wire [LAND_IDX-1:0] land_slot = land_first[track_ctx*LAND_IDX+:LAND_IDX] +
          land_offset[LAND_IDX-1:0];
      wire [CTX_W+LAND_IDX-1:0] land_addr = {track_ctx, land_slot};
      wire pending = track_active_reg && !track_written_reg[half];
      wire in_land = {1'b0, land_offset} < {{(POS_W + 1 - LAND_PTR_W) {1'b0}},
          land_count[track_ctx*LAND_PTR_W+:LAND_PTR_W]};
      reg [LANE_W-1:0] lane;
      integer bit_index;

      always @* begin
        lane = {LANE_W{1'b0}};
        for (bit_index = LANE_N - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (user[bit_index]) lane = bit_index[LANE_W-1:0];
        end
      end

      a_track_sent :
      assert property (@(posedge clk) init_reg || !pending || track_arrived_reg[half] ==
                       (pos - track_written_pos < track_next_pos - track_written_pos));
      a_track_head :
      assert property (@(posedge clk) init_reg || !pending || !head_alive[track_ctx] ||
                       track_land_pos != pos || u_load.head_user_reg == user);
      a_track_skid :
      assert property (@(posedge clk) init_reg || !pending || !skid_alive[track_ctx] ||
                       track_land_pos + {{(POS_W - 1) {1'b0}}, head_alive[track_ctx]} != pos ||
                       u_load.skid_user_reg == user);
      a_track_land :
      assert property (@(posedge clk) init_reg || !pending || !in_land ||
                       (u_load.land_fault_reg[land_addr] == (user != {LANE_N{1'b0}}) &&
                        u_load.land_lane_reg[land_addr*LANE_W+:LANE_W] == lane));
      a_track_inflight :
      assert property (@(posedge clk) init_reg || !pending || !u_load.inflight_valid_reg ||
                       u_load.inflight_ctx_reg != track_ctx || inflight_pos != pos ||
                       (u_load.inflight_fault_reg == (user != {LANE_N{1'b0}}) &&
                        u_load.inflight_lane_reg == lane &&
                        u_load.land_rd_data == {LABEL_N{1'b0, pos[0], pos[POS_W-1:1]}}));

      genvar column;
      for (column = 0; column < HALF_W / 64; column = column + 1) begin : g_column
        a_track_row :
        assert property (@(posedge clk) init_reg || !pending || !in_land ||
                         u_load.u_land.g_column[column].u_macro.u_rows.rows[land_addr] ==
                         {(64 / LABEL_W) {1'b0, pos[0], pos[POS_W-1:1]}});
      end

      genvar buffer_slot;
      for (buffer_slot = 0; buffer_slot < 3; buffer_slot = buffer_slot + 1) begin : g_buffer
        wire [POS_W-1:0] entry_pos = {
          u_load.out_pd_reg[buffer_slot*PREG_W+:INDEX_W], u_load.out_half_reg[buffer_slot]
        };

        a_track_buffer :
        assert property (@(posedge clk) init_reg || !pending ||
                         !u_load.out_valid_reg[buffer_slot] ||
                         u_load.out_ctx_reg[buffer_slot*CTX_W+:CTX_W] != track_ctx ||
                         entry_pos != pos ||
                         (u_load.out_fault_reg[buffer_slot] == (user != {LANE_N{1'b0}}) &&
                          u_load.out_lane_reg[buffer_slot*LANE_W+:LANE_W] == lane &&
                          u_load.out_data_reg[buffer_slot*HALF_W+:HALF_W] ==
                          {LABEL_N{1'b0, pos[0], pos[POS_W-1:1]}}));
      end
    end
  endgenerate
`endif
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
