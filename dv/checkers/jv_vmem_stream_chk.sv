`include "jv_defs.vh"

module jv_vmem_stream_chk (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           m_axis_store_tvalid,
    input wire                           m_axis_store_tready,
    input wire [          `JV_CTX_W-1:0] m_axis_store_tid,
    input wire                           m_axis_store_tlast,
    input wire                           m_axis_index_tvalid,
    input wire                           m_axis_index_tready,
    input wire [         `JV_HALF_W-1:0] m_axis_index_tdata,
    input wire [          `JV_CTX_W-1:0] m_axis_index_tid,
    input wire                           m_axis_index_tlast,
    input wire                           m_axis_index_tuser,
    input wire [          `JV_CTX_N-1:0] index_credit,
    input wire                           s_axis_check_tvalid,
    input wire                           s_axis_check_tready,
    input wire [        `JV_CHECK_W-1:0] s_axis_check_tdata,
    input wire [          `JV_CTX_W-1:0] s_axis_check_tid,
    input wire [          `JV_CTX_N-1:0] st_note_valid,
    input wire [          `JV_CTX_N-1:0] st_note_live,
    input wire [          `JV_CTX_N-1:0] flush,
    input wire                           st_issue,
    input wire [          `JV_CTX_W-1:0] st_issue_ctx,
    input wire [          `JV_CTX_N-1:0] chk_valid,
    input wire [          `JV_CTX_N-1:0] chk_fault,
    input wire [          `JV_CTX_N-1:0] chk_pop,
    input wire                           chk_push,
    input wire                           chk_push_full,
    input wire [`JV_CTX_N*`JV_INDEX_CREDIT_W-1:0] ix_credit,
    input wire                           ix_busy,
    input wire                           ix_start,
    input wire                           ix_start_void
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam CREDIT_W = `JV_INDEX_CREDIT_W;
  localparam SEQ_W = `JV_LDSEQ_W;
  localparam SEQ_N = 1 << SEQ_W;
  localparam COUNT_W = 16;
  localparam PACKET_BOUND = 64;

  default clocking cb @(posedge clk);
  endclocking

  wire store_beat = m_axis_store_tvalid && m_axis_store_tready;
  wire index_beat = m_axis_index_tvalid && m_axis_index_tready;
  wire check_beat = s_axis_check_tvalid && s_axis_check_tready;

  // checks are always taken, and a held check never meets a full queue
  a_check_ready :
  assert property (disable iff (!rst_n) s_axis_check_tready);
  a_check_held :
  assert property (disable iff (!rst_n) chk_push |-> !chk_push_full);

  // a store reads its register only with its own clean check at the head, and it takes that check
  a_store_clean :
  assert property (disable iff (!rst_n) st_issue |->
      chk_valid[st_issue_ctx] && !chk_fault[st_issue_ctx] && chk_pop[st_issue_ctx]);

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      // store order and liveness from the notes, as the checks are owed
      reg  [  SEQ_W-1:0] written_reg;
      reg  [  SEQ_W-1:0] arrived_reg;
      reg  [  SEQ_N-1:0] live_reg;
      reg  [COUNT_W-1:0] clean_reg;
      reg  [COUNT_W-1:0] packets_reg;
      reg  [        2:0] credit_reg;
      reg  [        2:0] packet_beats_reg;
      reg  [        2:0] packet_credit_reg;
      reg                open_reg;
      reg                open_void_reg;
      integer            open_age;
      wire               check_here = check_beat && s_axis_check_tid == c[CTX_W-1:0];
      wire               index_here = index_beat && m_axis_index_tid == c[CTX_W-1:0];
      wire               store_last = store_beat && m_axis_store_tid == c[CTX_W-1:0] &&
          m_axis_store_tlast;
      wire               check_live = live_reg[arrived_reg] && !flush[c];
      wire [        2:0] packet_beats = packet_beats_reg + 3'd1;

      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg <= '0;
          arrived_reg <= '0;
          live_reg    <= '0;
          clean_reg   <= '0;
          packets_reg <= '0;
        end else begin
          if (st_note_valid[c]) begin
            written_reg <= written_reg + 1'b1;
          end
          if (check_here && arrived_reg != written_reg) begin
            arrived_reg <= arrived_reg + 1'b1;
          end
          if (flush[c]) begin
            live_reg <= '0;
          end else begin
            if (st_note_valid[c]) live_reg[written_reg] <= st_note_live[c];
            if (check_here && arrived_reg != written_reg) live_reg[arrived_reg] <= 1'b0;
          end
          if (check_here && arrived_reg != written_reg && check_live && s_axis_check_tdata == '0) begin
            clean_reg <= clean_reg + 1'b1;
          end
          if (store_last) begin
            packets_reg <= packets_reg + 1'b1;
          end
        end
      end

      // every store packet of the context has a clean check of its own live store
      a_store_after_clean :
      assert property (disable iff (!rst_n) packets_reg <= clean_reg);

      // index credit mirrored from the ports: four after reset, one per beat, one per pulse
      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg        <= 3'(`JV_INDEX_ROWS);
          open_reg          <= 1'b0;
          open_void_reg     <= 1'b0;
          packet_beats_reg  <= '0;
          packet_credit_reg <= '0;
          open_age          <= 0;
        end else begin
          credit_reg <= credit_reg - 3'(index_here) + 3'(index_credit[c]);
          if (index_here) begin
            if (!open_reg) begin
              packet_credit_reg <= credit_reg;
              open_void_reg     <= m_axis_index_tuser;
            end
            open_reg         <= !m_axis_index_tlast;
            packet_beats_reg <= m_axis_index_tlast ? 3'd0 : packet_beats;
          end
          open_age <= (open_reg && !index_here) ? open_age + 1 : 0;
        end
      end

      a_credit_held :
      assert property (disable iff (!rst_n) index_here |-> credit_reg != 3'd0);
      a_credit_bound :
      assert property (disable iff (!rst_n) credit_reg <= 3'(`JV_INDEX_ROWS) &&
          ix_credit[c*CREDIT_W+:CREDIT_W] <= CREDIT_W'(`JV_INDEX_ROWS));

      // a void packet is one zero beat with TLAST; any other is two or four beats without TUSER
      a_void_packet :
      assert property (disable iff (!rst_n) index_here && m_axis_index_tuser |->
          !open_reg && m_axis_index_tlast && m_axis_index_tdata == '0);
      a_packet_length :
      assert property (disable iff (!rst_n) index_here && !m_axis_index_tuser && m_axis_index_tlast |->
          packet_beats == 3'd2 || packet_beats == 3'd4);
      a_packet_short :
      assert property (disable iff (!rst_n) index_here && !m_axis_index_tuser && !m_axis_index_tlast |->
          packet_beats < 3'd4);
      // the credit at the first beat covered the whole packet
      a_packet_credit :
      assert property (disable iff (!rst_n) index_here && m_axis_index_tlast && open_reg |->
          packet_credit_reg >= packet_beats);
      // a packet once started is completed, through a flush too
      a_packet_completes :
      assert property (disable iff (!rst_n) open_age < PACKET_BOUND);
    end
  endgenerate

  // one packet in the read engine at a time
  a_engine_start :
  assert property (disable iff (!rst_n) ix_start && !ix_start_void |-> !ix_busy);

endmodule

bind jv_vmem jv_vmem_stream_chk u_vmem_stream_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_store_tlast (m_axis_store_tlast),
    .m_axis_index_tvalid(m_axis_index_tvalid),
    .m_axis_index_tready(m_axis_index_tready),
    .m_axis_index_tdata (m_axis_index_tdata),
    .m_axis_index_tid   (m_axis_index_tid),
    .m_axis_index_tlast (m_axis_index_tlast),
    .m_axis_index_tuser (m_axis_index_tuser),
    .index_credit       (index_credit),
    .s_axis_check_tvalid(s_axis_check_tvalid),
    .s_axis_check_tready(s_axis_check_tready),
    .s_axis_check_tdata (s_axis_check_tdata),
    .s_axis_check_tid   (s_axis_check_tid),
    .st_note_valid      (st_note_valid),
    .st_note_live       (st_note_live),
    .flush              (flush),
    .st_issue           (u_store.issue_fire),
    .st_issue_ctx       (u_store.issue_ctx),
    .chk_valid          (chk_valid),
    .chk_fault          (chk_fault),
    .chk_pop            (chk_pop),
    .chk_push           (u_check.in_take && u_check.in_live),
    .chk_push_full      (u_check.hold_full[u_check.in_ctx]),
    .ix_credit          (u_index.credit_reg),
    .ix_busy            (u_index.busy_reg),
    .ix_start           (u_index.start_fire),
    .ix_start_void      (u_index.start_is_void)
);
