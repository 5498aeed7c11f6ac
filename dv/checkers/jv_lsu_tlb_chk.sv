`include "jv_defs.vh"

module jv_lsu_tlb_chk (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire [              `JV_LSU_PORT_N-1:0] lookup_valid,
    input wire [              `JV_LSU_PORT_N-1:0] result_valid,
    input wire [              `JV_LSU_PORT_N-1:0] result_miss,
    input wire [              `JV_LSU_PORT_N-1:0] result_nomap,
    input wire [    `JV_CTX_N*`JV_LSU_PORT_N-1:0] walk_wait,
    input wire                                    m_walk_valid,
    input wire                                    m_walk_ready,
    input wire [          `JV_LSU_WALK_TAG_W-1:0] m_walk_tag,
    input wire [               `JV_LSU_VPN_W-1:0] m_walk_vpn,
    input wire                                    s_walk_valid,
    input wire [          `JV_LSU_WALK_TAG_W-1:0] s_walk_tag,
    input wire                                    s_walk_nomap,
    input wire [`JV_LSU_PORT_N*`JV_LSU_TLB_N-1:0] lookup_match,
    input wire [                `JV_LSU_TLB_N-1:0] fill_match,
    input wire [                `JV_LSU_TLB_N-1:0] fill_target,
    input wire                                    fill_write,
    input wire                                    fill_valid_reg
);

  localparam PORT_N = `JV_LSU_PORT_N;
  localparam ENTRY_N = `JV_LSU_TLB_N;
  localparam SLOT_N = `JV_CTX_N * `JV_LSU_PORT_N;

  // walks sent and not answered, by tag
  reg [SLOT_N-1:0] outstanding_reg;
  reg [PORT_N-1:0] lookup_valid_d1_reg;
  reg [PORT_N-1:0] lookup_valid_d2_reg;
  reg              armed_reg;

  wire             walk_sent = m_walk_valid && m_walk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg     <= {SLOT_N{1'b0}};
      lookup_valid_d1_reg <= {PORT_N{1'b0}};
      lookup_valid_d2_reg <= {PORT_N{1'b0}};
      armed_reg           <= 1'b0;
    end else begin
      outstanding_reg <= (outstanding_reg | ({{(SLOT_N - 1) {1'b0}}, walk_sent} << m_walk_tag)) &
          ~({{(SLOT_N - 1) {1'b0}}, s_walk_valid} << s_walk_tag);
      lookup_valid_d1_reg <= lookup_valid;
      lookup_valid_d2_reg <= lookup_valid_d1_reg;
      armed_reg <= 1'b1;
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(|result_valid) && !m_walk_valid && !(|walk_wait))
  else $error("tlb: output active after a reset cycle");

  // walk request channel
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid && !m_walk_ready |=>
      m_walk_valid && $stable(
      m_walk_tag
  ) && $stable(
      m_walk_vpn
  ))
  else $error("tlb: walk request changed before it was taken");

  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n) walk_sent |-> !outstanding_reg[m_walk_tag])
  else $error("tlb: second walk of tag %0d", m_walk_tag);

  a_walk_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid |-> 32'(m_walk_tag) < SLOT_N)
  else $error("tlb: walk tag out of range");

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_walk_valid |-> outstanding_reg[s_walk_tag])
  else $error("tlb: walk response for tag %0d with no walk", s_walk_tag);

  a_wait_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (outstanding_reg & ~walk_wait) == 0)
  else $error("tlb: walk outstanding without wait");

  // the waiting access may be picked again in the cycle after the response
  a_wait_release :
  assert property (@(posedge clk) disable iff (!rst_n) s_walk_valid |=> !walk_wait[$past(
      s_walk_tag
  )])
  else $error("tlb: wait held after the walk response");

  // lookup pipeline
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) armed_reg |-> result_valid ==
      lookup_valid_d2_reg)
  else $error("tlb: result not two cycles after the lookup");

  a_result_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ((result_miss & result_nomap) == 0) &&
      ((~result_valid & (result_miss | result_nomap)) == 0))
  else $error("tlb: result both miss and fault, or flagged while idle");

  // entries
  genvar p;
  generate
    for (p = 0; p < PORT_N; p = p + 1) begin : g_port
      a_match_single :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          lookup_match[p*ENTRY_N+:ENTRY_N]
      ))
      else $error("tlb: port %0d matches two entries", p);
    end
  endgenerate

  a_fill_single :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> $onehot(
      fill_target
  ) && $onehot0(
      fill_match
  ))
  else $error("tlb: fill target not one entry");

  a_fill_same_page :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write && (|fill_match) |->
      fill_target == fill_match)
  else $error("tlb: fill duplicates a cached page");

  a_nomap_uncached :
  assert property (@(posedge clk) disable iff (!rst_n) s_walk_valid && s_walk_nomap |=>
      !fill_valid_reg)
  else $error("tlb: walk with no mapping cached");

endmodule

bind jv_lsu_tlb jv_lsu_tlb_chk u_jv_lsu_tlb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lookup_valid  (lookup_valid),
    .result_valid  (result_valid),
    .result_miss   (result_miss),
    .result_nomap  (result_nomap),
    .walk_wait     (walk_wait),
    .m_walk_valid  (m_walk_valid),
    .m_walk_ready  (m_walk_ready),
    .m_walk_tag    (m_walk_tag),
    .m_walk_vpn    (m_walk_vpn),
    .s_walk_valid  (s_walk_valid),
    .s_walk_tag    (s_walk_tag),
    .s_walk_nomap  (s_walk_nomap),
    .lookup_match  (lookup_match),
    .fill_match    (fill_match),
    .fill_target   (fill_target),
    .fill_write    (fill_write),
    .fill_valid_reg(fill_valid_reg)
);
