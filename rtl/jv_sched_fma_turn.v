`include "jv_defs.vh"

module jv_sched_fma_turn (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [           `JV_CTX_N-1:0] flush,
    input  wire [           `JV_CTX_N-1:0] push,
    input  wire [           `JV_CTX_N-1:0] head_valid,
    input  wire [           `JV_CTX_N-1:0] mark_hold,
    input  wire [           `JV_CTX_N-1:0] trap_hold,
    input  wire [`JV_CTX_N*`JV_TURN_W-1:0] turn_limit,
    input  wire [         3*`JV_CTX_N-1:0] head_slots,
    input  wire [           `JV_CTX_N-1:0] held_eligible,
    input  wire [           `JV_CTX_N-1:0] head_blocked,
    input  wire [           `JV_CTX_N-1:0] op_eligible,
    input  wire [           `JV_CTX_N-1:0] first_claimed,
    input  wire [`JV_CTX_N*`JV_PORT_N-1:0] first_ports,
    input  wire                            slot_busy,
    input  wire [           `JV_CTX_W-1:0] slot_ctx,
    input  wire                            slot_go,
    input  wire [           `JV_CTX_N-1:0] arb_grant,
    input  wire [           `JV_CTX_N-1:0] free_grant,
    output wire                            slot_open,
    output reg  [           `JV_CTX_N-1:0] empty_turn,
    output wire [           `JV_CTX_N-1:0] op_grant,
    output wire [           `JV_CTX_N-1:0] keep_turns,
    output reg  [           `JV_CTX_N-1:0] first_turn,
    output reg  [          `JV_PORT_N-1:0] first_hold_ports
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PORT_N = `JV_PORT_N;

  // a held or trapped context keeps its turns, left empty for as long as its op would hold
  // the slot, so that other contexts find its turns where they would have been without the trap
  localparam KEEP_W = `JV_TURN_W;
  localparam [KEEP_W-1:0] KEEP_ONE = 1;
  localparam [KEEP_W-1:0] HOLD_LIMIT = 31;
  localparam [KEEP_W-1:0] COUNT_MAX = {KEEP_W{1'b1}};
  localparam SLOTS_W = 3;
  localparam [SLOTS_W-1:0] TURN_SLOTS = 3'd2;
  localparam [CTX_N-1:0] CTX_ONE = 1;
  reg     [  CTX_N-1:0] keep_reg;
  reg     [  CTX_N-1:0] keep_next;
  reg     [ KEEP_W-1:0] keep_count_reg [0:CTX_N-1];
  reg     [ KEEP_W-1:0] keep_count_next[0:CTX_N-1];
  reg     [  CTX_N-1:0] keep_start;
  reg     [  CTX_N-1:0] keep_hold;
  reg     [ KEEP_W-1:0] limit;
  reg     [SLOTS_W-1:0] empty_left_reg;
  reg                   empty_hold_reg;
  reg     [  CTX_W-1:0] empty_ctx_reg;
  reg     [  CTX_W-1:0] empty_ctx;
  wire                  empty_cut;
  reg     [SLOTS_W-1:0] empty_slots;
  integer               kept;
  integer               kept_entry;

  always @* begin
    empty_slots = TURN_SLOTS;
    empty_ctx   = {CTX_W{1'b0}};
    for (kept = 0; kept < CTX_N; kept = kept + 1) begin
      // only a context that had younger FMA work waiting or issuing keeps its turns after a flush
      keep_start[kept] = flush[kept] &
                         (head_valid[kept] | (slot_busy & (slot_ctx == kept[CTX_W-1:0])));

      // a held context keeps a turn only when its head op would compete without the hold and
      // another context could take the slot; after an overflow it does so for a limited time
      keep_hold[kept] = held_eligible[kept] & ~first_claimed[kept] &
                        |(op_eligible & ~(CTX_ONE << kept)) &
                        (mark_hold[kept] | (trap_hold[kept] & (keep_count_reg[kept] < HOLD_LIMIT)));
      empty_turn[kept] = keep_start[kept] | (keep_reg[kept] & ~head_valid[kept]) | keep_hold[kept];
      if (arb_grant[kept] && keep_hold[kept]) begin
        empty_slots = head_slots[kept*SLOTS_W+:SLOTS_W];
        empty_ctx   = kept[CTX_W-1:0];
      end

      // cycles since the hold or the flush that started the kept turns; a limit lowered
      // below a run's length ends that run in the next cycle
      limit = turn_limit[kept*KEEP_W+:KEEP_W];
      if (flush[kept]) begin
        keep_next[kept] = keep_start[kept] & (limit != {KEEP_W{1'b0}});
        keep_count_next[kept] = {KEEP_W{1'b0}};
      end else begin
        keep_next[kept] = keep_reg[kept] & ~push[kept] & ({1'b0, keep_count_reg[kept]} + {1'b0, KEEP_ONE} < {1'b0, limit});
        if (!keep_reg[kept] && !trap_hold[kept]) begin
          keep_count_next[kept] = {KEEP_W{1'b0}};
        end else if (keep_count_reg[kept] != COUNT_MAX) begin
          keep_count_next[kept] = keep_count_reg[kept] + {{(KEEP_W - 1) {1'b0}}, 1'b1};
        end else begin
          keep_count_next[kept] = keep_count_reg[kept];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_reg       <= {CTX_N{1'b0}};
      empty_left_reg <= {SLOTS_W{1'b0}};
      empty_hold_reg <= 1'b0;
      empty_ctx_reg  <= {CTX_W{1'b0}};
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= {KEEP_W{1'b0}};
      end
    end else begin
      keep_reg <= keep_next;
      if (|(arb_grant & empty_turn)) begin
        empty_left_reg <= empty_slots - 3'd1;
        empty_hold_reg <= |(arb_grant & keep_hold);
        empty_ctx_reg  <= empty_ctx;
      end else if (empty_cut) begin
        empty_left_reg <= {SLOTS_W{1'b0}};
        empty_hold_reg <= 1'b0;
      end else if (empty_left_reg != {SLOTS_W{1'b0}}) begin
        empty_left_reg <= empty_left_reg - 3'd1;
        empty_hold_reg <= empty_hold_reg & ~flush[empty_ctx_reg];
      end
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= keep_count_next[kept_entry];
      end
    end
  end

  // an empty turn holds the slot and issues nothing
  assign op_grant = arb_grant & ~empty_turn;
  // a turn kept for a hold that ends without a flush, on a false mark, frees the slot at once
  assign empty_cut  = empty_hold_reg & (empty_left_reg != {SLOTS_W{1'b0}}) &
                      ~mark_hold[empty_ctx_reg] & ~trap_hold[empty_ctx_reg] & ~flush[empty_ctx_reg];
  assign slot_open = ~slot_go & ((empty_left_reg == {SLOTS_W{1'b0}}) | empty_cut);
  assign keep_turns = keep_reg;

  // a head op that the arbiter would pick but for convert reads of its first ports counts
  // those cycles, and at the limit it is due: granted ahead of the arbitration once the slot
  // is free, with its first ports held against the convert as the slot's are
  localparam STALL_W = 2;
  localparam [STALL_W-1:0] STALL_LIMIT = 2;
  reg [STALL_W-1:0] first_stall_reg[0:CTX_N-1];
  reg [STALL_W-1:0] first_stall_next[0:CTX_N-1];
  reg [CTX_N-1:0] first_blocked;
  reg [CTX_N-1:0] first_due;
  integer first;
  integer first_entry;

  // a counted op was ready and stays ready, so the due test needs no ready bits
  always @* begin
    first_turn       = {CTX_N{1'b0}};
    first_hold_ports = {PORT_N{1'b0}};
    for (first = 0; first < CTX_N; first = first + 1) begin
      first_due[first] = slot_open & (first_stall_reg[first] == STALL_LIMIT) & ~flush[first] &
                         ~head_blocked[first];
      if (first_due[first] && first_turn == {CTX_N{1'b0}}) begin
        first_turn[first] = 1'b1;
        first_hold_ports  = first_ports[first*PORT_N+:PORT_N];
      end

      first_blocked[first] = free_grant[first] & op_eligible[first] & first_claimed[first];
      if (flush[first] || op_grant[first]) begin
        first_stall_next[first] = {STALL_W{1'b0}};
      end else if (first_blocked[first] && first_stall_reg[first] != STALL_LIMIT) begin
        first_stall_next[first] = first_stall_reg[first] + {{(STALL_W - 1) {1'b0}}, 1'b1};
      end else begin
        first_stall_next[first] = first_stall_reg[first];
      end
    end
  end

  always @(posedge clk) begin
    for (first_entry = 0; first_entry < CTX_N; first_entry = first_entry + 1) begin
      if (!rst_n) begin
        first_stall_reg[first_entry] <= {STALL_W{1'b0}};
      end else begin
        first_stall_reg[first_entry] <= first_stall_next[first_entry];
      end
    end
  end

endmodule
