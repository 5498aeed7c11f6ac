`include "jv_defs.vh"

module jv_lsu_tlb_miter (
    input wire clk,
    input wire rst_n,
    input wire [`JV_CTX_N-1:0] kill,
    input wire tlb_a_valid,
    input wire [`JV_CTX_W-1:0] tlb_a_ctx,
    input wire [`JV_VPN_W-1:0] tlb_a_vpn,
    input wire tlb_w_valid,
    input wire [`JV_CTX_W-1:0] tlb_w_ctx,
    input wire [`JV_VPN_W-1:0] tlb_w_vpn,
    input wire inval_valid,
    input wire [`JV_CTX_N-1:0] inval_ctx,
    input wire inval_page,
    input wire [`JV_VPN_W-1:0] inval_vpn,
    input wire walk_req_ready,
    input wire walk_rsp_valid,
    input wire [`JV_WALK_TAG_W-1:0] walk_rsp_tag,
    input wire [`JV_PPN_W-1:0] walk_rsp_ppn,
    input wire walk_rsp_read,
    input wire walk_rsp_write,
    input wire walk_rsp_nomap
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam VPN_W = `JV_VPN_W;
  localparam PPN_W = `JV_PPN_W;
  localparam ENTRY_N = `JV_TLB_N;
  localparam SLOT_N = 2 * CTX_N;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_IDLE = 2'd0;
  localparam [STATE_W-1:0] SLOT_HELD = 2'd3;

  wire tlb_a_done_ref;
  wire tlb_a_hit_ref;
  wire tlb_a_map_ref;
  wire [`JV_PPN_W-1:0] tlb_a_ppn_ref;
  wire tlb_a_read_ref;
  wire tlb_a_write_ref;
  wire [`JV_CTX_N-1:0] tlb_a_walk_done_ref;
  wire tlb_w_done_ref;
  wire tlb_w_hit_ref;
  wire tlb_w_map_ref;
  wire [`JV_PPN_W-1:0] tlb_w_ppn_ref;
  wire tlb_w_read_ref;
  wire tlb_w_write_ref;
  wire [`JV_CTX_N-1:0] tlb_w_walk_done_ref;
  wire walk_req_valid_ref;
  wire [`JV_WALK_TAG_W-1:0] walk_req_tag_ref;
  wire [`JV_VPN_W-1:0] walk_req_vpn_ref;
  wire [`JV_CTX_N-1:0] ev_tlb_miss_ref;
  wire tlb_a_done_mut;
  wire tlb_a_hit_mut;
  wire tlb_a_map_mut;
  wire [`JV_PPN_W-1:0] tlb_a_ppn_mut;
  wire tlb_a_read_mut;
  wire tlb_a_write_mut;
  wire [`JV_CTX_N-1:0] tlb_a_walk_done_mut;
  wire tlb_w_done_mut;
  wire tlb_w_hit_mut;
  wire tlb_w_map_mut;
  wire [`JV_PPN_W-1:0] tlb_w_ppn_mut;
  wire tlb_w_read_mut;
  wire tlb_w_write_mut;
  wire [`JV_CTX_N-1:0] tlb_w_walk_done_mut;
  wire walk_req_valid_mut;
  wire [`JV_WALK_TAG_W-1:0] walk_req_tag_mut;
  wire [`JV_VPN_W-1:0] walk_req_vpn_mut;
  wire [`JV_CTX_N-1:0] ev_tlb_miss_mut;

  jv_lsu_tlb u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .tlb_a_valid(tlb_a_valid),
      .tlb_a_ctx(tlb_a_ctx),
      .tlb_a_vpn(tlb_a_vpn),
      .tlb_a_done(tlb_a_done_ref),
      .tlb_a_hit(tlb_a_hit_ref),
      .tlb_a_map(tlb_a_map_ref),
      .tlb_a_ppn(tlb_a_ppn_ref),
      .tlb_a_read(tlb_a_read_ref),
      .tlb_a_write(tlb_a_write_ref),
      .tlb_a_walk_done(tlb_a_walk_done_ref),
      .tlb_w_valid(tlb_w_valid),
      .tlb_w_ctx(tlb_w_ctx),
      .tlb_w_vpn(tlb_w_vpn),
      .tlb_w_done(tlb_w_done_ref),
      .tlb_w_hit(tlb_w_hit_ref),
      .tlb_w_map(tlb_w_map_ref),
      .tlb_w_ppn(tlb_w_ppn_ref),
      .tlb_w_read(tlb_w_read_ref),
      .tlb_w_write(tlb_w_write_ref),
      .tlb_w_walk_done(tlb_w_walk_done_ref),
      .inval_valid(inval_valid),
      .inval_ctx(inval_ctx),
      .inval_page(inval_page),
      .inval_vpn(inval_vpn),
      .walk_req_valid(walk_req_valid_ref),
      .walk_req_ready(walk_req_ready),
      .walk_req_tag(walk_req_tag_ref),
      .walk_req_vpn(walk_req_vpn_ref),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp_tag(walk_rsp_tag),
      .walk_rsp_ppn(walk_rsp_ppn),
      .walk_rsp_read(walk_rsp_read),
      .walk_rsp_write(walk_rsp_write),
      .walk_rsp_nomap(walk_rsp_nomap),
      .ev_tlb_miss(ev_tlb_miss_ref)
  );

  jv_lsu_tlb_mutant u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .tlb_a_valid(tlb_a_valid),
      .tlb_a_ctx(tlb_a_ctx),
      .tlb_a_vpn(tlb_a_vpn),
      .tlb_a_done(tlb_a_done_mut),
      .tlb_a_hit(tlb_a_hit_mut),
      .tlb_a_map(tlb_a_map_mut),
      .tlb_a_ppn(tlb_a_ppn_mut),
      .tlb_a_read(tlb_a_read_mut),
      .tlb_a_write(tlb_a_write_mut),
      .tlb_a_walk_done(tlb_a_walk_done_mut),
      .tlb_w_valid(tlb_w_valid),
      .tlb_w_ctx(tlb_w_ctx),
      .tlb_w_vpn(tlb_w_vpn),
      .tlb_w_done(tlb_w_done_mut),
      .tlb_w_hit(tlb_w_hit_mut),
      .tlb_w_map(tlb_w_map_mut),
      .tlb_w_ppn(tlb_w_ppn_mut),
      .tlb_w_read(tlb_w_read_mut),
      .tlb_w_write(tlb_w_write_mut),
      .tlb_w_walk_done(tlb_w_walk_done_mut),
      .inval_valid(inval_valid),
      .inval_ctx(inval_ctx),
      .inval_page(inval_page),
      .inval_vpn(inval_vpn),
      .walk_req_valid(walk_req_valid_mut),
      .walk_req_ready(walk_req_ready),
      .walk_req_tag(walk_req_tag_mut),
      .walk_req_vpn(walk_req_vpn_mut),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp_tag(walk_rsp_tag),
      .walk_rsp_ppn(walk_rsp_ppn),
      .walk_rsp_read(walk_rsp_read),
      .walk_rsp_write(walk_rsp_write),
      .walk_rsp_nomap(walk_rsp_nomap),
      .ev_tlb_miss(ev_tlb_miss_mut)
  );

  // the solver starts from this value, and the harness is never synthesized
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) assume (!rst_n);
  end

  // every output agrees, the walk request wherever it is valid
  always @* begin
    if (!init_reg) begin
      assert (tlb_a_done_ref == tlb_a_done_mut);
      assert (tlb_a_hit_ref == tlb_a_hit_mut);
      assert (tlb_a_map_ref == tlb_a_map_mut);
      assert (tlb_a_ppn_ref == tlb_a_ppn_mut);
      assert (tlb_a_read_ref == tlb_a_read_mut);
      assert (tlb_a_write_ref == tlb_a_write_mut);
      assert (tlb_a_walk_done_ref == tlb_a_walk_done_mut);
      assert (tlb_w_done_ref == tlb_w_done_mut);
      assert (tlb_w_hit_ref == tlb_w_hit_mut);
      assert (tlb_w_map_ref == tlb_w_map_mut);
      assert (tlb_w_ppn_ref == tlb_w_ppn_mut);
      assert (tlb_w_read_ref == tlb_w_read_mut);
      assert (tlb_w_write_ref == tlb_w_write_mut);
      assert (tlb_w_walk_done_ref == tlb_w_walk_done_mut);
      assert (walk_req_valid_ref == walk_req_valid_mut);
      if (walk_req_valid_ref) assert (walk_req_tag_ref == walk_req_tag_mut);
      if (walk_req_valid_ref) assert (walk_req_vpn_ref == walk_req_vpn_mut);
      assert (ev_tlb_miss_ref == ev_tlb_miss_mut);
    end
  end

  // the reset state agrees, and the state without reset wherever it is read, which
  // makes the property inductive
  always @* begin
    if (!init_reg) begin
      assert (u_ref.entry_valid_reg == u_mut.entry_valid_reg);
      assert (u_ref.plru_reg == u_mut.plru_reg);
      assert (u_ref.slot_state_reg == u_mut.slot_state_reg);
      assert (u_ref.slot_nocache_reg == u_mut.slot_nocache_reg);
      assert (u_ref.walk_valid_reg == u_mut.walk_valid_reg);
      assert (u_ref.walk_turn_reg == u_mut.walk_turn_reg);
      if (u_ref.walk_valid_reg) begin
        assert (u_ref.walk_tag_reg == u_mut.walk_tag_reg);
        assert (u_ref.walk_vpn_reg == u_mut.walk_vpn_reg);
      end
    end
  end

  genvar gs;
  genvar ge;
  generate
    for (gs = 0; gs < SLOT_N; gs = gs + 1) begin : g_slot
      wire [STATE_W-1:0] state = u_ref.slot_state_reg[gs*STATE_W+:STATE_W];

      // the drop bit is compared only outside the idle state, where the mutant differs
      always @* begin
        if (!init_reg) begin
          assert ((u_ref.slot_copy_reg[gs*ENTRY_N+:ENTRY_N] & ~u_ref.entry_valid_reg) == 0);
          assert ((u_mut.slot_copy_reg[gs*ENTRY_N+:ENTRY_N] & ~u_mut.entry_valid_reg) == 0);
          if (state != SLOT_IDLE) begin
            assert (u_ref.slot_drop_reg[gs] == u_mut.slot_drop_reg[gs]);
            assert (u_ref.slot_vpn_reg[gs*VPN_W+:VPN_W] == u_mut.slot_vpn_reg[gs*VPN_W+:VPN_W]);
            assert (u_ref.slot_copy_reg[gs*ENTRY_N+:ENTRY_N] ==
                    u_mut.slot_copy_reg[gs*ENTRY_N+:ENTRY_N]);
          end
          if (state == SLOT_HELD) begin
            assert (u_ref.slot_ppn_reg[gs*PPN_W+:PPN_W] == u_mut.slot_ppn_reg[gs*PPN_W+:PPN_W]);
            assert (u_ref.slot_read_reg[gs] == u_mut.slot_read_reg[gs]);
            assert (u_ref.slot_write_reg[gs] == u_mut.slot_write_reg[gs]);
            assert (u_ref.slot_nomap_reg[gs] == u_mut.slot_nomap_reg[gs]);
          end
        end
      end
    end

    for (ge = 0; ge < ENTRY_N; ge = ge + 1) begin : g_entry
      always @* begin
        if (!init_reg && u_ref.entry_valid_reg[ge]) begin
          assert (u_ref.entry_ctx_reg[ge*CTX_W+:CTX_W] == u_mut.entry_ctx_reg[ge*CTX_W+:CTX_W]);
          assert (u_ref.entry_vpn_reg[ge*VPN_W+:VPN_W] == u_mut.entry_vpn_reg[ge*VPN_W+:VPN_W]);
          assert (u_ref.entry_ppn_reg[ge*PPN_W+:PPN_W] == u_mut.entry_ppn_reg[ge*PPN_W+:PPN_W]);
          assert (u_ref.entry_read_reg[ge] == u_mut.entry_read_reg[ge]);
          assert (u_ref.entry_write_reg[ge] == u_mut.entry_write_reg[ge]);
        end
      end
    end
  endgenerate

endmodule
