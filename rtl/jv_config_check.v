`include "jv_defs.vh"

module jv_config_check;

  localparam CTX_N = `JV_CTX_N;
  localparam AREG_N = `JV_AREG_N;
  localparam PREG_N = `JV_PREG_N;
  localparam BANK_N = `JV_BANK_N;
  localparam ROB_N = `JV_ROB_N;
  localparam IQ_DEPTH = `JV_IQ_DEPTH;
  localparam IQ_AFULL_FREE = `JV_IQ_AFULL_FREE;
  localparam UQ_DEPTH = `JV_UQ_DEPTH;
  localparam LANE_N = `JV_LANE_N;
  localparam LAND_DEPTH = `JV_LAND_DEPTH;
  localparam RESERVE = `JV_RESERVE;
  localparam ROWS_MAX = 64;
  localparam LANES_MIN = 4;
  localparam STATUS_CTX_MAX = 4;
  localparam BANKS_MIN = 4;
  localparam PAIR_REGS = 2;

  // the free list scans a bank in groups of eight rows and needs at least two groups
  localparam ROWS_MIN = 9;

  // an illegal count instantiates a module that does not exist and whose name states the rule,
  // because every tool stops at elaboration on it with that name in its message
  generate
    // contexts
    if (CTX_N < 1 || (CTX_N & (CTX_N - 1)) != 0) begin : g_contexts
      jv_config_error_contexts_not_a_power_of_two u_error ();
    end
    if (CTX_N > STATUS_CTX_MAX) begin : g_status
      jv_config_error_more_than_four_contexts_in_status u_error ();
    end

    // architectural registers
    if (AREG_N < 1 || (AREG_N & (AREG_N - 1)) != 0) begin : g_areg
      jv_config_error_architectural_registers_not_a_power_of_two u_error ();
    end
    if (AREG_N < BANK_N) begin : g_areg_banks
      jv_config_error_fewer_architectural_registers_than_banks u_error ();
    end

    // register file
    if (BANK_N < 1 || (BANK_N & (BANK_N - 1)) != 0) begin : g_bank_count
      jv_config_error_banks_not_a_power_of_two u_error ();
    end
    if (BANK_N < BANKS_MIN) begin : g_bank_pairs
      jv_config_error_fewer_than_four_banks u_error ();
    end
    if (BANK_N < 1 || PREG_N % BANK_N != 0) begin : g_banks
      jv_config_error_physical_registers_not_a_multiple_of_banks u_error ();
    end
    if (BANK_N >= 1 && PREG_N / BANK_N > ROWS_MAX) begin : g_bank_rows
      jv_config_error_bank_over_64_rows u_error ();
    end
    if (BANK_N >= 1 && PREG_N / BANK_N < ROWS_MIN) begin : g_bank_scan
      jv_config_error_bank_under_9_rows u_error ();
    end
    if (LANE_N < LANES_MIN) begin : g_lanes
      jv_config_error_fewer_than_four_lanes u_error ();
    end

    // free list
    if (RESERVE < PAIR_REGS) begin : g_reserve
      jv_config_error_reserve_below_two_registers u_error ();
    end
    if (PREG_N < CTX_N * (AREG_N + RESERVE)) begin : g_free
      jv_config_error_physical_registers_below_mapped_and_reserved u_error ();
    end

    // depths whose pointers wrap at a power of two
    if (ROB_N < 1 || (ROB_N & (ROB_N - 1)) != 0) begin : g_rob
      jv_config_error_reorder_depth_not_a_power_of_two u_error ();
    end
    if (IQ_DEPTH < 1 || (IQ_DEPTH & (IQ_DEPTH - 1)) != 0) begin : g_issue_queue
      jv_config_error_issue_queue_depth_not_a_power_of_two u_error ();
    end
    if (UQ_DEPTH < 1 || (UQ_DEPTH & (UQ_DEPTH - 1)) != 0) begin : g_unit_queue
      jv_config_error_unit_queue_depth_not_a_power_of_two u_error ();
    end
    if (LAND_DEPTH < 1 || (LAND_DEPTH & (LAND_DEPTH - 1)) != 0) begin : g_landing
      jv_config_error_landing_depth_not_a_power_of_two u_error ();
    end
    if (CTX_N * LAND_DEPTH > ROWS_MAX) begin : g_landing_rows
      jv_config_error_landing_ram_over_64_rows u_error ();
    end

    // almost-full threshold
    if (IQ_AFULL_FREE < 0 || IQ_AFULL_FREE >= IQ_DEPTH) begin : g_issue_afull
      jv_config_error_almost_full_free_not_below_issue_depth u_error ();
    end
  endgenerate

endmodule
