`include "jv_defs.vh"

module jv_vmem_chk (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           s_axis_load_tvalid,
    input wire                           s_axis_load_tready,
    input wire [         `JV_HALF_W-1:0] s_axis_load_tdata,
    input wire [          `JV_CTX_W-1:0] s_axis_load_tid,
    input wire                           s_axis_load_tlast,
    input wire [         `JV_LANE_N-1:0] s_axis_load_tuser,
    input wire                           m_axis_store_tvalid,
    input wire                           m_axis_store_tready,
    input wire [         `JV_HALF_W-1:0] m_axis_store_tdata,
    input wire [          `JV_CTX_W-1:0] m_axis_store_tid,
    input wire                           m_axis_store_tlast,
    input wire                           disp_valid,
    // only the fields checked below are read from the bundles
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [          `JV_CTX_N-1:0] ld_room,
    input wire [          `JV_CTX_N-1:0] st_room,
    input wire [          `JV_CTX_N-1:0] flush,
    input wire [`JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [          `JV_CTX_N-1:0] rob_head_valid,
    input wire                           st_issue,
    input wire [          `JV_CTX_W-1:0] st_issue_ctx,
    input wire [          `JV_ROB_W-1:0] st_issue_rob,
    input wire                           ld_wr_req,
    input wire [         `JV_PREG_W-1:0] ld_wr_pd,
    input wire                           ld_wr_half,
    input wire [         `JV_HALF_W-1:0] ld_wr_data,
    input wire                           ld_wr_aged,
    input wire                           ld_wr_gnt,
    input wire [          `JV_CTX_W-1:0] ld_wr_ctx,
    input wire                           st_rd_req,
    input wire [         `JV_PREG_W-1:0] st_rd_pd,
    input wire                           st_rd_half,
    input wire                           st_rd_aged,
    input wire                           st_rd_gnt,
    input wire [          `JV_CTX_W-1:0] st_rd_ctx,
    input wire                           st_rd_index,
    input wire                           st_rd_skip,
    input wire                           ld_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `JV_DONE_W-1:0] ld_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                           st_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `JV_DONE_W-1:0] st_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                           land_wr_en,
    input wire [          `JV_CTX_W-1:0] land_wr_ctx,
    input wire [          `JV_CTX_N-1:0] land_full,
    input wire [          `JV_CTX_N-1:0] land_empty,
    input wire [          `JV_CTX_N-1:0] ldq_empty,
    input wire                           land_rd_en,
    input wire [          `JV_CTX_W-1:0] land_rd_ctx,
    input wire                           ld_buf_push,
    input wire                           ld_buf_placed,
    input wire [                    2:0] ld_buf_valid,
    input wire [        3*`JV_CTX_W-1:0] ld_buf_ctx,
    input wire                           ld_inflight_valid,
    input wire [          `JV_CTX_W-1:0] ld_inflight_ctx,
    input wire                           st_buf_push,
    input wire                           st_buf_placed,
    input wire [                    3:0] st_buf_valid,
    input wire [                    2:0] st_buf_resv
);

  localparam CTX_N = `JV_CTX_N;
  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam AGE_LIMIT = 8;

  wire [`JV_CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire store_fire = m_axis_store_tvalid & m_axis_store_tready;

  // store packet position
  reg store_beat_reg;
  reg [`JV_CTX_W-1:0] store_tid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_beat_reg <= 1'b0;
    end else if (store_fire) begin
      store_beat_reg <= ~store_beat_reg;
      store_tid_reg  <= m_axis_store_tid;
    end
  end

  // stream reset
  a_load_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_load_tready);
  a_store_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_store_tvalid);

  // load stream handshake
  a_load_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_load_tvalid && !s_axis_load_tready |=> s_axis_load_tvalid);
  a_load_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_load_tvalid && !s_axis_load_tready |=>
      $stable(
      s_axis_load_tdata
  ) && $stable(
      s_axis_load_tid
  ) && $stable(
      s_axis_load_tlast
  ) && $stable(
      s_axis_load_tuser
  ));

  // store stream handshake
  a_store_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_store_tvalid && !m_axis_store_tready |=> m_axis_store_tvalid);
  a_store_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_store_tvalid && !m_axis_store_tready |=>
      $stable(
      m_axis_store_tdata
  ) && $stable(
      m_axis_store_tid
  ) && $stable(
      m_axis_store_tlast
  ));
  a_store_last_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_fire |-> m_axis_store_tlast == store_beat_reg);
  a_store_packet_tid :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_fire && store_beat_reg |-> m_axis_store_tid == store_tid_reg);

  // dispatch only into a queue with room
  a_disp_ld_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && disp_opc == `JV_UOPC_LD |-> ld_room[disp_ctx]);
  a_disp_st_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid && disp_opc == `JV_UOPC_ST |-> st_room[disp_ctx]);

  // register write request
  a_ldwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_wr_req && !ld_wr_gnt |=> flush[ld_wr_ctx] ||
      (ld_wr_req && $stable(
      ld_wr_pd
  ) && $stable(
      ld_wr_half
  ) && $stable(
      ld_wr_data
  )));
  a_ldwr_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush[ld_wr_ctx] |-> !ld_wr_req);
  a_ldwr_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ld_wr_req && !ld_wr_gnt) [* AGE_LIMIT] |=> ld_wr_aged || !ld_wr_req);
  a_ldwr_aged_req :
  assert property (@(posedge clk) disable iff (!rst_n) ld_wr_aged |-> ld_wr_req);
  a_lddone_write :
  assert property (@(posedge clk) disable iff (!rst_n) ld_done_valid == (ld_wr_req && ld_wr_gnt));
  a_lddone_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_done_valid |-> ld_done[`JV_DONE_CTX] == ld_wr_ctx && ld_done[`JV_DONE_GRP] == ld_wr_half &&
      ld_done[`JV_DONE_FLAGS] == '0 && !flush[ld_done[`JV_DONE_CTX]]);

  // store read request
  // an index read of a flushed context is withdrawn
  a_strd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_rd_req && !st_rd_gnt |=>
      (st_rd_index && !st_rd_req && st_rd_skip) || st_rd_req && $stable(
      st_rd_pd
  ) && $stable(
      st_rd_half
  ) && $stable(
      st_rd_ctx
  ));
  a_strd_flush :
  assert property (@(posedge clk) disable iff (!rst_n) st_rd_req |-> !flush[st_rd_ctx]);
  a_strd_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_rd_req && st_rd_gnt && !st_rd_half && !st_rd_index |=> st_rd_req && st_rd_half && $stable(
      st_rd_pd
  ));
  a_strd_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_rd_req && !st_rd_gnt) [* AGE_LIMIT] |=> st_rd_aged);
  a_strd_aged_req :
  assert property (@(posedge clk) disable iff (!rst_n) st_rd_aged |-> st_rd_req);
  a_stdone_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_done_valid && !st_done[`JV_DONE_EXC]) == $past(
      rst_n && st_rd_req && st_rd_gnt && st_rd_half && !st_rd_index
  ));
  a_stdone_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_done_valid && !st_done[`JV_DONE_EXC] |-> st_done[`JV_DONE_CTX] == $past(
      st_rd_ctx
  ) && st_done[`JV_DONE_GRP] && st_done[`JV_DONE_FLAGS] == '0 && !st_done[`JV_DONE_EXC]);

  // issued stores that have not committed, one bit per reorder index
  reg  [CTX_N*ROB_N-1:0] st_open_reg;
  reg  [CTX_N*ROB_N-1:0] st_open;
  reg  [CTX_N*ROB_W-1:0] head_prev_reg;
  reg  [      CTX_N-1:0] head_prev_valid_reg;
  reg  [      CTX_N-1:0] head_moved;
  wire [      ROB_W-1:0] st_issue_prev = st_issue_rob - 1'b1;
  wire [      ROB_W-1:0] st_issue_head = rob_head[st_issue_ctx*ROB_W+:ROB_W];

  // an entry has committed once the head leaves it
  always @* begin : b_st_open
    integer ctx;

    st_open = st_open_reg;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      head_moved[ctx] = head_prev_valid_reg[ctx] && !(rob_head_valid[ctx] &&
          rob_head[ctx*ROB_W+:ROB_W] == head_prev_reg[ctx*ROB_W+:ROB_W]);
      if (head_moved[ctx]) st_open[ctx*ROB_N+32'(head_prev_reg[ctx*ROB_W+:ROB_W])] = 1'b0;
    end
  end

  always @(posedge clk) begin : b_st_open_reg
    integer ctx;

    if (!rst_n) begin
      st_open_reg <= '0;
      head_prev_valid_reg <= '0;
    end else begin
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        if (flush[ctx]) begin
          st_open_reg[ctx*ROB_N+:ROB_N] <= '0;
        end else begin
          st_open_reg[ctx*ROB_N+:ROB_N] <= st_open[ctx*ROB_N+:ROB_N] |
              ((st_issue && st_issue_ctx == ctx[`JV_CTX_W-1:0]) ? (ROB_N'(1) << st_issue_rob) : '0);
        end
      end
      head_prev_valid_reg <= rob_head_valid;
    end
    head_prev_reg <= rob_head;
  end

  a_st_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_issue |-> (rob_head_valid[st_issue_ctx] && st_issue_head == st_issue_rob) ||
      st_open[st_issue_ctx*ROB_N+st_issue_prev]);
  a_st_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_issue |-> !st_open[st_issue_ctx*ROB_N+st_issue_rob]);

  // landing fifos
  a_land_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) land_wr_en |-> !land_full[land_wr_ctx]);
  a_land_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_rd_en |-> !land_empty[land_rd_ctx] && !ldq_empty[land_rd_ctx]);

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      a_land_flush_empty :
      assert property (@(posedge clk) disable iff (!rst_n) flush[ctx] |=> land_empty[ctx]);
      a_ldq_flush_empty :
      assert property (@(posedge clk) disable iff (!rst_n) flush[ctx] |=> ldq_empty[ctx]);
      a_st_open_flush :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush[ctx] |-> st_open_reg[ctx*ROB_N+:ROB_N] == '0);
      a_land_flush_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush[ctx] |-> !(land_wr_en && land_wr_ctx == ctx));

      // no load write of a context is left in the request buffer or in flight after its flush
      wire ld_buf_held = (ld_buf_valid[0] && ld_buf_ctx[0+:`JV_CTX_W] == ctx) ||
          (ld_buf_valid[1] && ld_buf_ctx[`JV_CTX_W+:`JV_CTX_W] == ctx) ||
          (ld_buf_valid[2] && ld_buf_ctx[2*`JV_CTX_W+:`JV_CTX_W] == ctx) ||
          (ld_inflight_valid && ld_inflight_ctx == ctx);

      a_ld_buf_flush :
      assert property (@(posedge clk) disable iff (!rst_n) flush[ctx] |=> !ld_buf_held);
    end
  endgenerate

  // request and output buffers
  a_ld_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ld_buf_push |-> ld_buf_placed);
  a_ld_buf_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ld_buf_valid & (ld_buf_valid + 3'd1)) == 3'd0);
  a_st_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) st_buf_push |-> st_buf_placed);
  a_st_buf_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_buf_valid & (st_buf_valid + 4'd1)) == 4'd0);
  a_st_buf_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_buf_resv <= 3'd4 && st_buf_resv >= 3'($countones(
      st_buf_valid
  )));

endmodule

bind jv_vmem jv_vmem_chk u_vmem_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_load_tvalid (s_axis_load_tvalid),
    .s_axis_load_tready (s_axis_load_tready),
    .s_axis_load_tdata  (s_axis_load_tdata),
    .s_axis_load_tid    (s_axis_load_tid),
    .s_axis_load_tlast  (s_axis_load_tlast),
    .s_axis_load_tuser  (s_axis_load_tuser),
    .m_axis_store_tvalid(m_axis_store_tvalid),
    .m_axis_store_tready(m_axis_store_tready),
    .m_axis_store_tdata (m_axis_store_tdata),
    .m_axis_store_tid   (m_axis_store_tid),
    .m_axis_store_tlast (m_axis_store_tlast),
    .disp_valid         (disp_valid),
    .disp_bus           (disp_bus),
    .ld_room            (ld_room),
    .st_room            (st_room),
    .flush              (flush),
    .rob_head           (rob_head),
    .rob_head_valid     (rob_head_valid),
    .st_issue           (u_store.issue_fire),
    .st_issue_ctx       (u_store.issue_ctx),
    .st_issue_rob       (u_store.issue_rob),
    .ld_wr_req          (ld_wr_req),
    .ld_wr_pd           (ld_wr_pd),
    .ld_wr_half         (ld_wr_half),
    .ld_wr_data         (ld_wr_data),
    .ld_wr_aged         (ld_wr_aged),
    .ld_wr_gnt          (ld_wr_gnt),
    .ld_wr_ctx          (u_load.out_ctx_reg[`JV_CTX_W-1:0]),
    .st_rd_req          (st_rd_req),
    .st_rd_pd           (st_rd_pd),
    .st_rd_half         (st_rd_half),
    .st_rd_aged         (st_rd_aged),
    .st_rd_gnt          (st_rd_gnt),
    .st_rd_ctx          (u_store.req_ctx_reg),
    .st_rd_index        (u_store.req_index_reg),
    .st_rd_skip         (u_store.req_skip),
    .ld_done_valid      (ld_done_valid),
    .ld_done            (ld_done),
    .st_done_valid      (st_done_valid),
    .st_done            (st_done),
    .land_wr_en         (u_load.land_wr_en),
    .land_wr_ctx        (u_load.head_ctx_reg),
    .land_full          (u_load.land_full),
    .land_empty         (u_load.land_empty),
    .ldq_empty          (u_load.ldq_empty),
    .land_rd_en         (u_load.read_fire),
    .land_rd_ctx        (u_load.read_ctx),
    .ld_buf_push        (u_load.out_push),
    .ld_buf_placed      (u_load.out_placed),
    .ld_buf_valid       (u_load.out_valid_reg),
    .ld_buf_ctx         (u_load.out_ctx_reg),
    .ld_inflight_valid  (u_load.inflight_valid_reg),
    .ld_inflight_ctx    (u_load.inflight_ctx_reg),
    .st_buf_push        (u_store.out_push),
    .st_buf_placed      (u_store.out_placed),
    .st_buf_valid       (u_store.out_valid_reg),
    .st_buf_resv        (u_store.resv_reg)
);
