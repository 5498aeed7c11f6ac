`include "jv_defs.vh"

module jv_sched_fma_turn (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [           `JV_CTX_N-1:0] flush,
    input  wire [           `JV_CTX_N-1:0] push,
    input  wire [           `JV_CTX_N-1:0] head_valid,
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

  // a trapped context keeps its turns, left empty, until its handler's next FMA op is
  // captured, so that the trap gives no other context a slot it would not have had
  localparam KEEP_W = 5;
  localparam [KEEP_W-1:0] KEEP_LIMIT = 5'd31;
  reg     [ CTX_N-1:0] keep_reg;
  reg     [ CTX_N-1:0] keep_next;
  reg     [KEEP_W-1:0] keep_count_reg [0:CTX_N-1];
  reg     [KEEP_W-1:0] keep_count_next[0:CTX_N-1];
  reg     [ CTX_N-1:0] keep_start;
  reg                  empty_hold_reg;
  integer              kept;
  integer              kept_entry;

  always @* begin
    for (kept = 0; kept < CTX_N; kept = kept + 1) begin
      // only a context that had younger FMA work waiting or issuing keeps its turns
      keep_start[kept] = flush[kept] &
                         (head_valid[kept] | (slot_busy & (slot_ctx == kept[CTX_W-1:0])));
      empty_turn[kept] = keep_start[kept] | (keep_reg[kept] & ~head_valid[kept]);

      keep_next[kept] = keep_reg[kept];
      keep_count_next[kept] = keep_count_reg[kept];
      if (flush[kept]) begin
        keep_next[kept] = keep_start[kept];
        keep_count_next[kept] = {KEEP_W{1'b0}};
      end else if (push[kept] || keep_count_reg[kept] == KEEP_LIMIT) begin
        keep_next[kept] = 1'b0;
      end else if (keep_reg[kept]) begin
        keep_count_next[kept] = keep_count_reg[kept] + {{(KEEP_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_reg       <= {CTX_N{1'b0}};
      empty_hold_reg <= 1'b0;
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= {KEEP_W{1'b0}};
      end
    end else begin
      keep_reg       <= keep_next;
      empty_hold_reg <= |(arb_grant & empty_turn);
      for (kept_entry = 0; kept_entry < CTX_N; kept_entry = kept_entry + 1) begin
        keep_count_reg[kept_entry] <= keep_count_next[kept_entry];
      end
    end
  end

  // an empty turn holds the slot for two cycles and issues nothing
  assign op_grant   = arb_grant & ~empty_turn;
  assign slot_open  = ~slot_go & ~empty_hold_reg;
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
