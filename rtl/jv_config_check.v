`include "jv_defs.vh"

module jv_config_check;

  localparam CTX_N = `JV_CTX_N;
  localparam PREG_N = `JV_PREG_N;
  localparam BANK_N = `JV_BANK_N;
  localparam ROB_N = `JV_ROB_N;
  localparam IQ_DEPTH = `JV_IQ_DEPTH;
  localparam UQ_DEPTH = `JV_UQ_DEPTH;
  localparam LANE_N = `JV_LANE_N;
  localparam LAND_DEPTH = `JV_LAND_DEPTH;
  localparam ROWS_MAX = 64;
  localparam LANES_MIN = 4;
  localparam STATUS_CTX_MAX = 4;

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

    // register file
    if (BANK_N < 1 || PREG_N % BANK_N != 0) begin : g_banks
      jv_config_error_physical_registers_not_a_multiple_of_banks u_error ();
    end
    if (BANK_N >= 1 && PREG_N / BANK_N > ROWS_MAX) begin : g_bank_rows
      jv_config_error_bank_over_64_rows u_error ();
    end
    if (LANE_N < LANES_MIN) begin : g_lanes
      jv_config_error_fewer_than_four_lanes u_error ();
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
  endgenerate

endmodule
