`include "jv_defs.vh"

module jv_csr_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              s_apb_psel,
    input wire                              s_apb_penable,
    input wire                              s_apb_pwrite,
    input wire [        `JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                      31:0] s_apb_pwdata,
    input wire [                       3:0] s_apb_pstrb,
    input wire [                      31:0] s_apb_prdata,
    input wire                              s_apb_pready,
    input wire                              s_apb_pslverr,
    input wire [    `JV_CTX_N*`JV_RM_W-1:0] csr_rm,
    input wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire [             `JV_CTX_N-1:0] retire_valid,
    input wire [  `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    input wire [             `JV_CTX_N-1:0] flush,
    input wire [             `JV_CTX_N-1:0] ev_accept,
    input wire [             `JV_CTX_N-1:0] ev_discard,
    input wire [             `JV_CTX_N-1:0] ev_afull,
    input wire [             `JV_CTX_N-1:0] err_overflow,
    input wire [             `JV_CTX_N-1:0] ev_fma_slot,
    input wire [             `JV_CTX_N-1:0] ev_cvt_group,
    input wire [             `JV_CTX_N-1:0] ev_fma_lost,
    input wire [             `JV_CTX_N-1:0] err_ldproto,
    input wire [             `JV_CTX_N-1:0] err_chkproto,
    input wire [  `JV_CTX_N*`JV_FLAG_W-1:0] flags_reg,
    input wire [           `JV_CTX_N*3-1:0] error_reg,
    input wire [        `JV_CTX_N*7*32-1:0] counter_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam ERROR_W = 3;
  localparam COUNTER_N = 7;
  localparam COUNTER_W = 32;
  localparam [ADDR_W-1:0] CTX_STRIDE = `JV_REG_CTX_STRIDE;
  localparam [ADDR_W-1:0] CTX_BASE = `JV_REG_CTX_BASE;
  localparam [ADDR_W-1:0] LAST_OFFSET = {{(ADDR_W - 6) {1'b0}}, `JV_REG_TURN_LIMIT};
  localparam [ADDR_W-1:0] FLAGS_OFFSET = {{(ADDR_W - 6) {1'b0}}, `JV_REG_FLAGS};
  localparam [ADDR_W-1:0] ERROR_OFFSET = {{(ADDR_W - 6) {1'b0}}, `JV_REG_ERROR};

  wire access = rst_n && s_apb_psel && s_apb_penable;
  wire [ADDR_W-1:0] ctx_offset = s_apb_paddr - CTX_BASE;
  wire in_window = (s_apb_paddr >= CTX_BASE) && (s_apb_paddr < CTX_BASE + CTX_N * CTX_STRIDE);
  wire [ADDR_W-1:0] block_offset = ctx_offset & (CTX_STRIDE - 1'b1);
  wire mapped = (s_apb_paddr == `JV_REG_ID) || (s_apb_paddr == `JV_REG_STATUS) ||
      (in_window && (block_offset[1:0] == 2'b00) && (block_offset <= LAST_OFFSET));

  // completer
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("apb: pready in reset");

  a_no_wait :
  assert property (@(posedge clk) access |-> s_apb_pready)
  else $error("apb: wait state");

  a_slverr_phase :
  assert property (@(posedge clk) s_apb_pslverr |-> access && s_apb_pready)
  else $error("apb: pslverr outside the access phase");

  a_slverr_map :
  assert property (@(posedge clk) access |-> s_apb_pslverr == !mapped)
  else $error("apb: pslverr for address %h", s_apb_paddr);

  a_slverr_data :
  assert property (@(posedge clk) access && !s_apb_pwrite && s_apb_pslverr |->
      s_apb_prdata == 32'd0)
  else $error("apb: read data on an error");

  // requester
  a_enable_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("apb: penable without psel");

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=>
      s_apb_psel && s_apb_penable)
  else $error("apb: setup phase not followed by access");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("apb: transfer changed between setup and access");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_pwrite |->
      s_apb_pstrb == 4'd0)
  else $error("apb: pstrb on a read");

  genvar c;
  genvar k;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [FLAG_W-1:0] flags = flags_reg[c*FLAG_W+:FLAG_W];
      wire [FLAG_W-1:0] merged = retire_flags[c*FLAG_W+:FLAG_W];
      wire [ERROR_W-1:0] error = error_reg[c*ERROR_W+:ERROR_W];
      wire [ADDR_W-1:0] block = CTX_BASE + c * CTX_STRIDE;
      wire flags_write = access && s_apb_pwrite && (s_apb_paddr == block + FLAGS_OFFSET);
      wire error_write = access && s_apb_pwrite && (s_apb_paddr == block + ERROR_OFFSET);
      reg armed_reg;
      reg [FLAG_W-1:0] flags_floor_reg;
      reg [ERROR_W-1:0] error_floor_reg;
      wire [COUNTER_N-1:0] counter_event = {
        ev_fma_lost[c],
        ev_afull[c],
        ev_cvt_group[c],
        ev_fma_slot[c],
        ev_discard[c],
        ev_accept[c],
        flush[c]
      };

      // configuration
      a_weight_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n)
          csr_weight[c*`JV_WEIGHT_W+:`JV_WEIGHT_W] != {`JV_WEIGHT_W{1'b0}})
      else $error("csr ctx %0d: weight zero", c);

      a_rm_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          csr_rm[c*`JV_RM_W+:`JV_RM_W] <= `JV_RM_RMM)
      else $error("csr ctx %0d: rounding mode not storable", c);

      // flags and errors only fall by a write, and a new one always lands
      always @(posedge clk) begin
        armed_reg <= rst_n;
        flags_floor_reg <= (flags_write ? {FLAG_W{1'b0}} : flags) |
            (retire_valid[c] ? merged : {FLAG_W{1'b0}});
        error_floor_reg <= (error_write ? {ERROR_W{1'b0}} : error) |
            {err_chkproto[c], err_ldproto[c], err_overflow[c]};
      end

      a_flags_floor :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
          (flags & flags_floor_reg) == flags_floor_reg)
      else $error("csr ctx %0d: flag lost", c);

      a_error_floor :
      assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
          (error & error_floor_reg) == error_floor_reg)
      else $error("csr ctx %0d: error bit lost", c);

      // counters count their events and nothing else
      for (k = 0; k < COUNTER_N; k = k + 1) begin : g_counter
        wire [COUNTER_W-1:0] value = counter_reg[(c*COUNTER_N+k)*COUNTER_W+:COUNTER_W];
        reg  [COUNTER_W-1:0] value_expect_reg;

        always @(posedge clk) begin
          value_expect_reg <= value + {{(COUNTER_W - 1) {1'b0}}, counter_event[k]};
        end

        a_counter_step :
        assert property (@(posedge clk) disable iff (!rst_n) armed_reg |->
            value == value_expect_reg)
        else $error("csr ctx %0d: counter %0d step", c, k);
      end
    end
  endgenerate

endmodule

bind jv_csr jv_csr_chk u_csr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .csr_rm       (csr_rm),
    .csr_weight   (csr_weight),
    .retire_valid (retire_valid),
    .retire_flags (retire_flags),
    .flush        (flush),
    .ev_accept    (ev_accept),
    .ev_discard   (ev_discard),
    .ev_afull     (ev_afull),
    .err_overflow (err_overflow),
    .ev_fma_slot  (ev_fma_slot),
    .ev_cvt_group (ev_cvt_group),
    .ev_fma_lost  (ev_fma_lost),
    .err_ldproto  (err_ldproto),
    .err_chkproto (err_chkproto),
    .flags_reg    (flags_reg),
    .error_reg    (error_reg),
    .counter_reg  (counter_reg)
);
