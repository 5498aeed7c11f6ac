`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_fma_head (
    input  wire                              flush,
    input  wire                              push,
    input  wire                              head_valid,
    input  wire                              hold,
    // the rounding mode and the scalar are read only at issue
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              `JV_FQ_W-1:0] head_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          2*`JV_PREG_N-1:0] ready,
    input  wire [`JV_SUM_W*2*`JV_PREG_N-1:0] summary,
    input  wire [            `JV_PORT_N-1:0] note,
    input  wire [  `JV_PORT_N*`JV_ROW_W-1:0] note_row,
    input  wire [                       1:0] note_buffered,
    input  wire [            `JV_PREG_W-1:0] note_buffered_pd,
    input  wire [                       1:0] resv_valid,
    input  wire [          2*`JV_PREG_W-1:0] resv_pd,
    input  wire [            `JV_BANK_N-1:0] block_rd_bank,
    input  wire [            `JV_BANK_N-1:0] block_wr_bank,
    input  wire [            `JV_BANK_N-1:0] cvt_wr_bank,
    input  wire [            `JV_BANK_N-1:0] cvt_urgent_rd_bank,
    input  wire [            `JV_BANK_N-1:0] cvt_urgent_wr_bank,
    input  wire                              urgent,
    input  wire [             `JV_CTX_N-1:0] claim_select,
    input  wire [  `JV_CTX_N*`JV_PORT_N-1:0] claim_ports,
    input  wire [             `JV_ROB_W-1:0] rob_head,
    input  wire                              rob_head_valid,
    output reg                               op_ready,
    output reg                               op_soon,
    output reg                               op_later,
    output reg                               op_eligible,
    output reg                               op_oldest,
    output reg                               blocked,
    output reg                               mem_blocked,
    output reg                               cvt_claimed,
    output reg                               held_eligible,
    output reg  [           `JV_SLOTS_W-1:0] slots,
    output wire [            `JV_PORT_N-1:0] first_ports,
    output wire [                       3:0] first_plan,
    output wire [            `JV_PORT_N-1:0] first_ports_a,
    output wire [            `JV_PORT_N-1:0] first_ports_b,
    output wire [            `JV_PORT_N-1:0] first_ports_c,
    output reg  [  `JV_PORT_N*`JV_ROW_W-1:0] first_rows,
    output wire                              first_claimed,
    output reg                               predict
);

  localparam PREG_W = `JV_PREG_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam ROB_W = `JV_ROB_W;
  localparam PHASE_W = `JV_PHASE_W;
  localparam KIND_W = `JV_FQ_KIND_W;
  localparam [KIND_W-1:0] KIND_FMAW_VF = `JV_FQ_KIND_FMAW_VF;
  localparam [KIND_W-1:0] KIND_FMA_VV = `JV_FQ_KIND_FMA_VV;

  function automatic [BANK_N-1:0] bank_bit;
    input [BANK_W-1:0] bank;
    begin
      bank_bit = {{(BANK_N - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  // halves written in this cycle, which are ready in the next
  function automatic [1:0] halves_noted;
    input [`JV_PORT_N-1:0] written;
    input [`JV_PORT_N*`JV_ROW_W-1:0] rows;
    input [PREG_W-1:0] preg;
    integer half;
    begin
      for (half = 0; half < 2; half = half + 1) begin
        halves_noted[half] = written[{preg[BANK_W-1:0], half[0]}] &
            (rows[{preg[BANK_W-1:0], half[0]}*`JV_ROW_W+:`JV_ROW_W] == preg[PREG_W-1:BANK_W]);
      end
    end
  endfunction

  function automatic [1:0] halves_ready;
    input [2*`JV_PREG_N-1:0] bits;
    input [PREG_W-1:0] preg;
    begin
      halves_ready = bits[{preg, 1'b0}+:2];
    end
  endfunction

  // a summary bit set in either half of a register
  function automatic summary_any;
    input [`JV_SUM_W*2*`JV_PREG_N-1:0] bits;
    input [PREG_W-1:0] preg;
    input integer which;
    begin
      summary_any = bits[`JV_SUM_W*{preg, 1'b0}+which] | bits[`JV_SUM_W*{preg, 1'b1}+which];
    end
  endfunction

  wire [    KIND_W-1:0] kind = head_entry[`JV_FQ_KIND+:KIND_W];
  wire                  fmaw = kind != KIND_FMA_VV;
  wire                  vf = kind == KIND_FMAW_VF;
  wire [    PREG_W-1:0] pa0 = head_entry[`JV_FQ_PA0+:PREG_W];
  wire [    PREG_W-1:0] pb = head_entry[`JV_FQ_PB+:PREG_W];
  wire [    PREG_W-1:0] pc0 = head_entry[`JV_FQ_PC0+:PREG_W];
  wire [    PREG_W-1:0] pc1 = head_entry[`JV_FQ_PC1+:PREG_W];
  wire [    BANK_W-1:0] bank_d0 = head_entry[`JV_FQ_PD0+:BANK_W];
  wire [    BANK_W-1:0] bank_d1 = head_entry[`JV_FQ_PD1+:BANK_W];

  // read plans of the first read cycle and of both groups
  wire [   PHASE_W-1:0] last_phase0;
  wire [   PHASE_W-1:0] last_phase1;
  wire [`JV_PORT_N-1:0] ports_a;
  wire [`JV_PORT_N-1:0] ports_b;
  wire [`JV_PORT_N-1:0] ports_c;
  wire [           3:0] plan0;
  // group 1 needs only its last phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           3:0] plan1;
  wire [`JV_PORT_N-1:0] ports1_a;
  wire [`JV_PORT_N-1:0] ports1_b;
  wire [`JV_PORT_N-1:0] ports1_c;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sched_fma_plan u_plan0 (
      .kind      (kind),
      .bank_a    (pa0[BANK_W-1:0]),
      .bank_b    (pb[BANK_W-1:0]),
      .bank_c    (pc0[BANK_W-1:0]),
      .group     (1'b0),
      .phase     ({PHASE_W{1'b0}}),
      .plan      (plan0),
      .last_phase(last_phase0),
      .ports_a   (ports_a),
      .ports_b   (ports_b),
      .ports_c   (ports_c)
  );

  jv_sched_fma_plan u_plan1 (
      .kind      (kind),
      .bank_a    (pa0[BANK_W-1:0]),
      .bank_b    (pb[BANK_W-1:0]),
      .bank_c    (pc1[BANK_W-1:0]),
      .group     (1'b1),
      .phase     ({PHASE_W{1'b0}}),
      .plan      (plan1),
      .last_phase(last_phase1),
      .ports_a   (ports1_a),
      .ports_b   (ports1_b),
      .ports_c   (ports1_c)
  );

  assign first_ports   = ports_a | ports_b | ports_c;
  assign first_plan    = plan0;
  assign first_ports_a = ports_a;
  assign first_ports_b = ports_b;
  assign first_ports_c = ports_c;

  // rows of the first read cycle on each port
  integer row_port;

  always @* begin
    for (row_port = 0; row_port < `JV_PORT_N; row_port = row_port + 1) begin
      if (ports_a[row_port]) begin
        first_rows[row_port*`JV_ROW_W+:`JV_ROW_W] = pa0[PREG_W-1:BANK_W];
      end else if (ports_b[row_port]) begin
        first_rows[row_port*`JV_ROW_W+:`JV_ROW_W] = pb[PREG_W-1:BANK_W];
      end else begin
        first_rows[row_port*`JV_ROW_W+:`JV_ROW_W] = pc0[PREG_W-1:BANK_W];
      end
    end
  end

  // first read cycle against every convert head's ports
  reg [`JV_CTX_N-1:0] claim_meets;
  integer claimer;

  always @* begin
    for (claimer = 0; claimer < `JV_CTX_N; claimer = claimer + 1) begin
      claim_meets[claimer] = |(first_ports & claim_ports[claimer*`JV_PORT_N+:`JV_PORT_N]);
    end
  end

  assign first_claimed = |(claim_select & claim_meets);

  reg sources_ready;
  reg cvt_blocked;
  reg [BANK_N-1:0] read_banks;
  reg [BANK_N-1:0] write_banks;
  reg [4*PREG_W-1:0] sources;
  reg [3:0] source_used;
  reg [3:0] source_soon;
  reg [3:0] source_later;
  integer source;

  always @* begin
    sources_ready = head_valid & (&halves_ready(ready, pa0)) & (&halves_ready(ready, pc0)) &
        (vf | (&halves_ready(ready, pb))) & (~fmaw | (&halves_ready(ready, pc1)));
    op_ready = sources_ready & ~hold;

    read_banks = bank_bit(pa0[BANK_W-1:0]) | bank_bit(pc0[BANK_W-1:0]) |
        (vf ? {BANK_N{1'b0}} : bank_bit(pb[BANK_W-1:0])) |
        (fmaw ? bank_bit(pc1[BANK_W-1:0]) : {BANK_N{1'b0}});
    write_banks = bank_bit(bank_d0) | (fmaw ? bank_bit(bank_d1) : {BANK_N{1'b0}});

    // ready in one or two cycles, from the writes of this cycle, a convert result entering a
    // write buffer, the fma writeback of the next cycle and a dispatch into an empty queue
    sources = {pc1, pc0, pb, pa0};
    source_used = {fmaw, 1'b1, ~vf, 1'b1};
    for (source = 0; source < 4; source = source + 1) begin
      source_soon[source] = ~source_used[source] |
          (&(halves_ready(ready, sources[source*PREG_W+:PREG_W]) |
             halves_noted(note, note_row, sources[source*PREG_W+:PREG_W]) |
             ((note_buffered_pd == sources[source*PREG_W+:PREG_W]) ? note_buffered : 2'b00))) |
          (resv_valid[0] & (resv_pd[0+:PREG_W] == sources[source*PREG_W+:PREG_W]));
      source_later[source] = source_soon[source] |
          (resv_valid[1] & (resv_pd[PREG_W+:PREG_W] == sources[source*PREG_W+:PREG_W]));
    end
    op_soon = ~flush & ((head_valid & ~sources_ready & (&source_soon)) | (push & ~head_valid));
    op_later = ~flush & head_valid & ~sources_ready & (&source_later) & ~(&source_soon);

    // an aged convert holds off new writes to its bank, and an urgent convert new reads and
    // writes of its banks, but neither holds an urgent oldest op
    mem_blocked = |(read_banks & block_rd_bank) | |(write_banks & block_wr_bank);
    cvt_claimed = |(read_banks & cvt_urgent_rd_bank) | |(write_banks & cvt_urgent_wr_bank);
    cvt_blocked = (|(write_banks & cvt_wr_bank) | cvt_claimed) & ~urgent;
    blocked = hold | mem_blocked | cvt_blocked;
    op_eligible = op_ready & ~flush & ~blocked;
    held_eligible = sources_ready & ~flush & ~mem_blocked & ~cvt_blocked;
  end

  // predicted overflow from the exponent summaries of the sources: a bf16 product operand
  // with a field of 190 or more in any slot, an fp32 one in an odd slot, an addend of 254 or
  // more in an odd slot
  localparam [7:0] FIELD_PRODUCT = 8'd190;
  wire [7:0] scalar_field = head_entry[`JV_FQ_SCALAR+7+:8];
  reg predict_a;
  reg predict_b;
  reg predict_c;

  always @* begin
    if (fmaw) begin
      predict_a = summary_any(summary, pa0, `JV_SUM_E190) | summary_any(summary, pa0, `JV_SUM_O190);
      predict_b = vf ? (scalar_field >= FIELD_PRODUCT) :
          (summary_any(summary, pb, `JV_SUM_E190) | summary_any(summary, pb, `JV_SUM_O190));
      predict_c = summary_any(summary, pc0, `JV_SUM_O254) | summary_any(summary, pc1, `JV_SUM_O254);
    end else begin
      predict_a = summary_any(summary, pa0, `JV_SUM_O190);
      predict_b = summary_any(summary, pb, `JV_SUM_O190);
      predict_c = summary_any(summary, pc0, `JV_SUM_O254);
    end
    predict = head_valid & head_entry[`JV_FQ_TRAP_EN] & (predict_a | predict_b | predict_c);
  end

  // the urgent rule reads these, so they stay apart from the test above that it feeds
  always @* begin
    op_oldest = head_valid & rob_head_valid & (rob_head == head_entry[`JV_FQ_ROB+:ROB_W]);

    // read cycles the op holds the slot for, two to six
    if (!head_valid) begin
      slots = 3'd2;
    end else if (kind == KIND_FMA_VV) begin
      slots = {1'b0, last_phase0} + 3'd1;
    end else begin
      slots = {1'b0, last_phase0} + {1'b0, last_phase1} + 3'd2;
    end
  end

endmodule
