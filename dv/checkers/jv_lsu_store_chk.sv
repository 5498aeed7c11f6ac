`include "jv_defs.vh"

module jv_lsu_store_chk #(
    parameter ENT_N = `JV_CTX_N * `JV_STORE_PEND_N,
    parameter OUT_W = 5
) (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire [                     `JV_CTX_N-1:0] kill,
    input wire [                     `JV_CTX_N-1:0] st_room,
    input wire [                     `JV_CTX_N-1:0] st_room_index,
    input wire                                      st_open_valid,
    input wire [                     `JV_CTX_W-1:0] st_open_ctx,
    input wire [                     `JV_REQ_W-1:0] st_open_req,
    input wire                                      m_axis_check_tvalid,
    input wire                                      m_axis_check_tready,
    input wire [                   `JV_CHECK_W-1:0] m_axis_check_tdata,
    input wire [                     `JV_CTX_W-1:0] m_axis_check_tid,
    input wire                                      m_axi_awvalid,
    input wire                                      m_axi_awready,
    input wire [                `JV_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                 `JV_AXI_LEN_W-1:0] m_axi_awlen,
    input wire                                      m_axi_wvalid,
    input wire                                      m_axi_wready,
    input wire                                      m_axi_wlast,
    input wire                                      check_send,
    input wire [                     `JV_CTX_W-1:0] check_ctx,
    input wire [    `JV_CTX_N*`JV_STORE_PEND_W-1:0] check_ptr_reg,
    input wire [    `JV_CTX_N*`JV_STORE_PEND_W-1:0] tail_ptr_reg,
    input wire [`JV_CTX_N*(`JV_STORE_PEND_W+1)-1:0] pend_count_reg,
    input wire [                   `JV_CTX_N*5-1:0] pair_used_reg,
    input wire [                         ENT_N-1:0] ent_valid_reg,
    input wire [                         ENT_N-1:0] ent_dead_reg,
    input wire [                         ENT_N-1:0] ent_fault_reg,
    input wire [                         ENT_N-1:0] ent_data_reg,
    input wire [                         ENT_N-1:0] ent_retired_reg,
    input wire [                         ENT_N-1:0] ent_passed_reg,
    input wire [                         ENT_N-1:0] ent_freed_reg,
    input wire [                       ENT_N*2-1:0] ent_pairs_reg,
    input wire [                   ENT_N*OUT_W-1:0] ent_out_reg,
    input wire                                      push_valid,
    input wire [                     `JV_CTX_W-1:0] push_ctx,
    input wire [              `JV_STORE_PEND_W-1:0] push_entry,
    input wire                                      bdone_valid,
    input wire [                     `JV_CTX_W-1:0] bdone_ctx,
    input wire [              `JV_STORE_PEND_W-1:0] bdone_entry
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PEND_N = `JV_STORE_PEND_N;
  localparam PEND_W = `JV_STORE_PEND_W;
  localparam PAIR_N = `JV_STORE_ROWS / 2;

  wire [31:0] push_at = {{(32 - CTX_W) {1'b0}}, push_ctx} * PEND_N + {{(32 - PEND_W) {1'b0}}, push_entry};
  wire [31:0] bdone_at = {{(32 - CTX_W) {1'b0}}, bdone_ctx} * PEND_N +
      {{(32 - PEND_W) {1'b0}}, bdone_entry};
  wire [31:0] check_at = {{(32 - CTX_W) {1'b0}}, check_ctx} * PEND_N +
      {{(32 - PEND_W) {1'b0}}, check_ptr_reg[check_ctx*PEND_W+:PEND_W]};

  // a write is made only for a retired store with its data, never a dead or faulting one
  a_write_retired :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |->
      ent_valid_reg[push_at] && ent_retired_reg[push_at] && ent_data_reg[push_at] &&
      !ent_dead_reg[push_at] && !ent_fault_reg[push_at])
  else
    $error(
        "store: write of a store that is not retired, is dead or faulted (ctx %0d entry %0d: valid %0d retired %0d data %0d dead %0d fault %0d)",
        push_ctx,
        push_entry,
        ent_valid_reg[push_at],
        ent_retired_reg[push_at],
        ent_data_reg[push_at],
        ent_dead_reg[push_at],
        ent_fault_reg[push_at]
    );

  // stores of a context write in program order: every older entry is through
  reg older_open;
  always @* begin : write_order
    integer e;
    integer tail;
    integer age;
    integer push_age;
    older_open = 1'b0;
    tail = {{(32 - PEND_W) {1'b0}}, tail_ptr_reg[push_ctx*PEND_W+:PEND_W]};
    push_age = ({{(32 - PEND_W) {1'b0}}, push_entry} + PEND_N - tail) % PEND_N;
    for (e = 0; e < PEND_N; e = e + 1) begin
      age = (e + PEND_N - tail) % PEND_N;
      if ((age < push_age) && ent_valid_reg[push_ctx*PEND_N+e] &&
          !ent_dead_reg[push_ctx*PEND_N+e] && !ent_passed_reg[push_ctx*PEND_N+e]) begin
        older_open = 1'b1;
      end
    end
  end

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !older_open)
  else $error("store: a write overtakes an older live store of its context");

  // a live store's check leaves only with its rows reserved
  a_check_rows :
  assert property (@(posedge clk) disable iff (!rst_n) check_send && ent_valid_reg[check_at] &&
      !ent_dead_reg[check_at] |-> (ent_pairs_reg[check_at*2+:2] != 0) && !ent_freed_reg[check_at])
  else $error("store: check of a live store without reserved rows");

  // a response belongs to an entry with a write outstanding
  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bdone_valid |->
      ent_valid_reg[bdone_at] && (ent_out_reg[bdone_at*OUT_W+:OUT_W] != 0))
  else
    $error(
        "store: write response with no write outstanding (ctx %0d entry %0d valid %0d)",
        bdone_ctx,
        bdone_entry,
        ent_valid_reg[bdone_at]
    );

  // an open needs room
  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) st_open_valid |->
      ((st_open_req[`JV_REQ_MODE] == `JV_MODE_INDEXED) && st_open_req[`JV_REQ_LIVE]) ?
      st_room_index[st_open_ctx] : st_room[st_open_ctx])
  else $error("store: open without room");

  // handshakes hold
  a_check_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_check_tvalid && !m_axis_check_tready
      |=> m_axis_check_tvalid && $stable(
      m_axis_check_tdata
  ) && $stable(
      m_axis_check_tid
  ))
  else $error("store: check dropped or changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("store: write address dropped or changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wlast
  ))
  else $error("store: write data dropped before it was taken");

  a_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awlen < `JV_AXI_MAX_BEATS) && (m_axi_awaddr[`JV_BLOCK_W-1:0] == 0) &&
      ({1'b0, m_axi_awaddr[`JV_PAGE_W-1:`JV_BLOCK_W]} + m_axi_awlen < (1 << (`JV_PAGE_W - `JV_BLOCK_W))))
  else $error("store: burst longer than three beats, unaligned or across a page");

  // counts: entries and row pairs in use add up, so nothing is freed twice or lost
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      reg [PEND_W:0] entries;
      reg [5:0] pairs;
      reg stale;

      always @* begin : count
        integer e;
        entries = 0;
        pairs   = 0;
        stale   = 1'b0;
        for (e = 0; e < PEND_N; e = e + 1) begin
          entries = entries + ent_valid_reg[c*PEND_N+e];
          if (ent_valid_reg[c*PEND_N+e] && !ent_freed_reg[c*PEND_N+e]) begin
            pairs = pairs + {4'd0, ent_pairs_reg[(c*PEND_N+e)*2+:2]};
          end
          if (ent_valid_reg[c*PEND_N+e] && !ent_retired_reg[c*PEND_N+e] &&
              !ent_dead_reg[c*PEND_N+e]) begin
            stale = 1'b1;
          end
        end
      end

      a_pending_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          (pend_count_reg[c*(PEND_W+1)+:PEND_W+1] == entries) && (entries <= PEND_N))
      else $error("store ctx %0d: pending count disagrees with the entries", c);

      a_pair_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          ({1'b0, pair_used_reg[c*5+:5]} == pairs) && (pairs <= PAIR_N))
      else $error("store ctx %0d: rows in use disagree with the entries holding them", c);

      // after a kill no store of the context is live unless it retired
      a_kill :
      assert property (@(posedge clk) disable iff (!rst_n) kill[c] |=> !stale)
      else $error("store ctx %0d: a store outlived the trap cancel", c);
    end
  endgenerate

endmodule

bind jv_lsu_store jv_lsu_store_chk u_jv_lsu_store_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .kill               (kill),
    .st_room            (st_room),
    .st_room_index      (st_room_index),
    .st_open_valid      (st_open_valid),
    .st_open_ctx        (st_open_ctx),
    .st_open_req        (st_open_req),
    .m_axis_check_tvalid(m_axis_check_tvalid),
    .m_axis_check_tready(m_axis_check_tready),
    .m_axis_check_tdata (m_axis_check_tdata),
    .m_axis_check_tid   (m_axis_check_tid),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wlast        (m_axi_wlast),
    .check_send         (check_send),
    .check_ctx          (check_ctx),
    .check_ptr_reg      (check_ptr_reg),
    .tail_ptr_reg       (tail_ptr_reg),
    .pend_count_reg     (pend_count_reg),
    .pair_used_reg      (pair_used_reg),
    .ent_valid_reg      (ent_valid_reg),
    .ent_dead_reg       (ent_dead_reg),
    .ent_fault_reg      (ent_fault_reg),
    .ent_data_reg       (ent_data_reg),
    .ent_retired_reg    (ent_retired_reg),
    .ent_passed_reg     (ent_passed_reg),
    .ent_freed_reg      (ent_freed_reg),
    .ent_pairs_reg      (ent_pairs_reg),
    .ent_out_reg        (ent_out_reg),
    .push_valid         (push_valid),
    .push_ctx           (push_ctx),
    .push_entry         (push_entry),
    .bdone_valid        (bdone_valid),
    .bdone_ctx          (bdone_ctx),
    .bdone_entry        (bdone_entry)
);
