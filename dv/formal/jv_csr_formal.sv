`include "jv_defs.vh"

module jv_csr_formal (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_apb_psel,
    input wire                             s_apb_penable,
    input wire                             s_apb_pwrite,
    input wire [       `JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                     31:0] s_apb_pwdata,
    input wire [                      3:0] s_apb_pstrb,
    input wire [                      2:0] s_apb_pprot,
    input wire [            `JV_CTX_N-1:0] retire_valid,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] retire_flags,
    input wire [            `JV_CTX_N-1:0] flush,
    input wire [            `JV_CTX_N-1:0] trap_valid,
    input wire [`JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input wire [  `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    input wire [ `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    input wire [ `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input wire [            `JV_CTX_N-1:0] ctx_idle,
    input wire [            `JV_CTX_N-1:0] ev_accept,
    input wire [            `JV_CTX_N-1:0] ev_discard,
    input wire [            `JV_CTX_N-1:0] ev_afull,
    input wire [            `JV_CTX_N-1:0] err_overflow,
    input wire [            `JV_CTX_N-1:0] ev_fma_slot,
    input wire [            `JV_CTX_N-1:0] ev_cvt_group,
    input wire [            `JV_CTX_N-1:0] ev_fma_lost,
    input wire [            `JV_CTX_N-1:0] err_ldproto,
    input wire [            `JV_CTX_N-1:0] err_chkproto
);

  localparam CTX_N = `JV_CTX_N;
  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam COUNTER_N = 7;
  localparam COUNTER_W = 32;
  localparam [ADDR_W-1:0] FIRST_COUNTER = {{(ADDR_W - 6) {1'b0}}, `JV_REG_TRAP_COUNT};

  wire [                  31:0] s_apb_prdata;
  wire                          s_apb_pready;
  wire                          s_apb_pslverr;
  wire [    CTX_N*`JV_RM_W-1:0] csr_rm;
  wire [             CTX_N-1:0] csr_trap_en;
  wire [CTX_N*`JV_WEIGHT_W-1:0] csr_weight;
  // the limit is checked by the unit and top-level tests
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  CTX_N*`JV_TURN_W-1:0] csr_turn_limit;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_csr u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .csr_rm       (csr_rm),
      .csr_trap_en  (csr_trap_en),
      .csr_weight   (csr_weight),
      .csr_turn_limit(csr_turn_limit),
      .retire_valid (retire_valid),
      .retire_flags (retire_flags),
      .flush        (flush),
      .trap_valid   (trap_valid),
      .trap_cause   (trap_cause),
      .trap_tag     (trap_tag),
      .trap_element (trap_element),
      .trap_flags   (trap_flags),
      .ctx_idle     (ctx_idle),
      .ev_accept    (ev_accept),
      .ev_discard   (ev_discard),
      .ev_afull     (ev_afull),
      .err_overflow (err_overflow),
      .ev_fma_slot  (ev_fma_slot),
      .ev_cvt_group (ev_cvt_group),
      .ev_fma_lost  (ev_fma_lost),
      .err_ldproto  (err_ldproto),
      .err_chkproto (err_chkproto)
  );

  // the solver starts from this value, and the harness is never synthesized
  /* verilator lint_off PROCASSINIT */
  reg               init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  reg               setup_reg;
  reg               access_reg;
  reg               pready_reg;
  reg               pwrite_reg;
  reg  [ADDR_W-1:0] paddr_reg;
  reg  [      31:0] pwdata_reg;
  reg  [       3:0] pstrb_reg;
  reg  [ CTX_N-1:0] trap_valid_reg;

  wire              setup = s_apb_psel && !s_apb_penable;
  wire              access = s_apb_psel && s_apb_penable;
  wire              read = rst_n && access && !s_apb_pwrite;
  wire              write = rst_n && access && s_apb_pwrite;

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    setup_reg      <= setup;
    access_reg     <= access;
    pready_reg     <= s_apb_pready;
    pwrite_reg     <= s_apb_pwrite;
    paddr_reg      <= s_apb_paddr;
    pwdata_reg     <= s_apb_pwdata;
    pstrb_reg      <= s_apb_pstrb;
    trap_valid_reg <= rst_n ? trap_valid : {CTX_N{1'b0}};
  end

  // an apb4 requester, and a trap port that raises flush with the record
  always @* begin
    if (init_reg) assume (!rst_n);
    if (s_apb_penable) assume (s_apb_psel);
    if (s_apb_psel && !s_apb_pwrite) assume (s_apb_pstrb == 4'd0);
    if (!init_reg && (setup_reg || (access_reg && !pready_reg))) begin
      assume (access);
      assume (s_apb_pwrite == pwrite_reg && s_apb_paddr == paddr_reg);
      assume (s_apb_pwdata == pwdata_reg && s_apb_pstrb == pstrb_reg);
    end
    if (!init_reg && access_reg && pready_reg) assume (!s_apb_penable);
    if (!init_reg && access) assume (setup_reg || (access_reg && !pready_reg));
    if (!rst_n) assume (flush == {CTX_N{1'b0}} && trap_valid == {CTX_N{1'b0}});
    if (!init_reg && rst_n) assume (flush == (trap_valid & ~trap_valid_reg));
  end

  // one reference counter per register, counting its event from the ports
  genvar c;
  genvar k;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [COUNTER_N-1:0] counter_event = {
        ev_fma_lost[c],
        ev_afull[c],
        ev_cvt_group[c],
        ev_fma_slot[c],
        ev_discard[c],
        ev_accept[c],
        flush[c]
      };

      for (k = 0; k < COUNTER_N; k = k + 1) begin : g_counter
        localparam [ADDR_W-1:0] ADDRESS = `JV_REG_CTX_BASE + c * `JV_REG_CTX_STRIDE + FIRST_COUNTER + 4 * k;
        reg [COUNTER_W-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {COUNTER_W{1'b0}};
          end else begin
            count_reg <= count_reg + {{(COUNTER_W - 1) {1'b0}}, counter_event[k]};
          end
        end

        // a read returns the value before this cycle's event, and a write neither errs nor changes it
        a_read :
        assert property (@(posedge clk) init_reg || !read || s_apb_paddr != ADDRESS ||
                         (s_apb_pready && !s_apb_pslverr && s_apb_prdata == count_reg));
        a_write :
        assert property (@(posedge clk) init_reg || !write || s_apb_paddr != ADDRESS ||
                         (s_apb_pready && !s_apb_pslverr));

        // inductive strengthening on the counter register
        a_counter_reg :
        assert property (@(posedge clk) init_reg ||
                         u_csr.counter_reg[(c*COUNTER_N+k)*COUNTER_W+:COUNTER_W] == count_reg);
      end

      // reachability
      c_read_increment :
      cover property (@(posedge clk) !init_reg && read && flush[c] && s_apb_paddr ==
                      `JV_REG_CTX_BASE + c * `JV_REG_CTX_STRIDE + FIRST_COUNTER &&
                      s_apb_prdata == 32'd2);
      c_write_counter :
      cover property (@(posedge clk) !init_reg && write && ev_accept[c] && s_apb_pwdata == 32'hffff_ffff &&
                      s_apb_paddr == `JV_REG_CTX_BASE + c * `JV_REG_CTX_STRIDE + FIRST_COUNTER + 4);
    end
  endgenerate

endmodule
