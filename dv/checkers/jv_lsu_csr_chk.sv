`include "jv_defs.vh"

module jv_lsu_csr_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_apb_psel,
    input wire                      s_apb_penable,
    input wire                      s_apb_pwrite,
    input wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [              31:0] s_apb_pwdata,
    input wire [               3:0] s_apb_pstrb,
    input wire [              31:0] s_apb_prdata,
    input wire                      s_apb_pready,
    input wire                      s_apb_pslverr,
    input wire                      irq,
    input wire                      inval_valid,
    input wire [     `JV_CTX_N-1:0] inval_ctx,
    input wire                      inval_page,
    input wire [     `JV_CTX_N-1:0] err_overflow,
    input wire [     `JV_CTX_N-1:0] err_index,
    input wire                      err_write_valid,
    input wire [     `JV_CTX_W-1:0] err_write_ctx,
    input wire                      err_lookup_valid,
    input wire [     `JV_CTX_W-1:0] err_lookup_ctx,
    input wire [     `JV_CTX_N-1:0] err_store_proto,
    input wire [   `JV_CTX_N*5-1:0] error_reg,
    input wire [     `JV_CTX_N-1:0] irq_enable_reg,
    input wire [     `JV_CTX_N-1:0] info_valid_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam ERROR_W = 5;
  localparam [ADDR_W-1:0] CTX_BASE = `JV_LSU_REG_CTX_BASE;
  localparam [ADDR_W-1:0] CTX_STRIDE = `JV_LSU_REG_CTX_STRIDE;
  localparam [ADDR_W-1:0] LAST_OFFSET = {{(ADDR_W - 6) {1'b0}}, `JV_LSU_REG_HAZARD_CYCLES};
  localparam [ADDR_W-1:0] ERROR_OFFSET = {{(ADDR_W - 6) {1'b0}}, `JV_LSU_REG_ERROR};

  wire access = rst_n && s_apb_psel && s_apb_penable;
  wire [ADDR_W-1:0] ctx_offset = s_apb_paddr - CTX_BASE;
  wire in_window = (s_apb_paddr >= CTX_BASE) && (s_apb_paddr < CTX_BASE + CTX_N * CTX_STRIDE);
  wire [ADDR_W-1:0] block_offset = ctx_offset & (CTX_STRIDE - 1'b1);
  wire block_reg = (s_apb_paddr <= `JV_LSU_REG_TLB_INVAL_VPN_HI) && (s_apb_paddr[1:0] == 2'b00);
  wire mapped = block_reg ||
      (in_window && (block_offset[1:0] == 2'b00) && (block_offset <= LAST_OFFSET));
  wire inval_write = access && s_apb_pwrite && (s_apb_paddr == `JV_LSU_REG_TLB_INVAL);
  reg armed_reg;
  reg inval_write_reg;
  reg [CTX_N-1:0] inval_ctx_expect_reg;
  reg irq_expect;

  always @(posedge clk) begin
    armed_reg <= rst_n;
    inval_write_reg <= inval_write;
    inval_ctx_expect_reg <= s_apb_pwdata[CTX_N-1:0] & {CTX_N{s_apb_pstrb[0]}};
  end

  // the interrupt follows the error and enable registers
  always @* begin : irq_rule
    integer ctx;

    irq_expect = 1'b0;
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      irq_expect = irq_expect || ((|error_reg[ctx*ERROR_W+:ERROR_W]) && irq_enable_reg[ctx]);
    end
  end

  // completer
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq)
  else $error("lsu apb: pready or irq in reset");

  a_no_wait :
  assert property (@(posedge clk) access |-> s_apb_pready)
  else $error("lsu apb: wait state");

  a_slverr_phase :
  assert property (@(posedge clk) s_apb_pslverr |-> access)
  else $error("lsu apb: pslverr outside the access phase");

  a_slverr_map :
  assert property (@(posedge clk) access |-> s_apb_pslverr == !mapped)
  else $error("lsu apb: pslverr for address %h", s_apb_paddr);

  a_slverr_data :
  assert property (@(posedge clk) access && !s_apb_pwrite && s_apb_pslverr |->
      s_apb_prdata == 32'd0)
  else $error("lsu apb: read data on an error");

  a_inval_reads_zero :
  assert property (@(posedge clk) access && !s_apb_pwrite &&
      (s_apb_paddr == `JV_LSU_REG_TLB_INVAL) |-> s_apb_prdata == 32'd0)
  else $error("lsu apb: TLB_INVAL read not zero");

  // requester
  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=>
      s_apb_psel && s_apb_penable)
  else $error("lsu apb: setup phase not followed by access");

  // invalidation pulse, the cycle after the write
  a_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
      inval_valid == inval_write_reg && (!inval_valid || inval_ctx == inval_ctx_expect_reg))
  else $error("lsu apb: invalidation pulse");

  a_inval_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !inval_valid |-> inval_ctx == 0 &&
      !inval_page)
  else $error("lsu apb: invalidation fields without the pulse");

  // interrupt level
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == irq_expect)
  else $error("lsu apb: irq disagrees with errors and enables");

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [ERROR_W-1:0] error = error_reg[c*ERROR_W+:ERROR_W];
      wire error_write = access && s_apb_pwrite &&
          (s_apb_paddr == CTX_BASE + c * CTX_STRIDE + ERROR_OFFSET);
      wire write_error = err_write_valid && (err_write_ctx == c);
      wire lookup_error = err_lookup_valid && (err_lookup_ctx == c);
      wire [ERROR_W-1:0] raised = {
        err_store_proto[c], lookup_error, write_error, err_index[c], err_overflow[c]
      };
      reg [ERROR_W-1:0] floor_reg;

      // bits that must stand: those held and not cleared, and those raised
      always @(posedge clk) begin
        floor_reg <= (error & ~(s_apb_pwdata[ERROR_W-1:0] &
            {ERROR_W{error_write && s_apb_pstrb[0]}})) | raised;
      end

      a_error_floor :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> (floor_reg & ~error) == 0)
      else $error("lsu ctx %0d: error bit lost", c);

      a_error_source :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> (error & ~floor_reg) == 0)
      else $error("lsu ctx %0d: error bit set with no cause", c);

      a_info_with_error :
      assert property (@(posedge clk) disable iff (!rst_n) (error[3:2] != 0) |-> info_valid_reg[c])
      else $error("lsu ctx %0d: store error bit without a first-failure record", c);
    end
  endgenerate

endmodule

bind jv_lsu_csr jv_lsu_csr_chk u_jv_lsu_csr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pstrb     (s_apb_pstrb),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .inval_valid     (inval_valid),
    .inval_ctx       (inval_ctx),
    .inval_page      (inval_page),
    .err_overflow    (err_overflow),
    .err_index       (err_index),
    .err_write_valid (err_write_valid),
    .err_write_ctx   (err_write_ctx),
    .err_lookup_valid(err_lookup_valid),
    .err_lookup_ctx  (err_lookup_ctx),
    .err_store_proto (err_store_proto),
    .error_reg       (error_reg),
    .irq_enable_reg  (irq_enable_reg),
    .info_valid_reg  (info_valid_reg)
);
