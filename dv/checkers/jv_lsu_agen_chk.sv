`include "jv_defs.vh"

module jv_lsu_agen_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire [  `JV_CTX_N-1:0] head_valid,
    input wire [  `JV_CTX_N-1:0] head_pop,
    input wire                   s_axis_index_tvalid,
    input wire [  `JV_CTX_W-1:0] s_axis_index_tid,
    input wire [  `JV_CTX_N-1:0] index_credit,
    input wire [  `JV_CTX_N-1:0] ld_room,
    input wire                   ld_open_valid,
    input wire [  `JV_CTX_W-1:0] ld_open_ctx,
    input wire                   rd_valid,
    input wire [  `JV_CTX_W-1:0] rd_ctx,
    input wire                   ld_close_valid,
    input wire                   st_open_valid,
    input wire [  `JV_CTX_W-1:0] st_open_ctx,
    input wire [  `JV_CTX_N-1:0] st_room,
    input wire                   st_close_valid,
    input wire                   hazard_valid,
    input wire [  `JV_CTX_W-1:0] hazard_ctx,
    input wire                   hazard_wait,
    input wire [  `JV_CTX_N-1:0] range_freed,
    input wire [  `JV_CTX_N-1:0] tlb_a_walk_done,
    input wire                   tlb_a_valid,
    input wire                   tlb_a_done,
    input wire [  `JV_CTX_N-1:0] agen_idle,
    input wire                   pick_valid,
    input wire [  `JV_CTX_W-1:0] pick_ctx,
    input wire                   s2_valid_reg,
    input wire [  `JV_CTX_W-1:0] s2_ctx_reg,
    input wire                   s2_skip,
    input wire [`JV_CTX_N*3-1:0] rows_held,
    input wire [`JV_CTX_N*3-1:0] rows_taken,
    input wire [`JV_CTX_N*4-1:0] credit_owed,
    input wire [`JV_CTX_N*3-1:0] window_count,
    input wire [`JV_CTX_N*3-1:0] cursor_ahead,
    input wire [  `JV_CTX_N-1:0] wait_walk,
    input wire [  `JV_CTX_N-1:0] wait_hazard
);

  localparam CTX_N = `JV_CTX_N;
  localparam ROWS = `JV_INDEX_ROWS;

  reg armed_reg;

  always @(posedge clk) begin
    armed_reg <= rst_n;
  end

  // one pick, one open and one lookup result per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      head_pop
  ) && !(ld_open_valid && st_open_valid))
  else $error("agen: more than one op opened in a cycle");

  a_open_is_pick :
  assert property (@(posedge clk) disable iff (!rst_n) (|head_pop) |-> pick_valid &&
      head_pop[pick_ctx] && head_valid[pick_ctx])
  else $error("agen: op taken outside the pick");

  a_lookup_done :
  assert property (@(posedge clk) disable iff (!rst_n) tlb_a_valid |=> tlb_a_done)
  else $error("agen: lookup with no result in the next cycle");

  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld_close_valid && st_close_valid))
  else $error("agen: two closes in a cycle");

  // reservations
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) ld_open_valid |-> ld_room[ld_open_ctx])
  else $error("agen: load op opened without rows");

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) st_open_valid |-> st_room[st_open_ctx])
  else $error("agen: store op opened without a pending entry");

  // a load access that meets a store range does not read
  a_hazard_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) hazard_valid && hazard_wait |-> !rd_valid)
  else $error("agen: read issued under a store range");

  a_read_checked :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> hazard_valid &&
      hazard_ctx == rd_ctx)
  else $error("agen: read not checked against store ranges");

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [2:0] held = rows_held[c*3+:3];
      wire [2:0] taken = rows_taken[c*3+:3];
      wire [3:0] owed = credit_owed[c*4+:4];
      wire [2:0] count = window_count[c*3+:3];
      wire [2:0] ahead = cursor_ahead[c*3+:3];
      wire beat = s_axis_index_tvalid && (s_axis_index_tid == c);
      integer credit_reg;
      reg skip_reg;
      reg skip_late_reg;
      reg hazard_seen_reg;

      // credit held by the vector unit, from the ports alone
      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg <= ROWS;
        end else begin
          credit_reg <= credit_reg - (beat ? 1 : 0) + (index_credit[c] ? 1 : 0);
        end
      end

      always @(posedge clk) begin
        skip_reg <= rst_n && s2_skip && (s2_ctx_reg == c);
        skip_late_reg <= skip_reg;
        hazard_seen_reg <= rst_n && wait_hazard[c] && !range_freed[c];
      end

      // index rows and credit: nothing lost or returned twice
      a_credit_sum :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
          credit_reg + 32'(held) + 32'(owed) + (index_credit[c] ? 1 : 0) == ROWS)
      else
        $error(
            "agen ctx %0d: credit %0d, rows %0d, owed %0d do not add up", c, credit_reg, held, owed
        );

      a_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n) held <= ROWS && credit_reg >= 0 &&
          credit_reg <= ROWS)
      else $error("agen ctx %0d: %0d rows held, credit %0d", c, held, credit_reg);

      // rows are owned only by ops that have taken their packet, in order
      a_row_owner :
      assert property (@(posedge clk) disable iff (!rst_n) taken <= held)
      else $error("agen ctx %0d: op owns rows %0d not arrived %0d", c, taken, held);

      a_idle :
      assert property (@(posedge clk) disable iff (!rst_n) agen_idle[c] |-> count == 0 && held == 0)
      else $error("agen ctx %0d: idle with an op or a row", c);

      a_window :
      assert property (@(posedge clk) disable iff (!rst_n) count <= 4 && ahead <= count)
      else $error("agen ctx %0d: window %0d, cursor %0d ahead", c, count, ahead);

      // a context that waits is not picked
      a_wait_no_pick :
      assert property (@(posedge clk) disable iff (!rst_n) (wait_walk[c] || wait_hazard[c]) |->
          !(pick_valid && pick_ctx == c))
      else $error("agen ctx %0d: picked while waiting", c);

      a_hazard_holds :
      assert property (@(posedge clk) disable iff (!rst_n) hazard_seen_reg |-> wait_hazard[c])
      else $error("agen ctx %0d: hazard wait ended without a freed range", c);

      // no access of the context in the two cycles after a translation fault, which
      // squashes what was picked behind it
      a_no_access_after_fault :
      assert property (@(posedge clk) disable iff (!rst_n) skip_reg || skip_late_reg |->
          !(s2_valid_reg && s2_ctx_reg == c) && !(rd_valid && rd_ctx == c))
      else $error("agen ctx %0d: access after a fault", c);
    end
  endgenerate

endmodule

bind jv_lsu_agen jv_lsu_agen_chk u_jv_lsu_agen_chk (.*);
