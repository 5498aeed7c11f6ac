`include "jv_defs.vh"

module jv_sched_wbuf (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `JV_PORT_N-1:0] insert,
    input  wire [             `JV_ROW_W-1:0] insert_row,
    input  wire [ `JV_PORT_N*`JV_HALF_W-1:0] insert_data,
    input  wire [            `JV_BANK_N-1:0] fma_next_bank,
    input  wire [            `JV_PORT_N-1:0] direct_next,
    input  wire [            `JV_PORT_N-1:0] block_port,
    input  wire [            `JV_PREG_N-1:0] free_return,
    input  wire [            `JV_PORT_N-1:0] read_en,
    input  wire [  `JV_PORT_N*`JV_ROW_W-1:0] read_row,
    output wire [            `JV_PORT_N-1:0] read_hit,
    output wire [ `JV_PORT_N*`JV_HALF_W-1:0] read_data,
    output wire [            `JV_PORT_N-1:0] booked,
    output wire [            `JV_PORT_N-1:0] drain,
    output wire [  `JV_PORT_N*`JV_ROW_W-1:0] drain_row,
    output wire [ `JV_PORT_N*`JV_HALF_W-1:0] drain_data,
    output wire [          2*`JV_PORT_N-1:0] count,
    output wire [          2*`JV_PORT_N-1:0] entry_valid,
    output wire [2*`JV_PORT_N*`JV_ROW_W-1:0] entry_row,
    output wire [            `JV_PORT_N-1:0] aged
);

  localparam PREG_N = `JV_PREG_N;
  localparam BANK_N = `JV_BANK_N;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_N = `JV_ROW_N;
  localparam ROW_W = `JV_ROW_W;
  localparam HALF_W = `JV_HALF_W;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] AGED_WAIT = 3;

  // registers returned to the free list in the cycle before. rename can take such a register
  // again in this cycle at the earliest, and its next owner writes it later still, so its
  // entry is dropped now
  reg [PREG_N-1:0] returned_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      returned_reg <= {PREG_N{1'b0}};
    end else begin
      returned_reg <= free_return;
    end
  end

  genvar gport;
  generate
    for (gport = 0; gport < PORT_N; gport = gport + 1) begin : g_port
      // entry 0 is the older one
      reg     [           1:0] valid_reg;
      reg     [           1:0] valid_next;
      reg     [   2*ROW_W-1:0] row_reg;
      reg     [   2*ROW_W-1:0] row_next;
      reg     [  2*HALF_W-1:0] data_reg;
      reg     [  2*HALF_W-1:0] data_next;
      reg                      drain_slot_reg;
      reg                      drain_slot_next;
      reg     [    WAIT_W-1:0] wait_reg;
      reg     [    WAIT_W-1:0] wait_next;
      reg     [    WAIT_W-1:0] young_wait_reg;
      reg     [    WAIT_W-1:0] young_wait_next;
      reg                      hit_reg;
      reg     [    HALF_W-1:0] hit_data_reg;

      // returns of this bank's registers, by row
      reg     [(1<<ROW_W)-1:0] bank_returned;
      integer                  row;

      always @* begin
        bank_returned = {(1 << ROW_W) {1'b0}};
        for (row = 0; row < ROW_N; row = row + 1) begin
          bank_returned[row] = returned_reg[row*BANK_N+(gport>>1)];
        end
      end

      wire drop_old = valid_reg[0] & bank_returned[row_reg[0+:ROW_W]];
      wire drop_young = valid_reg[1] & bank_returned[row_reg[ROW_W+:ROW_W]];
      wire keep_old = valid_reg[0] & ~drain_slot_reg & ~drop_old;
      wire keep_young = valid_reg[1] & ~drop_young;

      // close the gap left by a drain or a drop, then append the new result, with each data
      // bit an and-or of one-hot sources
      wire young_moves = ~keep_old & keep_young;
      wire insert_old = ~keep_old & ~keep_young & insert[gport];
      wire insert_young = insert[gport] & (keep_old ^ keep_young);
      wire old_holds = ~young_moves & ~insert_old;
      wire [HALF_W-1:0] insert_half = insert_data[gport*HALF_W+:HALF_W];

      always @* begin
        valid_next = {(keep_old & keep_young) | insert_young, keep_old | young_moves | insert_old};
        row_next   = row_reg;
        if (young_moves) begin
          row_next[0+:ROW_W] = row_reg[ROW_W+:ROW_W];
        end else if (insert_old) begin
          row_next[0+:ROW_W] = insert_row;
        end
        if (insert_young) begin
          row_next[ROW_W+:ROW_W] = insert_row;
        end
        data_next[0+:HALF_W] = ({HALF_W{old_holds}} & data_reg[0+:HALF_W]) |
            ({HALF_W{young_moves}} & data_reg[HALF_W+:HALF_W]) |
            ({HALF_W{insert_old}} & insert_half);
        data_next[HALF_W+:HALF_W] = insert_young ? insert_half : data_reg[HALF_W+:HALF_W];

        // the next cycle's slot is known now, so the drain is booked a cycle ahead
        drain_slot_next = valid_next[0] & ~fma_next_bank[gport>>1] & ~direct_next[gport] &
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
      end

      // read-through: a read of a held register takes the entry's data in the next cycle,
      // also when the entry drains in the read cycle
      wire [ROW_W-1:0] port_read_row = read_row[gport*ROW_W+:ROW_W];
      wire hit_old = read_en[gport] & valid_reg[0] & ~drop_old &
                     (row_reg[0+:ROW_W] == port_read_row);
      wire hit_young = read_en[gport] & valid_reg[1] & ~drop_young &
                       (row_reg[ROW_W+:ROW_W] == port_read_row);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg      <= 2'b00;
          drain_slot_reg <= 1'b0;
          wait_reg       <= {WAIT_W{1'b0}};
          young_wait_reg <= {WAIT_W{1'b0}};
          hit_reg        <= 1'b0;
        end else begin
          valid_reg      <= valid_next;
          drain_slot_reg <= drain_slot_next;
          wait_reg       <= wait_next;
          young_wait_reg <= young_wait_next;
          hit_reg        <= hit_old | hit_young;
        end
      end

      always @(posedge clk) begin
        row_reg <= row_next;
        data_reg <= data_next;
        hit_data_reg <= ({HALF_W{hit_old}} & data_reg[0+:HALF_W]) |
            ({HALF_W{hit_young}} & data_reg[HALF_W+:HALF_W]);
      end

      assign booked[gport]                     = drain_slot_reg;
      assign drain[gport]                      = drain_slot_reg & ~drop_old;
      assign aged[gport]                       = wait_reg == AGED_WAIT;
      assign drain_row[gport*ROW_W+:ROW_W]     = row_reg[0+:ROW_W];
      assign drain_data[gport*HALF_W+:HALF_W]  = data_reg[0+:HALF_W];
      assign count[gport*2+:2]                 = {valid_reg[1], valid_reg[0] ^ valid_reg[1]};
      assign entry_valid[gport*2+:2]           = valid_reg;
      assign entry_row[gport*2*ROW_W+:2*ROW_W] = row_reg;
      assign read_hit[gport]                   = hit_reg;
      assign read_data[gport*HALF_W+:HALF_W]   = hit_data_reg;
    end
  endgenerate

endmodule
