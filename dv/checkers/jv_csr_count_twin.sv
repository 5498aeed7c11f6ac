`include "jv_defs.vh"

module jv_csr_count_twin (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_apb_psel,
    input wire                      s_apb_penable,
    input wire                      s_apb_pwrite,
    input wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [              31:0] s_apb_prdata,
    input wire                      s_apb_pready,
    input wire                      s_apb_pslverr,
    input wire [     `JV_CTX_N-1:0] flush,
    input wire [     `JV_CTX_N-1:0] ev_accept,
    input wire [     `JV_CTX_N-1:0] ev_discard,
    input wire [     `JV_CTX_N-1:0] ev_afull,
    input wire [     `JV_CTX_N-1:0] ev_fma_slot,
    input wire [     `JV_CTX_N-1:0] ev_cvt_group,
    input wire [     `JV_CTX_N-1:0] ev_fma_lost
);

  localparam ADDR_W = `JV_APB_ADDR_W;
  localparam COUNTER_N = 7;
  localparam COUNTER_W = 32;
  localparam [ADDR_W-1:0] FIRST_COUNTER = {{(ADDR_W - 6) {1'b0}}, `JV_REG_TRAP_COUNT};

  wire access = rst_n && s_apb_psel && s_apb_penable;

  genvar c;
  genvar k;
  generate
    for (c = 0; c < `JV_CTX_N; c = c + 1) begin : g_ctx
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

        a_counter_read :
        assert property (@(posedge clk) access && !s_apb_pwrite && s_apb_paddr == ADDRESS |->
            s_apb_pready && !s_apb_pslverr && s_apb_prdata == count_reg)
        else
          $error(
              "csr ctx %0d: counter at %h read %h, expected %h", c, ADDRESS, s_apb_prdata, count_reg
          );

        a_counter_write :
        assert property (@(posedge clk) access && s_apb_pwrite && s_apb_paddr == ADDRESS |->
            s_apb_pready && !s_apb_pslverr)
        else $error("csr ctx %0d: write to the counter at %h erred", c, ADDRESS);
      end
    end
  endgenerate

endmodule

bind jv_csr jv_csr_count_twin u_csr_count_twin (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .flush        (flush),
    .ev_accept    (ev_accept),
    .ev_discard   (ev_discard),
    .ev_afull     (ev_afull),
    .ev_fma_slot  (ev_fma_slot),
    .ev_cvt_group (ev_cvt_group),
    .ev_fma_lost  (ev_fma_lost)
);
