`include "jv_defs.vh"

module jv_rename_free #(
    parameter COUNT_W = `JV_FREE_W
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [             `JV_PREG_N-1:0] take_vec,
    input  wire [                        1:0] take_count,
    input  wire [             `JV_PREG_N-1:0] return_vec,
    input  wire [                COUNT_W-1:0] return_count,
    output wire [             `JV_PREG_N-1:0] free_vec,
    output wire [                COUNT_W-1:0] free_count,
    output reg  [  `JV_BANK_N*`JV_PREG_W-1:0] single_pd,
    output reg  [`JV_BANK_N/2*`JV_PREG_W-1:0] pair_pd0,
    output reg  [`JV_BANK_N/2*`JV_PREG_W-1:0] pair_pd1
);

  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam ROW_N = `JV_ROW_N;
  localparam ROW_W = `JV_ROW_W;
  localparam PAIR_N = BANK_N / 2;
  localparam FIRST_SPARE_ROW = `JV_CTX_N * `JV_AREG_N / BANK_N;
  localparam [ROW_N-1:0] BANK_RESET = {ROW_N{1'b1}} << FIRST_SPARE_ROW;
  localparam SPARE_N = `JV_FREE_N;
  localparam [COUNT_W-1:0] COUNT_RESET = SPARE_N[COUNT_W-1:0];
  localparam GROUP_SIZE = 8;
  localparam INDEX_W = 3;
  localparam GROUP_N = (ROW_N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam GROUP_W = ROW_W - INDEX_W;
  localparam SCAN_W = GROUP_N * GROUP_SIZE;

  // one vector of ROW_N bits per bank, bit ROW_N*bank+row
  reg     [      PREG_N-1:0] free_reg;
  reg     [      PREG_N-1:0] free_next;
  reg     [     COUNT_W-1:0] count_reg;
  reg     [     COUNT_W-1:0] count_next;

  wire    [      PREG_N-1:0] take_banked;
  wire    [      PREG_N-1:0] return_banked;

  reg     [      BANK_N-1:0] bank_any;
  reg     [      BANK_N-1:0] bank_two;
  reg     [BANK_N*ROW_W-1:0] bank_low;
  reg     [BANK_N*ROW_W-1:0] bank_high;
  reg     [      BANK_W-1:0] first_bank;
  reg     [      BANK_N-1:0] pair_left;
  reg     [      BANK_W-1:0] pair_bank0;
  reg     [      BANK_W-1:0] pair_bank1;
  reg     [      BANK_W-1:0] single_bank;
  reg     [      BANK_W-1:0] pair_first;
  reg     [       ROW_W-1:0] pair_row1;

  integer                    summary_bank;
  integer                    first_index;
  integer                    single_index;
  integer                    pair;
  integer                    pair_scan;
  integer                    reset_bank;
  reg     [      BANK_W-1:0] even_bank;
  reg     [      BANK_W-1:0] odd_bank;

  // any, at least two, lowest and highest free row of one bank, in two levels of eight rows
  function automatic [2*ROW_W+1:0] scan_rows;
    input [ROW_N-1:0] rows;
    reg [SCAN_W-1:0] padded;
    reg [GROUP_N-1:0] group_any;
    reg [GROUP_N-1:0] group_two;
    reg [GROUP_N*INDEX_W-1:0] group_low;
    reg [GROUP_N*INDEX_W-1:0] group_high;
    reg [GROUP_SIZE-1:0] group_rows;
    reg [GROUP_W-1:0] low_group;
    reg [GROUP_W-1:0] high_group;
    reg seen;
    reg two_groups;
    integer group;
    integer bit_index;
    begin
      padded = {SCAN_W{1'b0}};
      padded[ROW_N-1:0] = rows;
      for (group = 0; group < GROUP_N; group = group + 1) begin
        group_rows = padded[GROUP_SIZE*group+:GROUP_SIZE];
        group_any[group] = |group_rows;
        group_two[group] = 1'b0;
        group_low[INDEX_W*group+:INDEX_W] = {INDEX_W{1'b0}};
        group_high[INDEX_W*group+:INDEX_W] = {INDEX_W{1'b0}};
        seen = 1'b0;
        for (bit_index = 0; bit_index < GROUP_SIZE; bit_index = bit_index + 1) begin
          group_two[group] = group_two[group] | (seen & group_rows[bit_index]);
          seen = seen | group_rows[bit_index];
          if (group_rows[bit_index]) group_high[INDEX_W*group+:INDEX_W] = bit_index[INDEX_W-1:0];
        end
        for (bit_index = GROUP_SIZE - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (group_rows[bit_index]) group_low[INDEX_W*group+:INDEX_W] = bit_index[INDEX_W-1:0];
        end
      end

      low_group  = {GROUP_W{1'b0}};
      high_group = {GROUP_W{1'b0}};
      for (group = GROUP_N - 1; group >= 0; group = group - 1) begin
        if (group_any[group]) low_group = group[GROUP_W-1:0];
      end
      for (group = 0; group < GROUP_N; group = group + 1) begin
        if (group_any[group]) high_group = group[GROUP_W-1:0];
      end

      two_groups = 1'b0;
      seen = 1'b0;
      for (group = 0; group < GROUP_N; group = group + 1) begin
        two_groups = two_groups | (seen & group_any[group]);
        seen = seen | group_any[group];
      end

      scan_rows = {
        |group_any,
        (|group_two) | two_groups,
        low_group,
        group_low[INDEX_W*low_group+:INDEX_W],
        high_group,
        group_high[INDEX_W*high_group+:INDEX_W]
      };
    end
  endfunction

  // physical order to bank order
  genvar bank_index;
  genvar row_index;
  generate
    for (bank_index = 0; bank_index < BANK_N; bank_index = bank_index + 1) begin : g_bank
      for (row_index = 0; row_index < ROW_N; row_index = row_index + 1) begin : g_row
        assign take_banked[ROW_N*bank_index+row_index] = take_vec[BANK_N*row_index+bank_index];
        assign return_banked[ROW_N*bank_index+row_index] = return_vec[BANK_N*row_index+bank_index];
        assign free_vec[BANK_N*row_index+bank_index] = free_reg[ROW_N*bank_index+row_index];
      end
    end
  endgenerate

  assign free_count = count_reg;

  // bank summaries
  always @* begin
    for (summary_bank = 0; summary_bank < BANK_N; summary_bank = summary_bank + 1) begin
      {bank_any[summary_bank], bank_two[summary_bank], bank_low[ROW_W*summary_bank+:ROW_W],
       bank_high[ROW_W*summary_bank+:ROW_W]} = scan_rows(free_reg[ROW_N*summary_bank+:ROW_N]);
    end
  end

  always @* begin
    first_bank = {BANK_W{1'b0}};
    for (first_index = BANK_N - 1; first_index >= 0; first_index = first_index - 1) begin
      if (bank_any[first_index]) first_bank = first_index[BANK_W-1:0];
    end
  end

  // one register, preferred bank first
  always @* begin
    for (single_index = 0; single_index < BANK_N; single_index = single_index + 1) begin
      single_bank = bank_any[single_index] ? single_index[BANK_W-1:0] : first_bank;
      single_pd[PREG_W*single_index+:PREG_W] = {bank_low[ROW_W*single_bank+:ROW_W], single_bank};
    end
  end

  // two registers for an even base and its odd neighbour
  always @* begin
    for (pair = 0; pair < PAIR_N; pair = pair + 1) begin
      even_bank  = {pair[BANK_W-2:0], 1'b0};
      odd_bank   = {pair[BANK_W-2:0], 1'b1};
      pair_bank0 = bank_any[even_bank] ? even_bank : first_bank;

      for (pair_scan = 0; pair_scan < BANK_N; pair_scan = pair_scan + 1) begin
        pair_left[pair_scan] = (pair_scan[BANK_W-1:0] == pair_bank0) ? bank_two[pair_scan] :
            bank_any[pair_scan];
      end

      pair_first = {BANK_W{1'b0}};
      for (pair_scan = BANK_N - 1; pair_scan >= 0; pair_scan = pair_scan - 1) begin
        if (pair_left[pair_scan]) pair_first = pair_scan[BANK_W-1:0];
      end
      pair_bank1 = pair_left[odd_bank] ? odd_bank : pair_first;

      // both from one bank: the base takes the lowest row and its neighbour the highest
      pair_row1 = (pair_bank1 == pair_bank0) ? bank_high[ROW_W*pair_bank1+:ROW_W] :
          bank_low[ROW_W*pair_bank1+:ROW_W];

      pair_pd0[PREG_W*pair+:PREG_W] = {bank_low[ROW_W*pair_bank0+:ROW_W], pair_bank0};
      pair_pd1[PREG_W*pair+:PREG_W] = {pair_row1, pair_bank1};
    end
  end

  // returns merge with the take
  always @* begin
    free_next  = (free_reg & ~take_banked) | return_banked;
    count_next = count_reg - {{(COUNT_W - 2) {1'b0}}, take_count} + return_count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (reset_bank = 0; reset_bank < BANK_N; reset_bank = reset_bank + 1) begin
        free_reg[ROW_N*reset_bank+:ROW_N] <= BANK_RESET;
      end
      count_reg <= COUNT_RESET;
    end else begin
      free_reg  <= free_next;
      count_reg <= count_next;
    end
  end

endmodule
