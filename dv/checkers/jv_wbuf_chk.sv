`include "jv_defs.vh"

// write-buffer entries across a flush of their context: an entry whose op has committed stays,
// and its drain is made in the flush cycle as in any other, while an entry of an uncommitted op
// is dropped in the flush cycle without a drain
module jv_wbuf_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             `JV_CTX_N-1:0] flush,
    input wire [             `JV_CTX_N-1:0] commit_now,
    input wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [            `JV_PREG_N-1:0] free_return,
    // only the context, reorder index and destination of the tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            `JV_XTAG_W-1:0] cvt_out_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            `JV_PORT_N-1:0] buffer_insert,
    input wire [          2*`JV_PORT_N-1:0] buffer_valid,
    input wire [2*`JV_PORT_N*`JV_ROW_W-1:0] buffer_row,
    input wire [            `JV_PORT_N-1:0] drain,
    input wire [  `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row
);

  localparam PREG_N = `JV_PREG_N;
  localparam PORT_N = `JV_PORT_N;
  localparam BANK_N = `JV_BANK_N;
  localparam ROW_W = `JV_ROW_W;
  localparam CTX_W = `JV_CTX_W;
  localparam ROB_W = `JV_ROB_W;

  // results of each register half waiting in a write buffer, with the op that wrote them
  logic [1:0] waiting[PREG_N];
  logic [CTX_W-1:0] owner_ctx[PREG_N];
  logic [ROB_W-1:0] owner_rob[PREG_N];
  logic committed[PREG_N];
  logic [1:0] keep_expected[PREG_N];
  logic [1:0] drop_expected[PREG_N];

  function automatic int half_port(input int preg, input int half);
    return 2 * (preg % BANK_N) + half;
  endfunction

  function automatic logic held(input int preg, input int half);
    int port;
    port = half_port(preg, half);
    held = 1'b0;
    for (int entry = 0; entry < 2; entry++) begin
      held |= buffer_valid[2*port+entry] &&
          int'(buffer_row[(2*port+entry)*ROW_W+:ROW_W]) == preg / BANK_N;
    end
  endfunction

  function automatic logic drained(input int preg, input int half);
    int port;
    port = half_port(preg, half);
    return drain[port] && int'(vrf_wr_row[port*ROW_W+:ROW_W]) == preg / BANK_N;
  endfunction

  wire [CTX_W-1:0] insert_ctx = cvt_out_tag[`JV_XTAG_CTX];
  wire [ROB_W-1:0] insert_rob = cvt_out_tag[`JV_XTAG_ROB];
  wire [`JV_PREG_W-1:0] insert_pd = cvt_out_tag[`JV_XTAG_PD];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int preg = 0; preg < PREG_N; preg++) begin
        waiting[preg] <= '0;
        committed[preg] <= 1'b0;
        keep_expected[preg] <= '0;
        drop_expected[preg] <= '0;
      end
    end else begin
      for (int preg = 0; preg < PREG_N; preg++) begin
        logic [1:0] still;
        logic flushed;
        still   = waiting[preg];
        flushed = flush[owner_ctx[preg]];
        keep_expected[preg] <= '0;
        drop_expected[preg] <= '0;
        for (int half = 0; half < 2; half++) begin
          if (keep_expected[preg][half]) begin
            a_committed_kept :
            assert (held(preg, half))
            else
              $error(
                  "p%0d half %0d: committed result left its write buffer at a flush without a drain",
                  preg,
                  half
              );
          end
          if (drop_expected[preg][half]) begin
            a_uncommitted_dropped :
            assert (!held(preg, half))
            else
              $error("p%0d half %0d: result of a squashed op kept in its write buffer", preg, half);
          end
          if (waiting[preg][half] && flushed) begin
            if (committed[preg]) begin
              keep_expected[preg][half] <= !drained(preg, half);
            end else begin
              a_squashed_not_drained :
              assert (!drained(preg, half))
              else $error("p%0d half %0d: result of a squashed op drained", preg, half);
              drop_expected[preg][half] <= 1'b1;
              still[half] = 1'b0;
            end
          end
          if (drained(preg, half) || free_return[preg]) still[half] = 1'b0;
        end

        if (commit_now[owner_ctx[preg]] && rob_head[owner_ctx[preg]*ROB_W+:ROB_W] == owner_rob[preg]) begin
          committed[preg] <= 1'b1;
        end
        for (int half = 0; half < 2; half++) begin
          if (buffer_insert[half_port(preg, half)] && int'(insert_pd) == preg) begin
            still[half] = 1'b1;
            owner_ctx[preg] <= insert_ctx;
            owner_rob[preg] <= insert_rob;
            committed[preg] <= 1'b0;
          end
        end
        waiting[preg] <= still;
      end
    end
  end

  // a committed result kept across its context's flush
  logic kept_seen;
  always_comb begin
    kept_seen = 1'b0;
    for (int preg = 0; preg < PREG_N; preg++) kept_seen |= keep_expected[preg] != '0;
  end

  c_kept_across_flush :
  cover property (@(posedge clk) disable iff (!rst_n) kept_seen);

endmodule

bind jv_top jv_wbuf_chk u_wbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .commit_now   (u_rename.commit_now),
    .rob_head     (rob_head),
    .free_return  (free_return),
    .cvt_out_tag  (cvt_out_tag),
    .buffer_insert(u_sched.buffer_insert),
    .buffer_valid (u_sched.buffer_valid),
    .buffer_row   (u_sched.buffer_row),
    .drain        (u_sched.drain),
    .vrf_wr_row   (vrf_wr_row)
);
