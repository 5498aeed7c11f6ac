`include "jv_defs.vh"

module jv_sched_wbuf (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `JV_CTX_N-1:0] flush,
    input  wire [            `JV_PORT_N-1:0] insert,
    input  wire [             `JV_CTX_W-1:0] insert_ctx,
    input  wire [             `JV_ROW_W-1:0] insert_row,
    input  wire [ `JV_PORT_N*`JV_HALF_W-1:0] insert_data,
    input  wire [            `JV_BANK_N-1:0] fma_next_bank,
    input  wire [            `JV_PORT_N-1:0] direct_next,
    input  wire [            `JV_PORT_N-1:0] block_port,
    output wire [            `JV_PORT_N-1:0] drain,
    output wire [            `JV_PORT_N-1:0] book_next,
    output wire [  `JV_PORT_N*`JV_ROW_W-1:0] drain_row,
    output wire [ `JV_PORT_N*`JV_HALF_W-1:0] drain_data,
    output wire [          2*`JV_PORT_N-1:0] count,
    output wire [          2*`JV_PORT_N-1:0] entry_valid,
    output wire [2*`JV_PORT_N*`JV_CTX_W-1:0] entry_ctx,
    output wire [            `JV_PORT_N-1:0] aged,
    output wire [             `JV_CTX_N-1:0] cvt_pending
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam HALF_W = `JV_HALF_W;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] AGED_WAIT = 3;

  // results still owed after each port's next cycle
  wire [PORT_N*CTX_N-1:0] owed_next;
  reg  [       CTX_N-1:0] pending_reg;
  reg  [       CTX_N-1:0] pending_next;

  genvar gport;
  generate
    for (gport = 0; gport < PORT_N; gport = gport + 1) begin : g_port
      // entry 0 is the older one
      reg     [         1:0] valid_reg;
      reg     [         1:0] valid_next;
      reg     [ 2*CTX_W-1:0] ctx_reg;
      reg     [ 2*CTX_W-1:0] ctx_next;
      reg     [ 2*ROW_W-1:0] row_reg;
      reg     [ 2*ROW_W-1:0] row_next;
      reg     [2*HALF_W-1:0] data_reg;
      reg     [2*HALF_W-1:0] data_next;
      reg                    drain_slot_reg;
      reg                    drain_slot_next;
      reg     [  WAIT_W-1:0] wait_reg;
      reg     [  WAIT_W-1:0] wait_next;
      reg     [  WAIT_W-1:0] young_wait_reg;
      reg     [  WAIT_W-1:0] young_wait_next;
      reg     [   CTX_N-1:0] owed;
      reg                    book;

      wire                   drain_now = drain_slot_reg & valid_reg[0] & ~flush[ctx_reg[0+:CTX_W]];
      wire                   keep_old = valid_reg[0] & ~drain_now & ~flush[ctx_reg[0+:CTX_W]];
      wire                   keep_young = valid_reg[1] & ~flush[ctx_reg[CTX_W+:CTX_W]];

      integer                ctx;

      // close the gap left by a drain or a flush, then append the new result, with each
      // data bit an and-or of one-hot sources
      wire                   young_moves = ~keep_old & keep_young;
      wire                   insert_old = ~keep_old & ~keep_young & insert[gport];
      wire                   insert_young = insert[gport] & (keep_old ^ keep_young);
      wire                   old_holds = ~young_moves & ~insert_old;
      wire    [  HALF_W-1:0] insert_half = insert_data[gport*HALF_W+:HALF_W];

      always @* begin
        valid_next = {(keep_old & keep_young) | insert_young, keep_old | young_moves | insert_old};
        ctx_next   = ctx_reg;
        row_next   = row_reg;
        if (young_moves) begin
          ctx_next[0+:CTX_W] = ctx_reg[CTX_W+:CTX_W];
          row_next[0+:ROW_W] = row_reg[ROW_W+:ROW_W];
        end else if (insert_old) begin
          ctx_next[0+:CTX_W] = insert_ctx;
          row_next[0+:ROW_W] = insert_row;
        end
        if (insert_young) begin
          ctx_next[CTX_W+:CTX_W] = insert_ctx;
          row_next[ROW_W+:ROW_W] = insert_row;
        end
        data_next[0+:HALF_W] = ({HALF_W{old_holds}} & data_reg[0+:HALF_W]) |
            ({HALF_W{young_moves}} & data_reg[HALF_W+:HALF_W]) |
            ({HALF_W{insert_old}} & insert_half);
        data_next[HALF_W+:HALF_W] = insert_young ? insert_half : data_reg[HALF_W+:HALF_W];

        // the next cycle's slot is known now, so the drain is booked a cycle ahead
        drain_slot_next = valid_next[0] & ~fma_next_bank[gport>>1] & ~direct_next[gport] &
                          ~block_port[gport];

        // a result inserted now would drain in the next cycle
        book = ~keep_old & ~keep_young & ~fma_next_bank[gport>>1] & ~direct_next[gport] &
               ~block_port[gport];

        // cycles each entry has waited since it entered, up to the aged count
        if (keep_old) begin
          wait_next = (wait_reg == AGED_WAIT) ? wait_reg : wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
        end else if (young_moves) begin
          wait_next = (young_wait_reg == AGED_WAIT) ? young_wait_reg :
                                                      young_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
        end else begin
          wait_next = {WAIT_W{1'b0}};
        end
        if (keep_old && keep_young) begin
          young_wait_next = (young_wait_reg == AGED_WAIT) ? young_wait_reg :
                                                            young_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
        end else begin
          young_wait_next = {WAIT_W{1'b0}};
        end

        for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
          owed[ctx] = (valid_next[0] & ~drain_slot_next & (ctx_next[0+:CTX_W] == ctx[CTX_W-1:0])) |
                      (valid_next[1] & (ctx_next[CTX_W+:CTX_W] == ctx[CTX_W-1:0]));
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg      <= 2'b00;
          ctx_reg        <= {(2 * CTX_W) {1'b0}};
          drain_slot_reg <= 1'b0;
          wait_reg       <= {WAIT_W{1'b0}};
          young_wait_reg <= {WAIT_W{1'b0}};
        end else begin
          valid_reg      <= valid_next;
          ctx_reg        <= ctx_next;
          drain_slot_reg <= drain_slot_next;
          wait_reg       <= wait_next;
          young_wait_reg <= young_wait_next;
        end
      end

      always @(posedge clk) begin
        row_reg  <= row_next;
        data_reg <= data_next;
      end

      assign owed_next[gport*CTX_N+:CTX_N]     = owed;
      assign drain[gport]                      = drain_now;
      assign book_next[gport]                  = book;
      assign aged[gport]                       = wait_reg == AGED_WAIT;
      assign drain_row[gport*ROW_W+:ROW_W]     = row_reg[0+:ROW_W];
      assign drain_data[gport*HALF_W+:HALF_W]  = data_reg[0+:HALF_W];
      assign count[gport*2+:2]                 = {valid_reg[1], valid_reg[0] ^ valid_reg[1]};
      assign entry_valid[gport*2+:2]           = valid_reg;
      assign entry_ctx[gport*2*CTX_W+:2*CTX_W] = ctx_reg;
    end
  endgenerate

  // a result written this cycle no longer holds back its context's commit
  integer port;

  always @* begin
    pending_next = {CTX_N{1'b0}};
    for (port = 0; port < PORT_N; port = port + 1) begin
      pending_next = pending_next | owed_next[port*CTX_N+:CTX_N];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {CTX_N{1'b0}};
    end else begin
      pending_reg <= pending_next;
    end
  end

  assign cvt_pending = pending_reg;

endmodule
