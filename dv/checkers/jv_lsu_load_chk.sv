`include "jv_defs.vh"

module jv_lsu_load_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [     `JV_CTX_N-1:0] ld_room,
    input wire                      ld_open_valid,
    input wire [     `JV_CTX_W-1:0] ld_open_ctx,
    input wire [     `JV_CTX_N-1:0] rd_room,
    input wire                      rd_valid,
    input wire [     `JV_CTX_W-1:0] rd_ctx,
    input wire [      `JV_PA_W-1:0] rd_addr,
    input wire [               1:0] rd_len,
    input wire                      ld_close_valid,
    input wire [     `JV_CTX_W-1:0] ld_close_ctx,
    input wire [   `JV_CHECK_W-1:0] ld_close_fault,
    input wire                      ld_close_dead,
    input wire                      m_axi_arvalid,
    input wire                      m_axi_arready,
    input wire [  `JV_AXI_ID_W-1:0] m_axi_arid,
    input wire [`JV_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen,
    input wire                      m_axi_rvalid,
    input wire                      m_axi_rready,
    input wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input wire                      m_axi_rlast,
    input wire                      m_axis_load_tvalid,
    input wire                      m_axis_load_tready,
    input wire [    `JV_HALF_W-1:0] m_axis_load_tdata,
    input wire [     `JV_CTX_W-1:0] m_axis_load_tid,
    input wire                      m_axis_load_tlast,
    input wire [    `JV_LANE_N-1:0] m_axis_load_tuser,
    input wire [     `JV_CTX_N-1:0] ev_load_op,
    input wire [     `JV_CTX_N-1:0] load_idle,
    input wire [               2:0] ar_count_reg,
    input wire [   `JV_CTX_N*6-1:0] desc_count_reg,
    input wire [   `JV_CTX_N*5-1:0] free_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam OP_N = `JV_LOAD_ROWS / 2;
  localparam BLOCK_W = `JV_BLOCK_W;
  localparam CHECK_W = `JV_CHECK_W;
  localparam USER_W = `JV_LANE_N;
  localparam SLOT_W = $clog2(CHECK_W);
  localparam OP_W = $clog2(OP_N);

  wire ar_taken = m_axi_arvalid && m_axi_arready;
  wire beat_taken = m_axis_load_tvalid && m_axis_load_tready;

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axis_load_tvalid &&
      ev_load_op == 0 && ar_count_reg == 0)
  else $error("load: output active after a reset cycle");

  a_reset_rooms :
  assert property (@(posedge clk) !rst_n |-> ld_room == 0 && rd_room == 0 && !m_axi_rready)
  else $error("load: room or rready in reset");

  // read data is always taken
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready)
  else $error("load: rready low outside reset");

  // read-address queue
  a_ar_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count_reg <= 4)
  else $error("load: read-address queue past four");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("load: read address changed before it was taken");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arlen <= 2 && m_axi_araddr[BLOCK_W-1:0] == 0 &&
      (32'(m_axi_araddr[11:BLOCK_W]) + 32'(m_axi_arlen)) < 2 ** (12 - BLOCK_W))
  else $error("load: read address %h length %0d", m_axi_araddr, m_axi_arlen);

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_len <= 2 &&
      rd_addr[BLOCK_W-1:0] == 0)
  else $error("load: read request shape");

  // the load stream
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_load_tvalid && !m_axis_load_tready
      |=> m_axis_load_tvalid && $stable(
      m_axis_load_tdata
  ) && $stable(
      m_axis_load_tid
  ) && $stable(
      m_axis_load_tlast
  ) && $stable(
      m_axis_load_tuser
  ))
  else $error("load: beat changed before it was taken");

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [5:0] desc_count = desc_count_reg[c*6+:6];
      wire [4:0] free = free_reg[c*5+:5];
      wire open = ld_open_valid && (ld_open_ctx == c);
      wire close = ld_close_valid && (ld_close_ctx == c);
      wire read = rd_valid && (rd_ctx == c);
      wire beat = beat_taken && (m_axis_load_tid == c);
      reg [4:0] unclosed_reg;
      reg [5:0] unanswered_reg;
      reg [5:0] reads_reg;
      reg beat_one_reg;
      reg op_event_reg;
      reg armed_reg;

      // ops opened and not closed, ops opened and not fully answered, reads owed
      always @(posedge clk) begin
        armed_reg <= rst_n;
        op_event_reg <= beat && m_axis_load_tlast;
        if (!rst_n) begin
          unclosed_reg <= 5'd0;
          unanswered_reg <= 6'd0;
          reads_reg <= 6'd0;
          beat_one_reg <= 1'b0;
        end else begin
          unclosed_reg <= unclosed_reg + {4'd0, open} - {4'd0, close};
          unanswered_reg <= unanswered_reg + {5'd0, open} - {5'd0, beat && m_axis_load_tlast};
          reads_reg <= reads_reg + {5'd0, read} -
              {5'd0, m_axi_rvalid && m_axi_rlast && (m_axi_rid == c)};
          if (beat) begin
            beat_one_reg <= !beat_one_reg;
          end
        end
      end

      a_open_room :
      assert property (@(posedge clk) disable iff (!rst_n) open |-> ld_room[c] && free != 0)
      else $error("load ctx %0d: op opened without two free rows", c);

      a_read_reserved :
      assert property (@(posedge clk) disable iff (!rst_n) read |-> unclosed_reg != 0)
      else $error("load ctx %0d: read without an open op holding rows", c);

      a_close_open :
      assert property (@(posedge clk) disable iff (!rst_n) close |-> unclosed_reg != 0)
      else $error("load ctx %0d: close without an open op", c);

      a_rows_held :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(free) + 32'(unanswered_reg) == OP_N
          && load_idle[c] == (32'(free) == OP_N))
      else $error("load ctx %0d: rows held %0d disagree with ops in flight", c, OP_N - free);

      a_desc_bound :
      assert property (@(posedge clk) disable iff (!rst_n) desc_count <= 32 &&
          desc_count == reads_reg)
      else $error("load ctx %0d: descriptors %0d, reads owed %0d", c, desc_count, reads_reg);

      a_read_owed :
      assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && (m_axi_rid == c) |->
          reads_reg != 0)
      else $error("load ctx %0d: read data with no read outstanding", c);

      a_read_room :
      assert property (@(posedge clk) disable iff (!rst_n) read |-> desc_count < 32 &&
          ar_count_reg < 4)
      else $error("load ctx %0d: read with no room", c);

      // beats alternate 0 and 1, and only ops in flight are answered
      a_beat_order :
      assert property (@(posedge clk) disable iff (!rst_n) beat |->
          m_axis_load_tlast == beat_one_reg && unanswered_reg != 0)
      else $error("load ctx %0d: beat out of order", c);

      // stream twin: every op closed is answered by the next pair of its context, a
      // dead one with zeros and a faulty one with its lowest fault slot flagged, or a
      // lower slot when a read of the op failed
      reg [OP_N-1:0] closed_dead_reg;
      reg [OP_N-1:0] closed_fault_reg;
      reg [SLOT_W-1:0] closed_slot_reg[0:OP_N-1];
      reg [OP_W-1:0] close_wr_reg;
      reg [OP_W-1:0] close_rd_reg;
      reg [OP_W:0] closed_count_reg;
      reg [SLOT_W-1:0] close_slot;
      wire [SLOT_W-1:0] head_slot = closed_slot_reg[close_rd_reg];
      wire head_half = 32'(head_slot) >= USER_W;
      wire [SLOT_W-1:0] head_lane = head_slot - (head_half ? SLOT_W'(USER_W) : {SLOT_W{1'b0}});
      wire delivered = beat && m_axis_load_tlast;
      wire [USER_W-1:0] at_or_below = {USER_W{1'b1}} >> (USER_W - 1 - 32'(head_lane));
      reg first_flag_reg;

      always @* begin : lowest_fault
        integer slot;
        close_slot = {SLOT_W{1'b0}};
        for (slot = CHECK_W - 1; slot >= 0; slot = slot - 1) begin
          if (ld_close_fault[slot]) close_slot = slot[SLOT_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          close_wr_reg <= {OP_W{1'b0}};
          close_rd_reg <= {OP_W{1'b0}};
          closed_count_reg <= {(OP_W + 1) {1'b0}};
        end else begin
          if (close) begin
            closed_dead_reg[close_wr_reg] <= ld_close_dead;
            closed_fault_reg[close_wr_reg] <= |ld_close_fault;
            closed_slot_reg[close_wr_reg] <= close_slot;
            close_wr_reg <= close_wr_reg + 1'b1;
          end
          if (delivered) begin
            close_rd_reg <= close_rd_reg + 1'b1;
          end
          if (beat && !m_axis_load_tlast) begin
            first_flag_reg <= |m_axis_load_tuser;
          end
          closed_count_reg <= closed_count_reg + {{OP_W{1'b0}}, close} - {{OP_W{1'b0}}, delivered};
        end
      end

      a_read_address_rows :
      assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && (m_axi_arid == c) |->
          unanswered_reg != 0)
      else $error("load ctx %0d: read address with no rows reserved", c);

      a_beat_closed :
      assert property (@(posedge clk) disable iff (!rst_n) beat |-> closed_count_reg != 0)
      else $error("load ctx %0d: beat of an op not closed", c);

      a_beat_dead :
      assert property (@(posedge clk) disable iff (!rst_n) beat && closed_dead_reg[close_rd_reg] |->
          m_axis_load_tdata == 0 && m_axis_load_tuser == 0)
      else $error("load ctx %0d: dead op answered with data or faults", c);

      a_beat_fault :
      assert property (@(posedge clk) disable iff (!rst_n) beat && !closed_dead_reg[close_rd_reg] &&
          closed_fault_reg[close_rd_reg] && (head_half == m_axis_load_tlast) |->
          (|(m_axis_load_tuser & at_or_below)) || (m_axis_load_tlast && first_flag_reg))
      else $error("load ctx %0d: beat does not carry its op's fault", c);

      a_op_event :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
          ev_load_op[c] == op_event_reg)
      else $error("load ctx %0d: op event disagrees with beat 1", c);
    end
  endgenerate

endmodule

bind jv_lsu_load jv_lsu_load_chk u_jv_lsu_load_chk (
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
    .ld_close_valid    (ld_close_valid),
    .ld_close_ctx      (ld_close_ctx),
    .ld_close_fault    (ld_close_fault),
    .ld_close_dead     (ld_close_dead),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rlast       (m_axi_rlast),
    .m_axis_load_tvalid(m_axis_load_tvalid),
    .m_axis_load_tready(m_axis_load_tready),
    .m_axis_load_tdata (m_axis_load_tdata),
    .m_axis_load_tid   (m_axis_load_tid),
    .m_axis_load_tlast (m_axis_load_tlast),
    .m_axis_load_tuser (m_axis_load_tuser),
    .ev_load_op        (ev_load_op),
    .load_idle         (load_idle),
    .ar_count_reg      (ar_count_reg),
    .desc_count_reg    (desc_count_reg),
    .free_reg          (free_reg)
);
