`include "jv_defs.vh"

module jv_sched_queue #(
    parameter WIDTH = 64,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_entry,
    input  wire                   pop,
    output wire                   head_valid,
    output wire [      WIDTH-1:0] head_entry,
    output wire                   room,
    output wire [$clog2(DEPTH):0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;

  reg  [WIDTH-1:0] entry_reg                                                  [0:DEPTH-1];
  reg  [PTR_W-1:0] read_ptr_reg;
  reg  [PTR_W-1:0] read_ptr_next;
  reg  [PTR_W-1:0] write_ptr_reg;
  reg  [PTR_W-1:0] write_ptr_next;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  reg              room_reg;

  // the head is kept in its own register so that select sees no read mux
  reg  [WIDTH-1:0] head_reg;
  reg  [WIDTH-1:0] head_next;

  wire [PTR_W-1:0] read_ptr_inc = read_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire             take = push & ~clear;
  wire             give = pop & (count_reg != {CNT_W{1'b0}});

  always @* begin
    read_ptr_next  = read_ptr_reg;
    write_ptr_next = write_ptr_reg;
    count_next     = count_reg;
    head_next      = head_reg;

    if (clear) begin
      read_ptr_next  = {PTR_W{1'b0}};
      write_ptr_next = {PTR_W{1'b0}};
      count_next     = {CNT_W{1'b0}};
    end else begin
      if (take) begin
        write_ptr_next = write_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (give) begin
        read_ptr_next = read_ptr_inc;
      end
      count_next = count_reg + {{(CNT_W - 1) {1'b0}}, take} - {{(CNT_W - 1) {1'b0}}, give};

      // refill the head from the next entry or straight from the push
      if (give) begin
        head_next = (count_reg > {{(CNT_W - 2) {1'b0}}, 2'd1}) ? entry_reg[read_ptr_inc] : push_entry;
      end else if (count_reg == {CNT_W{1'b0}}) begin
        head_next = push_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {CNT_W{1'b0}};
      room_reg      <= 1'b1;
    end else begin
      read_ptr_reg  <= read_ptr_next;
      write_ptr_reg <= write_ptr_next;
      count_reg     <= count_next;
      room_reg      <= count_next != FULL;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      entry_reg[write_ptr_reg] <= push_entry;
    end
    head_reg <= head_next;
  end

  assign head_valid = count_reg != {CNT_W{1'b0}};
  assign head_entry = head_reg;
  assign room       = room_reg;
  assign count      = count_reg;

endmodule
