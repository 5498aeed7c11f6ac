`timescale 1ns / 1ps

`include "jv_defs.vh"

module jv_top_reset_tb;

  localparam CTX_N = `JV_CTX_N;
  localparam RESET_CYCLES = 4;
  localparam IDLE_CYCLES = 16;
  localparam [`JV_APB_ADDR_W-1:0] ID_ADDR = `JV_REG_ID;
  localparam [`JV_APB_ADDR_W-1:0] STATUS_ADDR = `JV_REG_STATUS;
  localparam [`JV_APB_ADDR_W-1:0] ERROR_ADDR = `JV_REG_CTX_BASE + {6'd0, `JV_REG_ERROR};
  localparam [`JV_APB_ADDR_W-1:0] CTX_STRIDE = `JV_REG_CTX_STRIDE;
  localparam [31:0] BLOCK_ID = `JV_BLOCK_ID;
  localparam [31:0] STATUS_RESET = 32'h000000f0;
  localparam READ_N = 2 + CTX_N;

  reg                          clk;
  reg                          rst_n;
  reg  [            CTX_N-1:0] issue_wr_en;
  reg  [   CTX_N*`JV_OP_W-1:0] issue_op;
  wire [            CTX_N-1:0] issue_afull;
  wire [ CTX_N*`JV_MARK_W-1:0] issue_mark;
  wire [            CTX_N-1:0] trap_valid;
  wire [CTX_N*`JV_CAUSE_W-1:0] trap_cause;
  wire [  CTX_N*`JV_TAG_W-1:0] trap_tag;
  wire [ CTX_N*`JV_ELEM_W-1:0] trap_element;
  wire [ CTX_N*`JV_FLAG_W-1:0] trap_flags;
  reg  [            CTX_N-1:0] trap_ack;
  wire [            CTX_N-1:0] retire_valid;
  wire [  CTX_N*`JV_TAG_W-1:0] retire_tag;
  wire [ CTX_N*`JV_FLAG_W-1:0] retire_flags;
  wire [            CTX_N-1:0] retire_store;
  reg                          s_axis_load_tvalid;
  wire                         s_axis_load_tready;
  reg  [       `JV_HALF_W-1:0] s_axis_load_tdata;
  reg  [        `JV_CTX_W-1:0] s_axis_load_tid;
  reg                          s_axis_load_tlast;
  reg  [       `JV_LANE_N-1:0] s_axis_load_tuser;
  wire                         m_axis_store_tvalid;
  reg                          m_axis_store_tready;
  wire                         m_axis_index_tvalid;
  reg                          m_axis_index_tready;
  reg  [            CTX_N-1:0] index_credit;
  reg                          s_axis_check_tvalid;
  wire                         s_axis_check_tready;
  reg  [      `JV_CHECK_W-1:0] s_axis_check_tdata;
  reg  [        `JV_CTX_W-1:0] s_axis_check_tid;
  // stream payloads are don't-care while tvalid is low
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       `JV_HALF_W-1:0] m_axis_store_tdata;
  wire [        `JV_CTX_W-1:0] m_axis_store_tid;
  wire                         m_axis_store_tlast;
  wire [       `JV_HALF_W-1:0] m_axis_index_tdata;
  wire [        `JV_CTX_W-1:0] m_axis_index_tid;
  wire                         m_axis_index_tlast;
  wire                         m_axis_index_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                          s_apb_psel;
  reg                          s_apb_penable;
  reg                          s_apb_pwrite;
  reg  [   `JV_APB_ADDR_W-1:0] s_apb_paddr;
  reg  [                 31:0] s_apb_pwdata;
  reg  [                  3:0] s_apb_pstrb;
  reg  [                  2:0] s_apb_pprot;
  wire [                 31:0] s_apb_prdata;
  wire                         s_apb_pready;
  wire                         s_apb_pslverr;

  jv_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .issue_wr_en        (issue_wr_en),
      .issue_op           (issue_op),
      .issue_afull        (issue_afull),
      .issue_mark         (issue_mark),
      .trap_valid         (trap_valid),
      .trap_cause         (trap_cause),
      .trap_tag           (trap_tag),
      .trap_element       (trap_element),
      .trap_flags         (trap_flags),
      .trap_ack           (trap_ack),
      .retire_valid       (retire_valid),
      .retire_tag         (retire_tag),
      .retire_flags       (retire_flags),
      .retire_store       (retire_store),
      .s_axis_load_tvalid (s_axis_load_tvalid),
      .s_axis_load_tready (s_axis_load_tready),
      .s_axis_load_tdata  (s_axis_load_tdata),
      .s_axis_load_tid    (s_axis_load_tid),
      .s_axis_load_tlast  (s_axis_load_tlast),
      .s_axis_load_tuser  (s_axis_load_tuser),
      .m_axis_store_tvalid(m_axis_store_tvalid),
      .m_axis_store_tready(m_axis_store_tready),
      .m_axis_store_tdata (m_axis_store_tdata),
      .m_axis_store_tid   (m_axis_store_tid),
      .m_axis_store_tlast (m_axis_store_tlast),
      .m_axis_index_tvalid(m_axis_index_tvalid),
      .m_axis_index_tready(m_axis_index_tready),
      .m_axis_index_tdata (m_axis_index_tdata),
      .m_axis_index_tid   (m_axis_index_tid),
      .m_axis_index_tlast (m_axis_index_tlast),
      .m_axis_index_tuser (m_axis_index_tuser),
      .index_credit       (index_credit),
      .s_axis_check_tvalid(s_axis_check_tvalid),
      .s_axis_check_tready(s_axis_check_tready),
      .s_axis_check_tdata (s_axis_check_tdata),
      .s_axis_check_tid   (s_axis_check_tid),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr)
  );

  // control outputs, one bit each, the trap and retire records, and the write cycle
  // mark, which is known in every cycle but meaningful only with issue_wr_en
  localparam CONTROL_W = 3 * CTX_N + 5;
  localparam RECORD_W = CTX_N * (`JV_CAUSE_W + 2 * `JV_TAG_W + `JV_ELEM_W + 2 * `JV_FLAG_W + 1);

  wire [CONTROL_W-1:0] control = {
    issue_afull,
    trap_valid,
    retire_valid,
    s_axis_load_tready,
    m_axis_store_tvalid,
    m_axis_index_tvalid,
    s_axis_check_tready,
    s_apb_pready
  };
  wire [RECORD_W-1:0] records = {
    trap_cause, trap_tag, trap_element, trap_flags, retire_tag, retire_flags, retire_store
  };

  integer errors;
  integer cycle;

  // every control bit must be 0 or 1 and match under mask, and records must be known
  task expect_outputs;
    input [CONTROL_W-1:0] expected;
    input [CONTROL_W-1:0] mask;
    input records_zero;
    begin
      if (^control === 1'bx || ^records === 1'bx || ^issue_mark === 1'bx) begin
        $display("FAIL cycle %0d: unknown control %b, records %h or mark %b", cycle, control,
                 records, issue_mark);
        errors = errors + 1;
      end else if ((control & mask) !== (expected & mask)) begin
        $display("FAIL cycle %0d: control %b, expected %b under mask %b", cycle, control, expected,
                 mask);
        errors = errors + 1;
      end else if (records_zero && records !== {RECORD_W{1'b0}}) begin
        $display("FAIL cycle %0d: trap and retire records %h, expected zero", cycle, records);
        errors = errors + 1;
      end
    end
  endtask

  // apb reads after reset: ID, STATUS, then ERROR of every context, which shows an
  // unknown stream input that reached the error bits
  reg     [`JV_APB_ADDR_W-1:0] read_addr  [0:READ_N-1];
  reg     [              31:0] read_value [0:READ_N-1];
  reg     [`JV_APB_ADDR_W-1:0] error_addr;
  integer                      read_index;

  initial begin
    read_addr[0]  = ID_ADDR;
    read_value[0] = BLOCK_ID;
    read_addr[1]  = STATUS_ADDR;
    read_value[1] = STATUS_RESET;
    error_addr    = ERROR_ADDR;
    for (read_index = 2; read_index < READ_N; read_index = read_index + 1) begin
      read_addr[read_index]  = error_addr;
      read_value[read_index] = 32'd0;
      error_addr             = error_addr + CTX_STRIDE;
    end
  end

  always #5 clk = ~clk;

  // the load-store unit holds its readies low in reset
  always @* begin
    m_axis_store_tready = rst_n;
    m_axis_index_tready = rst_n;
  end

  // inputs idle and known, state left at x
  initial begin
    clk                 = 1'b0;
    rst_n               = 1'b0;
    issue_wr_en         = {CTX_N{1'b0}};
    issue_op            = {(CTX_N * `JV_OP_W) {1'b0}};
    trap_ack            = {CTX_N{1'b0}};
    s_axis_load_tvalid  = 1'b0;
    s_axis_load_tdata   = {`JV_HALF_W{1'b0}};
    s_axis_load_tid     = {`JV_CTX_W{1'b0}};
    s_axis_load_tlast   = 1'b0;
    s_axis_load_tuser   = {`JV_LANE_N{1'b0}};
    index_credit        = {CTX_N{1'b0}};
    s_axis_check_tvalid = 1'b0;
    s_axis_check_tdata  = {`JV_CHECK_W{1'b0}};
    s_axis_check_tid    = {`JV_CTX_W{1'b0}};
    s_apb_psel          = 1'b0;
    s_apb_penable       = 1'b0;
    s_apb_pwrite        = 1'b0;
    s_apb_paddr         = ID_ADDR;
    s_apb_pwdata        = 32'd0;
    s_apb_pstrb         = 4'd0;
    s_apb_pprot         = 3'd0;
    errors              = 0;

    // in reset, after the first edge: afull high, everything else low
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle > 0) begin
        expect_outputs({{CTX_N{1'b1}}, {(2 * CTX_N + 5) {1'b0}}}, {CONTROL_W{1'b1}}, 1'b1);
      end
    end

    // out of reset: every port accepts, and the apb reads start in the first cycle
    rst_n = 1'b1;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      s_apb_psel    = cycle < 2 * READ_N;
      s_apb_penable = s_apb_psel && cycle % 2 == 1;
      s_apb_paddr   = read_addr[cycle/2];
      #1;
      expect_outputs({{(3 * CTX_N) {1'b0}}, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1}, {
                     {(CONTROL_W - 1) {1'b1}}, s_apb_penable}, 1'b0);
      if (s_apb_penable && (s_apb_prdata !== read_value[cycle/2] || s_apb_pslverr !== 1'b0)) begin
        $display("FAIL cycle %0d: read of %h gave %h, pslverr %b, expected %h", cycle, s_apb_paddr,
                 s_apb_prdata, s_apb_pslverr, read_value[cycle/2]);
        errors = errors + 1;
      end
      @(negedge clk);
    end

    if (errors == 0) begin
      $display("PASS jv_top leaves reset with every output known and STATUS and ERROR at reset");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
