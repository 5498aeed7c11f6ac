`include "jv_defs.vh"

module jv_lsu_req_formal (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] req_wr_en,
    input wire [   `JV_CTX_N*`JV_OPC_W-1:0] req_opcode,
    input wire [   `JV_CTX_N*`JV_TAG_W-1:0] req_tag,
    input wire [    `JV_CTX_N*`JV_VA_W-1:0] req_base,
    input wire [`JV_CTX_N*`JV_STRIDE_W-1:0] req_stride,
    input wire [  `JV_CTX_N*`JV_MARK_W-1:0] req_mark,
    input wire [             `JV_CTX_N-1:0] trap_valid,
    input wire [             `JV_CTX_N-1:0] trap_ack,
    input wire [             `JV_CTX_N-1:0] head_pop,
    input wire [             `JV_CTX_N-1:0] track_pick
);

  localparam CTX_N = `JV_CTX_N;
  localparam REQ_W = `JV_REQ_W;
  localparam DEPTH = `JV_LSU_REQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = `JV_LSU_REQ_CNT_W;
  localparam LIVE = `JV_REQ_LIVE;
  localparam [CNT_W-1:0] FULL = DEPTH;
  localparam [CNT_W-1:0] AFULL = DEPTH - 3;

  wire [      CTX_N-1:0] req_afull;
  wire [      CTX_N-1:0] req_full;
  wire [      CTX_N-1:0] kill;
  wire [      CTX_N-1:0] head_valid;
  wire [CTX_N*REQ_W-1:0] head_req;
  wire [      CTX_N-1:0] index_wr;
  wire [      CTX_N-1:0] index_wr_word;
  wire [      CTX_N-1:0] index_wr_live;
  wire [      CTX_N-1:0] err_overflow;
  wire [      CTX_N-1:0] req_idle;

  jv_lsu_req u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_wr_en    (req_wr_en),
      .req_opcode   (req_opcode),
      .req_tag      (req_tag),
      .req_base     (req_base),
      .req_stride   (req_stride),
      .req_mark     (req_mark),
      .req_afull    (req_afull),
      .req_full     (req_full),
      .trap_valid   (trap_valid),
      .trap_ack     (trap_ack),
      .kill         (kill),
      .head_valid   (head_valid),
      .head_req     (head_req),
      .head_pop     (head_pop),
      .index_wr     (index_wr),
      .index_wr_word(index_wr_word),
      .index_wr_live(index_wr_live),
      .err_overflow (err_overflow),
      .req_idle     (req_idle)
  );

  // start in reset; every other input is free
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @* begin
    if (init_reg) assume (!rst_n);
  end

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      reg [CNT_W-1:0] count_reg;
      wire write = rst_n && req_wr_en[c];
      wire stored = write && (count_reg != FULL);
      wire popped = rst_n && head_pop[c] && (count_reg != {CNT_W{1'b0}});
      wire live_in = req_mark[c*`JV_MARK_W+:`JV_MARK_W] == `JV_MARK_TAKEN;
      wire [REQ_W-1:0] head = head_req[c*REQ_W+:REQ_W];
      wire [REQ_W-1:0] entry_in = {
        req_stride[c*`JV_STRIDE_W+:`JV_STRIDE_W],
        req_base[c*`JV_VA_W+:`JV_VA_W],
        req_tag[c*`JV_TAG_W+:`JV_TAG_W],
        live_in,
        {LIVE{1'b0}}
      };

      // reference occupancy
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, stored} - {{(CNT_W - 1) {1'b0}}, popped};
        end
      end

      a_count :
      assert property (@(posedge clk) init_reg || u_req.count_reg[c*CNT_W+:CNT_W] == count_reg);
      a_count_bound :
      assert property (@(posedge clk) init_reg || count_reg <= FULL);
      a_head_valid :
      assert property (@(posedge clk) init_reg || !rst_n ||
                       head_valid[c] == (count_reg != {CNT_W{1'b0}}));
      a_afull :
      assert property (@(posedge clk) init_reg || !rst_n || req_afull[c] == (count_reg >= AFULL));
      a_full :
      assert property (@(posedge clk) init_reg || !rst_n || req_full[c] == (count_reg == FULL));

      // one op, chosen by the solver, followed from its write to its pop; a write
      // refused while full must leave every stored entry as it was
      reg             track_active_reg;
      reg [CNT_W-1:0] track_ahead_reg;
      reg [REQ_W-1:0] track_entry_reg;
      reg             track_live_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          track_active_reg <= 1'b0;
        end else if (!track_active_reg) begin
          if (track_pick[c] && stored) begin
            track_active_reg <= 1'b1;
            track_ahead_reg  <= count_reg - {{(CNT_W - 1) {1'b0}}, popped};
            track_entry_reg  <= entry_in;
            track_live_reg   <= live_in;
          end
        end else begin
          track_live_reg <= track_live_reg && !kill[c];
          if (popped) begin
            if (track_ahead_reg == {CNT_W{1'b0}}) begin
              track_active_reg <= 1'b0;
            end else begin
              track_ahead_reg <= track_ahead_reg - {{(CNT_W - 1) {1'b0}}, 1'b1};
            end
          end
        end
      end

      a_order :
      assert property (@(posedge clk) init_reg || !rst_n || !track_active_reg ||
                       track_ahead_reg != {CNT_W{1'b0}} || (head_valid[c] &&
                       head[REQ_W-1:LIVE+1] == track_entry_reg[REQ_W-1:LIVE+1] &&
                       head[LIVE] == (track_live_reg && !kill[c])));
      a_track_position :
      assert property (@(posedge clk) init_reg || !track_active_reg || track_ahead_reg < count_reg);

      // inductive strengthening on the pointers and the storage
      wire [PTR_W-1:0] rd_ptr = u_req.rd_ptr_reg[c*PTR_W+:PTR_W];
      wire [PTR_W-1:0] wr_ptr = u_req.wr_ptr_reg[c*PTR_W+:PTR_W];
      wire [PTR_W-1:0] track_slot = rd_ptr + track_ahead_reg[PTR_W-1:0];
      wire [REQ_W-1:0] track_stored = u_req.g_ctx[c].entry_reg[track_slot];

      a_pointers :
      assert property (@(posedge clk) init_reg || wr_ptr == rd_ptr + count_reg[PTR_W-1:0]);
      a_track_stored :
      assert property (@(posedge clk) init_reg || !track_active_reg ||
                       (track_stored[REQ_W-1:LIVE+1] == track_entry_reg[REQ_W-1:LIVE+1] &&
                       u_req.live_reg[c*DEPTH+track_slot] == track_live_reg));

      // reachability
      c_full_write :
      cover property (@(posedge clk) !init_reg && rst_n && count_reg == FULL && write && !popped);
      c_track_deep :
      cover property (@(posedge clk) !init_reg && track_active_reg && track_ahead_reg == FULL - 1);
    end
  endgenerate

endmodule
