`include "jv_defs.vh"

module jv_sched_fma_arb (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `JV_CTX_N-1:0] flush,
    input  wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire                              slot_free,
    input  wire [             `JV_CTX_N-1:0] op_ready,
    input  wire [             `JV_CTX_N-1:0] op_eligible,
    input  wire [             `JV_CTX_N-1:0] op_oldest,
    input  wire [           3*`JV_CTX_N-1:0] op_slots,
    input  wire [             `JV_CTX_N-1:0] activate,
    output reg  [             `JV_CTX_N-1:0] grant
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam WEIGHT_W = `JV_WEIGHT_W;
  localparam CREDIT_W = 7;
  localparam SUM_W = CREDIT_W + 1;
  localparam signed [SUM_W-1:0] CREDIT_MAX = 63;
  localparam signed [SUM_W-1:0] CREDIT_MIN = -64;
  localparam signed [SUM_W-1:0] OP_COST = 2;
  localparam WAIT_W = 4;
  localparam SLOTS_W = 3;
  localparam [WAIT_W-1:0] URGENT_WAIT = 8;

  reg signed [   CREDIT_W-1:0] credit_reg     [0:CTX_N-1];
  reg signed [   CREDIT_W-1:0] credit_next    [0:CTX_N-1];
  reg        [     WAIT_W-1:0] wait_reg       [0:CTX_N-1];
  reg        [     WAIT_W-1:0] wait_next      [0:CTX_N-1];
  reg        [      CTX_W-1:0] pointer_reg;
  reg        [      CTX_W-1:0] pointer_next;

  reg signed [      SUM_W-1:0] weight         [0:CTX_N-1];
  reg signed [      SUM_W-1:0] credit_wide    [0:CTX_N-1];
  reg signed [      SUM_W-1:0] one_quantum    [0:CTX_N-1];
  reg signed [      SUM_W-1:0] two_quanta     [0:CTX_N-1];
  reg signed [      SUM_W-1:0] gained         [0:CTX_N-1];
  reg signed [      SUM_W-1:0] charged        [0:CTX_N-1];
  reg        [      CTX_N-1:0] positive;
  reg        [      CTX_N-1:0] positive_one;
  reg        [      CTX_N-1:0] positive_two;
  reg        [      CTX_N-1:0] positive_now;
  reg        [      CTX_N-1:0] candidate;
  reg        [      CTX_N-1:0] urgent_now;
  reg                          double_quantum;
  reg                          replenish_now;

  integer                      ctx;
  integer                      other;
  reg        [    SLOTS_W-1:0] lead;
  integer                      step;
  integer                      update;
  integer                      entry;

  // order of the contexts with a ready op: a context keeps its place while its op stays ready,
  // a newly ready op goes behind the others, and ops that become ready together go in
  // round-robin order from the pointer
  reg        [      CTX_N-1:0] waiting_reg;
  reg        [CTX_N*CTX_N-1:0] ahead_reg;
  reg        [CTX_N*CTX_N-1:0] ahead;
  reg        [      CTX_W-1:0] rank_first;
  reg        [      CTX_W-1:0] rank_second;
  integer                      first;
  integer                      second;

  always @* begin
    for (first = 0; first < CTX_N; first = first + 1) begin
      for (second = 0; second < CTX_N; second = second + 1) begin
        rank_first  = first[CTX_W-1:0] - pointer_reg;
        rank_second = second[CTX_W-1:0] - pointer_reg;
        if (waiting_reg[first] && waiting_reg[second]) begin
          ahead[first*CTX_N+second] = ahead_reg[first*CTX_N+second];
        end else if (waiting_reg[first] != waiting_reg[second]) begin
          ahead[first*CTX_N+second] = waiting_reg[first];
        end else begin
          ahead[first*CTX_N+second] = rank_first < rank_second;
        end
      end
    end
  end

  // credit after zero, one or two replenish steps
  always @* begin
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      weight[ctx] = $signed({{(SUM_W - WEIGHT_W) {1'b0}}, csr_weight[ctx*WEIGHT_W+:WEIGHT_W]});
      credit_wide[ctx] = {credit_reg[ctx][CREDIT_W-1], credit_reg[ctx]};
      one_quantum[ctx] = credit_wide[ctx] + weight[ctx];
      two_quanta[ctx] = one_quantum[ctx] + weight[ctx];
      positive[ctx] = credit_wide[ctx] > 0;
      positive_one[ctx] = one_quantum[ctx] > 0;
      positive_two[ctx] = two_quanta[ctx] > 0;
    end

    // an op turns urgent early enough that no op granted before it can hold the slot past
    // the wait limit
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      lead = 3'd0;
      for (other = 0; other < CTX_N; other = other + 1) begin
        if (other != ctx && op_slots[other*SLOTS_W+:SLOTS_W] - 3'd2 > lead) begin
          lead = op_slots[other*SLOTS_W+:SLOTS_W] - 3'd2;
        end
      end
      // an urgent grant overdraws the credit once; a context already overdrawn waits for its
      // replenish, so urgency cannot lift a flooding context above its share
      urgent_now[ctx] = op_eligible[ctx] & (credit_wide[ctx] > -OP_COST) &
                        ({1'b0, wait_reg[ctx]} + {2'b00, lead} >= {1'b0, URGENT_WAIT});
    end

    // replenish when no eligible context holds positive credit; a second step is
    // taken in the same cycle when one step still leaves every eligible context at zero
    replenish_now  = slot_free & (|op_eligible) & ~|(op_eligible & positive);
    double_quantum = replenish_now & ~|(op_eligible & positive_one);

    if (!replenish_now) begin
      positive_now = positive;
    end else if (double_quantum) begin
      positive_now = positive_two;
    end else begin
      positive_now = positive_one;
    end

    candidate = |urgent_now ? urgent_now : (op_eligible & positive_now);

    // the candidate whose op has been ready longest wins
    grant = {CTX_N{1'b0}};
    pointer_next = pointer_reg;
    for (step = 0; step < CTX_N; step = step + 1) begin
      grant[step] = slot_free & candidate[step] &
                    ~|(candidate & ~ahead[step*CTX_N+:CTX_N] & ~(1 << step));
      if (grant[step]) begin
        pointer_next = step[CTX_W-1:0] + {{(CTX_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // credit update
  always @* begin
    for (update = 0; update < CTX_N; update = update + 1) begin
      gained[update] = double_quantum ? two_quanta[update] : one_quantum[update];
      if (!replenish_now) begin
        gained[update] = credit_wide[update];
      end else if (!op_ready[update] && gained[update] > weight[update]) begin
        gained[update] = weight[update];
      end else if (gained[update] > CREDIT_MAX) begin
        gained[update] = CREDIT_MAX;
      end

      charged[update] = grant[update] ? gained[update] - OP_COST : gained[update];
      if (charged[update] < CREDIT_MIN) begin
        charged[update] = CREDIT_MIN;
      end

      if (activate[update]) begin
        credit_next[update] = weight[update][CREDIT_W-1:0];
      end else begin
        credit_next[update] = charged[update][CREDIT_W-1:0];
      end

      // cycles spent oldest and unselected
      if (flush[update] || grant[update] || !op_oldest[update]) begin
        wait_next[update] = {WAIT_W{1'b0}};
      end else if (wait_reg[update] != URGENT_WAIT) begin
        wait_next[update] = wait_reg[update] + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else begin
        wait_next[update] = wait_reg[update];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < CTX_N; entry = entry + 1) begin
        credit_reg[entry] <= {CREDIT_W{1'b0}};
        wait_reg[entry]   <= {WAIT_W{1'b0}};
      end
      pointer_reg <= {CTX_W{1'b0}};
      waiting_reg <= {CTX_N{1'b0}};
      ahead_reg   <= {(CTX_N * CTX_N) {1'b0}};
    end else begin
      for (entry = 0; entry < CTX_N; entry = entry + 1) begin
        credit_reg[entry] <= credit_next[entry];
        wait_reg[entry]   <= wait_next[entry];
      end
      pointer_reg <= pointer_next;
      waiting_reg <= op_ready & ~grant & ~flush;
      ahead_reg   <= ahead;
    end
  end

endmodule
