`include "jv_defs.vh"

module jv_sched_shared_queue_formal #(
    parameter WIDTH = 8,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`JV_CTX_N-1:0] clear,
    input wire                 push_any,
    input wire [`JV_CTX_W-1:0] push_ctx,
    input wire [    WIDTH-1:0] push_entry,
    input wire                 pop_any,
    input wire [`JV_CTX_W-1:0] pop_ctx,
    input wire                 track_pick,
    input wire [`JV_CTX_W-1:0] track_pick_ctx
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;

  wire [      CTX_N-1:0] push = push_any ? ({{(CTX_N - 1) {1'b0}}, 1'b1} << push_ctx) : '0;
  wire [      CTX_N-1:0] pop = pop_any ? ({{(CTX_N - 1) {1'b0}}, 1'b1} << pop_ctx) : '0;
  wire [      CTX_N-1:0] head_valid;
  wire [CTX_N*WIDTH-1:0] head_entry;
  wire [CTX_N*WIDTH-1:0] follow_entry;
  wire [      CTX_N-1:0] room;
  wire [CTX_N*CNT_W-1:0] count;

  jv_sched_shared_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_entry(push_entry),
      .pop       (pop),
      .head_valid(head_valid),
      .head_entry(head_entry),
      .follow_entry(follow_entry),
      .room      (room),
      .count     (count)
  );

  // start in reset, and dispatch only into a queue with room
  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @* begin
    if (init_reg) assume (!rst_n);
    if (push_any) assume (room[push_ctx]);
  end

  // reference occupancy per context
  reg [CTX_N*CNT_W-1:0] count_reg;
  integer ctx;

  always @(posedge clk) begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      if (!rst_n || clear[ctx]) begin
        count_reg[ctx*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
      end else begin
        count_reg[ctx*CNT_W+:CNT_W] <= count_reg[ctx*CNT_W+:CNT_W] +
            {{(CNT_W - 1) {1'b0}}, push[ctx]} -
            {{(CNT_W - 1) {1'b0}}, pop[ctx] && count_reg[ctx*CNT_W+:CNT_W] != '0};
      end
    end
  end

  a_count :
  assert property (@(posedge clk) init_reg || count == count_reg);

  // the follow entry is the head after a pop, or after a push into the empty queue
  reg [      CTX_N-1:0] follow_due_reg;
  reg [CTX_N*WIDTH-1:0] follow_reg;
  integer               follow_ctx;

  always @(posedge clk) begin
    for (follow_ctx = 0; follow_ctx < CTX_N; follow_ctx = follow_ctx + 1) begin
      follow_due_reg[follow_ctx] <= rst_n && !clear[follow_ctx] &&
          (pop[follow_ctx] || count_reg[follow_ctx*CNT_W+:CNT_W] == {CNT_W{1'b0}});
    end
    follow_reg <= follow_entry;
  end

  // one entry of one context, both chosen by the solver, followed from its push to its pop
  reg              track_active_reg;
  reg  [CTX_W-1:0] track_ctx_reg;
  reg  [CNT_W-1:0] track_ahead_reg;
  reg  [WIDTH-1:0] track_entry_reg;
  wire [CNT_W-1:0] track_count = count_reg[track_ctx_reg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] pick_count = count_reg[track_pick_ctx*CNT_W+:CNT_W];
  wire             track_pushed = push[track_pick_ctx] && !clear[track_pick_ctx];
  wire             pick_popped = pop[track_pick_ctx] && pick_count != '0;
  wire             track_popped = pop[track_ctx_reg] && track_count != '0;

  always @(posedge clk) begin
    if (!rst_n || (track_active_reg && clear[track_ctx_reg])) begin
      track_active_reg <= 1'b0;
    end else if (!track_active_reg) begin
      if (track_pick && track_pushed) begin
        track_active_reg <= 1'b1;
        track_ctx_reg    <= track_pick_ctx;
        track_ahead_reg  <= pick_count - {{(CNT_W - 1) {1'b0}}, pick_popped};
        track_entry_reg  <= push_entry;
      end
    end else if (track_popped) begin
      if (track_ahead_reg == {CNT_W{1'b0}}) begin
        track_active_reg <= 1'b0;
      end else begin
        track_ahead_reg <= track_ahead_reg - {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  a_order :
  assert property (@(posedge clk) init_reg || !track_active_reg ||
                   track_ahead_reg != {CNT_W{1'b0}} ||
                   (head_valid[track_ctx_reg] &&
                    head_entry[track_ctx_reg*WIDTH+:WIDTH] == track_entry_reg));
  a_track_position :
  assert property (@(posedge clk) init_reg || !track_active_reg || track_ahead_reg < track_count);

  // inductive strengthening on the pointers, the macro rows and the two head copies
  wire [PTR_W-1:0] track_slot = u_queue.read_ptr_reg[track_ctx_reg*PTR_W+:PTR_W] +
      track_ahead_reg[PTR_W-1:0];
  wire [WIDTH-1:0] track_stored = u_queue.u_ram.g_column[0].u_macro.mem[{
    track_ctx_reg, track_slot
  }];

  a_track_stored :
  assert property (@(posedge clk) init_reg || !track_active_reg ||
                   track_stored[WIDTH-1:0] == track_entry_reg);

  genvar gctx;
  generate
    for (gctx = 0; gctx < CTX_N; gctx = gctx + 1) begin : g_ctx
      wire [CNT_W-1:0] held = count_reg[gctx*CNT_W+:CNT_W];
      wire [PTR_W-1:0] read_ptr = u_queue.read_ptr_reg[gctx*PTR_W+:PTR_W];
      wire [PTR_W-1:0] write_ptr = u_queue.write_ptr_reg[gctx*PTR_W+:PTR_W];
      wire [63:0] head_row = u_queue.u_ram.g_column[0].u_macro.mem[{gctx[CTX_W-1:0], read_ptr}];
      wire [63:0] second_row = u_queue.u_ram.g_column[0].u_macro.mem[{
        gctx[CTX_W-1:0], read_ptr+{{(PTR_W-1) {1'b0}}, 1'b1}
      }];
      wire arrive = u_queue.fetch_valid_reg && u_queue.fetch_ctx_reg == gctx;

      a_valid :
      assert property (@(posedge clk) init_reg || head_valid[gctx] == (held != '0));
      a_follow :
      assert property (@(posedge clk) init_reg || !follow_due_reg[gctx] || !head_valid[gctx] ||
                       head_entry[gctx*WIDTH+:WIDTH] == follow_reg[gctx*WIDTH+:WIDTH]);
      a_room :
      assert property (@(posedge clk) init_reg || room[gctx] == (held != FULL));
      a_count_bound :
      assert property (@(posedge clk) init_reg || held <= FULL);
      a_pointers :
      assert property (@(posedge clk) init_reg || write_ptr == read_ptr + held[PTR_W-1:0]);
      a_head_copy :
      assert property (@(posedge clk) init_reg || held == '0 ||
                       u_queue.head_reg[gctx*WIDTH+:WIDTH] == head_row[WIDTH-1:0]);
      a_second_copy :
      assert property (@(posedge clk) init_reg || !u_queue.second_valid_reg[gctx] ||
                       (held > 1 && u_queue.second_reg[gctx*WIDTH+:WIDTH] == second_row[WIDTH-1:0]));
      a_fetch_copy :
      assert property (@(posedge clk) init_reg || !arrive ||
                       (held > 1 && !u_queue.second_valid_reg[gctx] &&
                        u_queue.fetch_data[WIDTH-1:0] == second_row[WIDTH-1:0]));
      a_second_ready :
      assert property (@(posedge clk) init_reg || held < 2 || u_queue.second_valid_reg[gctx] ||
                       arrive);
    end
  endgenerate

  // reachability
  c_full_turn :
  cover property (@(posedge clk) !init_reg && rst_n && count_reg[0+:CNT_W] == FULL && pop[0]);
  c_pop_run :
  cover property (@(posedge clk) !init_reg && rst_n && pop_any && u_queue.fetch_valid_reg &&
                  u_queue.fetch_ctx_reg == pop_ctx && count_reg[pop_ctx*CNT_W+:CNT_W] > 2);
  c_track_deep :
  cover property (@(posedge clk) !init_reg && track_active_reg && track_ahead_reg == FULL - 1);

endmodule
