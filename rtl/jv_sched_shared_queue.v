`include "jv_defs.vh"

module jv_sched_shared_queue #(
    parameter WIDTH = 64,
    parameter DEPTH = `JV_UQ_DEPTH
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                  `JV_CTX_N-1:0] clear,
    input  wire [                  `JV_CTX_N-1:0] push,
    input  wire [                      WIDTH-1:0] push_entry,
    input  wire [                  `JV_CTX_N-1:0] pop,
    output wire [                  `JV_CTX_N-1:0] head_valid,
    output wire [            `JV_CTX_N*WIDTH-1:0] head_entry,
    output reg  [            `JV_CTX_N*WIDTH-1:0] follow_entry,
    output wire [                  `JV_CTX_N-1:0] room,
    output wire [`JV_CTX_N*($clog2(DEPTH)+1)-1:0] count
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH;
  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] TWO = 2;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_TWO = 2;
  localparam ROW_N = CTX_N * DEPTH;
  localparam ROW_W = CTX_W + PTR_W;
  localparam RAM_W = (WIDTH + 63) / 64 * 64;

  // pointers and counts per context
  reg     [CTX_N*PTR_W-1:0] read_ptr_reg;
  reg     [CTX_N*PTR_W-1:0] read_ptr_next;
  reg     [CTX_N*PTR_W-1:0] write_ptr_reg;
  reg     [CTX_N*PTR_W-1:0] write_ptr_next;
  reg     [CTX_N*CNT_W-1:0] count_reg;
  reg     [CTX_N*CNT_W-1:0] count_next;
  reg     [      CTX_N-1:0] room_reg;
  reg     [      CTX_N-1:0] room_next;

  // the head and the entry behind it are kept in registers, so that select sees no read
  // mux and a pop in every cycle finds its next head without waiting for the macro
  reg     [CTX_N*WIDTH-1:0] head_reg;
  reg     [CTX_N*WIDTH-1:0] head_next;
  reg     [CTX_N*WIDTH-1:0] second_reg;
  reg     [CTX_N*WIDTH-1:0] second_next;
  reg     [      CTX_N-1:0] second_valid_reg;
  reg     [      CTX_N-1:0] second_valid_next;

  // every entry is also written to the macro, and a pop from three or more entries reads
  // the one two behind the head, which arrives as the new second entry in the next cycle
  reg                       fetch;
  reg     [      CTX_W-1:0] fetch_ctx;
  reg     [      ROW_W-1:0] fetch_row;
  reg                       fetch_valid_reg;
  reg     [      CTX_W-1:0] fetch_ctx_reg;
  reg                       store;
  reg     [      ROW_W-1:0] store_row;
  // the pad bits above an entry are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      RAM_W-1:0] fetch_data;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [      PTR_W-1:0] read_ptr;
  reg     [      PTR_W-1:0] write_ptr;
  reg     [      CNT_W-1:0] held;
  reg                       take;
  reg                       give;
  reg                       arrive;
  reg     [      WIDTH-1:0] second_entry;
  integer                   ctx;

  always @* begin
    fetch        = 1'b0;
    fetch_ctx    = {CTX_W{1'b0}};
    fetch_row    = {ROW_W{1'b0}};
    store        = 1'b0;
    store_row    = {ROW_W{1'b0}};
    read_ptr     = {PTR_W{1'b0}};
    write_ptr    = {PTR_W{1'b0}};
    held         = {CNT_W{1'b0}};
    take         = 1'b0;
    give         = 1'b0;
    arrive       = 1'b0;
    second_entry = {WIDTH{1'b0}};

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      read_ptr = read_ptr_reg[ctx*PTR_W+:PTR_W];
      write_ptr = write_ptr_reg[ctx*PTR_W+:PTR_W];
      held = count_reg[ctx*CNT_W+:CNT_W];
      take = push[ctx] & ~clear[ctx];
      give = pop[ctx] & (held != {CNT_W{1'b0}});
      arrive = fetch_valid_reg & (fetch_ctx_reg == ctx[CTX_W-1:0]);
      second_entry = second_valid_reg[ctx] ? second_reg[ctx*WIDTH+:WIDTH] : fetch_data[WIDTH-1:0];

      // the entry that a pop, or a push into the empty queue, makes the head
      follow_entry[ctx*WIDTH+:WIDTH] = (held > ONE) ? second_entry : push_entry;

      read_ptr_next[ctx*PTR_W+:PTR_W] = read_ptr;
      write_ptr_next[ctx*PTR_W+:PTR_W] = write_ptr;
      count_next[ctx*CNT_W+:CNT_W] = held;
      head_next[ctx*WIDTH+:WIDTH] = head_reg[ctx*WIDTH+:WIDTH];
      second_next[ctx*WIDTH+:WIDTH] = second_reg[ctx*WIDTH+:WIDTH];
      second_valid_next[ctx] = second_valid_reg[ctx];

      if (clear[ctx]) begin
        read_ptr_next[ctx*PTR_W+:PTR_W] = {PTR_W{1'b0}};
        write_ptr_next[ctx*PTR_W+:PTR_W] = {PTR_W{1'b0}};
        count_next[ctx*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        second_valid_next[ctx] = 1'b0;
      end else begin
        if (take) begin
          write_ptr_next[ctx*PTR_W+:PTR_W] = write_ptr + PTR_ONE;
          store = 1'b1;
          store_row = {ctx[CTX_W-1:0], write_ptr};
        end
        if (give) begin
          read_ptr_next[ctx*PTR_W+:PTR_W] = read_ptr + PTR_ONE;
        end
        count_next[ctx*CNT_W+:CNT_W] = held + {{(CNT_W - 1) {1'b0}}, take} -
            {{(CNT_W - 1) {1'b0}}, give};

        // refill the head from the second entry or straight from the push, and the second
        // entry from the push or the macro
        if (give) begin
          head_next[ctx*WIDTH+:WIDTH] = (held > ONE) ? second_entry : push_entry;
          second_next[ctx*WIDTH+:WIDTH] = push_entry;
          second_valid_next[ctx] = (held == TWO) & take;
          if (held > TWO) begin
            fetch = 1'b1;
            fetch_ctx = ctx[CTX_W-1:0];
            fetch_row = {ctx[CTX_W-1:0], read_ptr + PTR_TWO};
          end
        end else if (held == {CNT_W{1'b0}}) begin
          head_next[ctx*WIDTH+:WIDTH] = push_entry;
        end else if (arrive) begin
          second_next[ctx*WIDTH+:WIDTH] = fetch_data[WIDTH-1:0];
          second_valid_next[ctx] = 1'b1;
        end else if (held == ONE && take) begin
          second_next[ctx*WIDTH+:WIDTH] = push_entry;
          second_valid_next[ctx] = 1'b1;
        end
      end
      room_next[ctx] = count_next[ctx*CNT_W+:CNT_W] != FULL;
    end
  end

  jv_ram_1r1w #(
      .DEPTH(ROW_N),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(fetch_row),
      .rd_data(fetch_data),
      .wr_en  (store),
      .wr_addr(store_row),
      .wr_data({{(RAM_W - WIDTH) {1'b0}}, push_entry})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg     <= {(CTX_N * PTR_W) {1'b0}};
      write_ptr_reg    <= {(CTX_N * PTR_W) {1'b0}};
      count_reg        <= {(CTX_N * CNT_W) {1'b0}};
      room_reg         <= {CTX_N{1'b1}};
      second_valid_reg <= {CTX_N{1'b0}};
      fetch_valid_reg  <= 1'b0;
      fetch_ctx_reg    <= {CTX_W{1'b0}};
    end else begin
      read_ptr_reg     <= read_ptr_next;
      write_ptr_reg    <= write_ptr_next;
      count_reg        <= count_next;
      room_reg         <= room_next;
      second_valid_reg <= second_valid_next;
      fetch_valid_reg  <= fetch;
      fetch_ctx_reg    <= fetch_ctx;
    end
  end

  always @(posedge clk) begin
    head_reg   <= head_next;
    second_reg <= second_next;
  end

  genvar gctx;
  generate
    for (gctx = 0; gctx < CTX_N; gctx = gctx + 1) begin : g_ctx
      assign head_valid[gctx] = count_reg[gctx*CNT_W+:CNT_W] != {CNT_W{1'b0}};
    end
  endgenerate

  assign head_entry = head_reg;
  assign room       = room_reg;
  assign count      = count_reg;

endmodule
