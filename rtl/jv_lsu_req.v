`include "jv_defs.vh"

module jv_lsu_req (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             `JV_CTX_N-1:0] req_wr_en,
    input  wire [   `JV_CTX_N*`JV_OPC_W-1:0] req_opcode,
    input  wire [   `JV_CTX_N*`JV_TAG_W-1:0] req_tag,
    input  wire [    `JV_CTX_N*`JV_VA_W-1:0] req_base,
    input  wire [`JV_CTX_N*`JV_STRIDE_W-1:0] req_stride,
    input  wire [  `JV_CTX_N*`JV_MARK_W-1:0] req_mark,
    output wire [             `JV_CTX_N-1:0] req_afull,
    output wire [             `JV_CTX_N-1:0] req_full,
    input  wire [             `JV_CTX_N-1:0] trap_valid,
    input  wire [             `JV_CTX_N-1:0] trap_ack,
    output wire [             `JV_CTX_N-1:0] kill,
    output wire [             `JV_CTX_N-1:0] head_valid,
    output wire [   `JV_CTX_N*`JV_REQ_W-1:0] head_req,
    input  wire [             `JV_CTX_N-1:0] head_pop,
    output wire [             `JV_CTX_N-1:0] index_wr,
    output wire [             `JV_CTX_N-1:0] index_wr_word,
    output wire [             `JV_CTX_N-1:0] index_wr_live,
    output wire [             `JV_CTX_N-1:0] err_overflow,
    output wire [             `JV_CTX_N-1:0] req_idle
);

  localparam CTX_N = `JV_CTX_N;
  localparam OPC_W = `JV_OPC_W;
  localparam TAG_W = `JV_TAG_W;
  localparam VA_W = `JV_VA_W;
  localparam STRIDE_W = `JV_STRIDE_W;
  localparam MARK_W = `JV_MARK_W;
  localparam REQ_W = `JV_REQ_W;
  localparam DEPTH = `JV_LSU_REQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = `JV_LSU_REQ_CNT_W;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [CNT_W-1:0] AFULL_COUNT = DEPTH - `JV_LSU_REQ_AFULL_FREE;

  // per-context state, flattened so the checker can bind to it
  reg  [CTX_N*CNT_W-1:0] count_reg;
  reg  [CTX_N*CNT_W-1:0] count_next;
  reg  [CTX_N*PTR_W-1:0] wr_ptr_reg;
  reg  [CTX_N*PTR_W-1:0] wr_ptr_next;
  reg  [CTX_N*PTR_W-1:0] rd_ptr_reg;
  reg  [CTX_N*PTR_W-1:0] rd_ptr_next;
  reg  [CTX_N*DEPTH-1:0] live_reg;
  reg  [CTX_N*DEPTH-1:0] live_next;
  reg  [      CTX_N-1:0] trap_seen_reg;
  reg  [      CTX_N-1:0] trap_ack_seen_reg;
  reg  [      CTX_N-1:0] kill_reg;
  reg  [      CTX_N-1:0] overflow_reg;
  reg  [      CTX_N-1:0] index_wr_reg;
  reg  [      CTX_N-1:0] index_wr_word_reg;
  reg  [      CTX_N-1:0] index_wr_live_reg;
  wire [      CTX_N-1:0] indexed;
  wire [      CTX_N-1:0] word;
  wire [      CTX_N-1:0] taken;

  wire [      CTX_N-1:0] write;
  wire [      CTX_N-1:0] full;
  wire [      CTX_N-1:0] accept;
  wire [      CTX_N-1:0] pop;
  wire [      CTX_N-1:0] trap_first;
  wire [CTX_N*REQ_W-1:0] request;

  // decode, and the entries
  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [OPC_W-1:0] opcode = req_opcode[c*OPC_W+:OPC_W];
      wire [CNT_W-1:0] count = count_reg[c*CNT_W+:CNT_W];
      wire             unit = (opcode == `JV_OPC_LD) || (opcode == `JV_OPC_ST);
      reg  [REQ_W-1:0] decoded;
      reg  [REQ_W-1:0] entry_reg                                               [0:DEPTH-1];

      // a unit-stride op is handled as 32 elements of 16 bits
      always @* begin
        decoded = {REQ_W{1'b0}};
        decoded[`JV_REQ_KIND] = unit ? (opcode == `JV_OPC_ST) : opcode[`JV_OPC_STORE_BIT];
        decoded[`JV_REQ_MODE] = unit ? `JV_MODE_UNIT :
            (opcode[`JV_OPC_INDEXED_BIT] ? `JV_MODE_INDEXED : `JV_MODE_STRIDED);
        decoded[`JV_REQ_SIZE] = unit ? `JV_SIZE_HALF : opcode[`JV_OPC_WORD_BIT];
        decoded[`JV_REQ_LIVE] = req_mark[c*MARK_W+:MARK_W] == `JV_MARK_TAKEN;
        decoded[`JV_REQ_TAG] = req_tag[c*TAG_W+:TAG_W];
        decoded[`JV_REQ_BASE] = req_base[c*VA_W+:VA_W];
        decoded[`JV_REQ_STRIDE] = req_stride[c*STRIDE_W+:STRIDE_W];
      end

      assign request[c*REQ_W+:REQ_W] = decoded;
      assign indexed[c] = (opcode[OPC_W-1:`JV_OPC_MEM_BIT] == 2'b01) && opcode[`JV_OPC_INDEXED_BIT];
      assign word[c] = opcode[`JV_OPC_WORD_BIT];
      assign taken[c] = decoded[`JV_REQ_LIVE];
      assign write[c] = rst_n && req_wr_en[c];
      assign full[c] = count == FULL_COUNT;
      assign accept[c] = write[c] && !full[c];
      assign pop[c] = head_pop[c] && head_valid[c];

      // the live bit is kept apart, so a kill can clear every entry at once
      always @(posedge clk) begin
        if (accept[c]) begin
          entry_reg[wr_ptr_reg[c*PTR_W+:PTR_W]] <= decoded;
        end
      end

      assign head_req[c*REQ_W+:REQ_W] = {
        entry_reg[rd_ptr_reg[c*PTR_W+:PTR_W]][REQ_W-1:`JV_REQ_LIVE+1],
        live_reg[c*DEPTH+rd_ptr_reg[c*PTR_W+:PTR_W]] && !kill_reg[c],
        entry_reg[rd_ptr_reg[c*PTR_W+:PTR_W]][`JV_REQ_LIVE-1:0]
      };
      assign head_valid[c] = rst_n && (count != {CNT_W{1'b0}});
      assign req_afull[c] = !rst_n || (count >= AFULL_COUNT);
      assign req_full[c] = !rst_n || full[c];
      assign req_idle[c] = count == {CNT_W{1'b0}};
    end
  endgenerate

  // first cycle of a trap record: trap_valid rises, or stays high past an ack
  assign trap_first = trap_valid & (~trap_seen_reg | trap_ack_seen_reg);

  // queue control
  always @* begin : queue_control
    integer ctx;
    integer entry;

    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
      count_next[ctx*CNT_W+:CNT_W] = count_reg[ctx*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, accept[ctx]} - {{(CNT_W - 1) {1'b0}}, pop[ctx]};
      wr_ptr_next[ctx*PTR_W+:PTR_W] = wr_ptr_reg[ctx*PTR_W+:PTR_W] +
          {{(PTR_W - 1) {1'b0}}, accept[ctx]};
      rd_ptr_next[ctx*PTR_W+:PTR_W] = rd_ptr_reg[ctx*PTR_W+:PTR_W] +
          {{(PTR_W - 1) {1'b0}}, pop[ctx]};

      // a kill clears every entry held, and an op written in the kill cycle keeps its mark
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        live_next[ctx*DEPTH+entry] = live_reg[ctx*DEPTH+entry] && !kill_reg[ctx];
        if (accept[ctx] && (wr_ptr_reg[ctx*PTR_W+:PTR_W] == entry[PTR_W-1:0])) begin
          live_next[ctx*DEPTH+entry] = request[ctx*REQ_W+`JV_REQ_LIVE];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg         <= {(CTX_N * CNT_W) {1'b0}};
      wr_ptr_reg        <= {(CTX_N * PTR_W) {1'b0}};
      rd_ptr_reg        <= {(CTX_N * PTR_W) {1'b0}};
      live_reg          <= {(CTX_N * DEPTH) {1'b0}};
      trap_seen_reg     <= {CTX_N{1'b0}};
      trap_ack_seen_reg <= {CTX_N{1'b0}};
      kill_reg          <= {CTX_N{1'b0}};
      overflow_reg      <= {CTX_N{1'b0}};
      index_wr_reg      <= {CTX_N{1'b0}};
    end else begin
      count_reg         <= count_next;
      wr_ptr_reg        <= wr_ptr_next;
      rd_ptr_reg        <= rd_ptr_next;
      live_reg          <= live_next;
      trap_seen_reg     <= trap_valid;
      trap_ack_seen_reg <= trap_ack;
      kill_reg          <= trap_first;
      overflow_reg      <= write & full;
      index_wr_reg      <= accept & indexed;
    end
  end

  // every indexed op stored owes one index packet, whatever its mark
  always @(posedge clk) begin
    index_wr_word_reg <= word;
    index_wr_live_reg <= taken;
  end

  assign kill          = kill_reg;
  assign err_overflow  = overflow_reg;
  assign index_wr      = index_wr_reg;
  assign index_wr_word = index_wr_word_reg;
  assign index_wr_live = index_wr_live_reg;

endmodule
