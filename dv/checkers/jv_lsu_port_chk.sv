`include "jv_defs.vh"

module jv_lsu_port_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] req_wr_en,
    input wire [             `JV_CTX_N-1:0] req_afull,
    input wire [             `JV_CTX_N-1:0] req_full,
    input wire [             `JV_CTX_N-1:0] retire_valid,
    input wire [             `JV_CTX_N-1:0] retire_store,
    input wire [             `JV_CTX_N-1:0] trap_valid,
    input wire                              s_axis_index_tvalid,
    input wire                              s_axis_index_tready,
    input wire [            `JV_HALF_W-1:0] s_axis_index_tdata,
    input wire [             `JV_CTX_W-1:0] s_axis_index_tid,
    input wire                              s_axis_index_tlast,
    input wire                              s_axis_index_tuser,
    input wire [             `JV_CTX_N-1:0] index_credit,
    input wire                              m_axis_check_tvalid,
    input wire                              m_axis_check_tready,
    input wire [           `JV_CHECK_W-1:0] m_axis_check_tdata,
    input wire [             `JV_CTX_W-1:0] m_axis_check_tid,
    input wire                              m_axis_load_tvalid,
    input wire                              m_axis_load_tready,
    input wire [            `JV_HALF_W-1:0] m_axis_load_tdata,
    input wire [             `JV_CTX_W-1:0] m_axis_load_tid,
    input wire                              m_axis_load_tlast,
    input wire [            `JV_LANE_N-1:0] m_axis_load_tuser,
    input wire                              s_axis_store_tvalid,
    input wire                              s_axis_store_tready,
    input wire [            `JV_HALF_W-1:0] s_axis_store_tdata,
    input wire [             `JV_CTX_W-1:0] s_axis_store_tid,
    input wire                              s_axis_store_tlast,
    input wire                              m_axi_awvalid,
    input wire                              m_axi_awready,
    input wire [        `JV_AXI_ID_W-1:0]   m_axi_awid,
    input wire [      `JV_AXI_ADDR_W-1:0]   m_axi_awaddr,
    input wire [       `JV_AXI_LEN_W-1:0]   m_axi_awlen,
    input wire [                    2:0]    m_axi_awsize,
    input wire [                    1:0]    m_axi_awburst,
    input wire                              m_axi_awlock,
    input wire [                    3:0]    m_axi_awcache,
    input wire [                    2:0]    m_axi_awprot,
    input wire                              m_axi_wvalid,
    input wire                              m_axi_wready,
    input wire [      `JV_AXI_DATA_W-1:0]   m_axi_wdata,
    input wire [      `JV_AXI_STRB_W-1:0]   m_axi_wstrb,
    input wire                              m_axi_wlast,
    input wire                              m_axi_bvalid,
    input wire                              m_axi_bready,
    input wire [        `JV_AXI_ID_W-1:0]   m_axi_bid,
    input wire                              m_axi_arvalid,
    input wire                              m_axi_arready,
    input wire [        `JV_AXI_ID_W-1:0]   m_axi_arid,
    input wire [      `JV_AXI_ADDR_W-1:0]   m_axi_araddr,
    input wire [       `JV_AXI_LEN_W-1:0]   m_axi_arlen,
    input wire [                    2:0]    m_axi_arsize,
    input wire [                    1:0]    m_axi_arburst,
    input wire                              m_axi_arlock,
    input wire [                    3:0]    m_axi_arcache,
    input wire [                    2:0]    m_axi_arprot,
    input wire                              m_axi_rvalid,
    input wire                              m_axi_rready,
    input wire [        `JV_AXI_ID_W-1:0]   m_axi_rid,
    input wire                              m_axi_rlast,
    input wire                              walk_req_valid,
    input wire                              walk_req_ready,
    input wire [      `JV_WALK_TAG_W-1:0]   walk_req_tag,
    input wire [           `JV_VPN_W-1:0]   walk_req_vpn,
    input wire                              walk_rsp_valid,
    input wire [      `JV_WALK_TAG_W-1:0]   walk_rsp_tag
);

  localparam CTX_N = `JV_CTX_N;
  localparam TAG_N = 1 << `JV_WALK_TAG_W;
  localparam ROWS = `JV_INDEX_ROWS;
  localparam CREDIT_W = `JV_INDEX_CREDIT_W;
  localparam AW_FIFO_W = 5;
  localparam AW_FIFO_N = 1 << AW_FIFO_W;
  localparam OWED_W = 16;

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire b_fire = m_axi_bvalid & m_axi_bready;
  wire index_fire = s_axis_index_tvalid & s_axis_index_tready;
  wire load_fire = m_axis_load_tvalid & m_axis_load_tready;
  wire walk_fire = walk_req_valid & walk_req_ready;

  // index credit per context, as the vector unit counts it
  reg [CREDIT_W-1:0] credit_reg[CTX_N];
  reg [CREDIT_W:0] credit_next[CTX_N];
  always @(*) begin
    for (int c = 0; c < CTX_N; c++) begin
      credit_next[c] = {1'b0, credit_reg[c]} + {{CREDIT_W{1'b0}}, index_credit[c]} -
          {{CREDIT_W{1'b0}}, index_fire && s_axis_index_tid == c};
    end
  end
  always @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!rst_n) credit_reg[c] <= CREDIT_W'(ROWS);
      else credit_reg[c] <= credit_next[c][CREDIT_W-1:0];
    end
  end

  // walks in flight per tag
  reg [TAG_N-1:0] walk_owed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_owed_reg <= '0;
    end else begin
      for (int t = 0; t < TAG_N; t++) begin
        if (walk_fire && walk_req_tag == t) walk_owed_reg[t] <= 1'b1;
        else if (walk_rsp_valid && walk_rsp_tag == t) walk_owed_reg[t] <= 1'b0;
      end
    end
  end

  // write bursts in AW order, for WLAST and W ahead of AW; the W beats of a burst may complete
  // while its address still waits for AWREADY
  reg [1:0] aw_len_reg[AW_FIFO_N];
  reg [7:0] aw_total_reg;
  reg [7:0] w_total_reg;
  reg [1:0] w_beat_reg;
  wire [7:0] aw_ahead = aw_total_reg - w_total_reg;
  wire aw_accepted = aw_ahead != 8'd0 && !aw_ahead[7];
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_total_reg <= '0;
      w_total_reg <= '0;
      w_beat_reg <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_reg[aw_total_reg[AW_FIFO_W-1:0]] <= m_axi_awlen[1:0];
        aw_total_reg <= aw_total_reg + 1'b1;
      end
      if (w_fire && m_axi_wlast) w_total_reg <= w_total_reg + 1'b1;
      if (w_fire) w_beat_reg <= m_axi_wlast ? 2'd0 : w_beat_reg + 1'b1;
    end
  end
  wire [1:0] w_len = aw_accepted ? aw_len_reg[w_total_reg[AW_FIFO_W-1:0]] : m_axi_awlen[1:0];

  // reads and writes owed per ID, and stores retired per context
  reg [OWED_W-1:0] reads_owed_reg[CTX_N];
  reg [OWED_W-1:0] writes_owed_reg[CTX_N];
  reg [CTX_N-1:0] store_retired_reg;
  reg [CTX_N-1:0] load_beat_reg;
  always @(posedge clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!rst_n) begin
        reads_owed_reg[c] <= '0;
        writes_owed_reg[c] <= '0;
        store_retired_reg[c] <= 1'b0;
        load_beat_reg[c] <= 1'b0;
      end else begin
        reads_owed_reg[c] <= reads_owed_reg[c] + OWED_W'(ar_fire && m_axi_arid == c) -
            OWED_W'(r_fire && m_axi_rlast && m_axi_rid == c);
        writes_owed_reg[c] <= writes_owed_reg[c] + OWED_W'(aw_fire && m_axi_awid == c) -
            OWED_W'(b_fire && m_axi_bid == c);
        if (retire_valid[c] && retire_store[c]) store_retired_reg[c] <= 1'b1;
        if (load_fire && m_axis_load_tid == c) load_beat_reg[c] <= ~load_beat_reg[c];
      end
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axis_check_tvalid && !m_axis_load_tvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_arvalid && !walk_req_valid && !s_axis_index_tready && !s_axis_store_tready &&
      !m_axi_rready && !m_axi_bready);
  a_reset_afull :
  assert property (@(posedge clk) !rst_n |-> &req_afull && &req_full);

  // always-ready inputs
  a_rready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_rready);
  a_bready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_bready);
  a_index_ready_high :
  assert property (@(posedge clk) rst_n |-> s_axis_index_tready);
  a_full_implies_afull :
  assert property (@(posedge clk) disable iff (!rst_n) (req_full & ~req_afull) == '0);

  // AXI4 handshakes
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr) &&
      $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) &&
      $stable(m_axi_wlast));

  // AXI4 attributes and bursts
  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == `JV_AXI_SIZE && m_axi_arburst == `JV_AXI_BURST_INCR && !m_axi_arlock &&
      m_axi_arcache == `JV_AXI_CACHE && m_axi_arprot == `JV_AXI_PROT && m_axi_araddr[4:0] == 5'd0 &&
      m_axi_arlen < `JV_AXI_MAX_BEATS && m_axi_arid < CTX_N);
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == `JV_AXI_SIZE && m_axi_awburst == `JV_AXI_BURST_INCR && !m_axi_awlock &&
      m_axi_awcache == `JV_AXI_CACHE && m_axi_awprot == `JV_AXI_PROT && m_axi_awaddr[4:0] == 5'd0 &&
      m_axi_awlen < `JV_AXI_MAX_BEATS && m_axi_awid < CTX_N);
  a_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      {1'b0, m_axi_araddr[11:5]} + {6'd0, m_axi_arlen[1:0]} < 9'd128);
  a_aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      {1'b0, m_axi_awaddr[11:5]} + {6'd0, m_axi_awlen[1:0]} < 9'd128);
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_accepted || (aw_ahead == 8'd0 && m_axi_awvalid));
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == (w_beat_reg == w_len));

  // writes only of contexts that have retired a store since reset
  a_write_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> store_retired_reg[m_axi_awid]);

  // streams
  a_check_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_check_tvalid && !m_axis_check_tready |=> m_axis_check_tvalid && $stable(m_axis_check_tdata) &&
      $stable(m_axis_check_tid));
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_load_tvalid && !m_axis_load_tready |=> m_axis_load_tvalid && $stable(m_axis_load_tdata) &&
      $stable(m_axis_load_tid) && $stable(m_axis_load_tlast) && $stable(m_axis_load_tuser));
  a_load_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_load_tvalid |-> m_axis_load_tlast == load_beat_reg[m_axis_load_tid]);

  // index credit never exceeds the rows
  for (genvar c = 0; c < CTX_N; c++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credit_next[c] <= (CREDIT_W + 1)'(ROWS));
    a_env_credit_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        index_fire && s_axis_index_tid == c |-> credit_reg[c] != '0);
  end

  // one walk per context and lookup port
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !walk_req_ready |=> walk_req_valid && $stable(walk_req_tag) && $stable(walk_req_vpn));
  a_walk_one_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fire |-> !walk_owed_reg[walk_req_tag] || (walk_rsp_valid && walk_rsp_tag == walk_req_tag));

  // the environment's side of the same handshakes
  a_env_index_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_index_tvalid && !s_axis_index_tready |=> s_axis_index_tvalid && $stable(s_axis_index_tdata) &&
      $stable(s_axis_index_tid) && $stable(s_axis_index_tlast) && $stable(s_axis_index_tuser));
  a_env_store_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_store_tvalid && !s_axis_store_tready |=> s_axis_store_tvalid && $stable(s_axis_store_tdata) &&
      $stable(s_axis_store_tid) && $stable(s_axis_store_tlast));
  a_env_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> reads_owed_reg[m_axi_rid] != '0);
  a_env_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> writes_owed_reg[m_axi_bid] != '0);
  a_env_walk_owed :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |-> walk_owed_reg[walk_rsp_tag]);

endmodule

bind jv_lsu jv_lsu_port_chk u_lsu_port_chk (.*);
