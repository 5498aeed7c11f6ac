`include "jv_defs.vh"

module jv_sched_queue_formal #(
    parameter WIDTH = 8,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             push,
    input wire [WIDTH-1:0] push_entry,
    input wire             pop,
    input wire             track_pick
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;

  wire             head_valid;
  wire [WIDTH-1:0] head_entry;
  wire             room;
  wire [CNT_W-1:0] count;

  jv_sched_queue #(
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
    if (push) assume (room);
  end

  // reference occupancy
  reg  [CNT_W-1:0] count_reg;
  wire             pushed = push && !clear;
  wire             popped = pop && (count_reg != {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, pushed} - {{(CNT_W - 1) {1'b0}}, popped};
    end
  end

  a_count :
  assert property (@(posedge clk) init_reg || count == count_reg);
  a_valid :
  assert property (@(posedge clk) init_reg || head_valid == (count_reg != {CNT_W{1'b0}}));
  a_room :
  assert property (@(posedge clk) init_reg || room == (count_reg != FULL));
  a_count_bound :
  assert property (@(posedge clk) init_reg || count_reg <= FULL);

  // one entry, chosen by the solver, followed from its push to its pop
  reg             track_active_reg;
  reg [CNT_W-1:0] track_ahead_reg;
  reg [WIDTH-1:0] track_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      track_active_reg <= 1'b0;
    end else if (!track_active_reg) begin
      if (track_pick && pushed) begin
        track_active_reg <= 1'b1;
        track_ahead_reg  <= count_reg - {{(CNT_W - 1) {1'b0}}, popped};
        track_entry_reg  <= push_entry;
      end
    end else if (popped) begin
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
                   (head_valid && head_entry == track_entry_reg));
  a_track_position :
  assert property (@(posedge clk) init_reg || !track_active_reg || track_ahead_reg < count_reg);

  // inductive strengthening on the pointers, the storage and the head copy
  wire [PTR_W-1:0] track_slot = u_queue.read_ptr_reg + track_ahead_reg[PTR_W-1:0];
  wire [WIDTH-1:0] head_stored = u_queue.entry_reg[u_queue.read_ptr_reg];
  wire [WIDTH-1:0] track_stored = u_queue.entry_reg[track_slot];

  a_pointers :
  assert property (@(posedge clk) init_reg ||
                   u_queue.write_ptr_reg == u_queue.read_ptr_reg + count_reg[PTR_W-1:0]);
  a_head_copy :
  assert property (@(posedge clk) init_reg || count_reg == {CNT_W{1'b0}} ||
                   u_queue.head_reg == head_stored);
  a_track_stored :
  assert property (@(posedge clk) init_reg || !track_active_reg || track_stored == track_entry_reg);

  // reachability
  c_full_turn :
  cover property (@(posedge clk) !init_reg && rst_n && count_reg == FULL && popped);
  c_track_deep :
  cover property (@(posedge clk) !init_reg && track_active_reg && track_ahead_reg == FULL - 1);

endmodule
