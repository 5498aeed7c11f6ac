`include "jv_defs.vh"

module jv_sched (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              disp_valid,
    input  wire [            `JV_DISP_W-1:0] disp_bus,
    output wire [             `JV_CTX_N-1:0] fma_room,
    output wire [             `JV_CTX_N-1:0] cvt_room,
    input  wire [             `JV_CTX_N-1:0] flush,
    input  wire [`JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input  wire [  `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit,
    input  wire [   `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input  wire [             `JV_CTX_N-1:0] rob_head_valid,
    input  wire [            `JV_PREG_N-1:0] free_return,
    output wire [            `JV_PORT_N-1:0] vrf_rd_en,
    output reg  [  `JV_PORT_N*`JV_ROW_W-1:0] vrf_rd_row,
    input  wire [ `JV_PORT_N*`JV_HALF_W-1:0] vrf_rd_data,
    output reg  [            `JV_PORT_N-1:0] vrf_wr_en,
    output reg  [  `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row,
    output reg  [ `JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data,
    output wire                              fma_in_valid,
    output wire [            `JV_XTAG_W-1:0] fma_in_tag,
    output wire [              `JV_RM_W-1:0] fma_in_rm,
    output wire [              `JV_VLEN-1:0] fma_in_a,
    output wire [              `JV_VLEN-1:0] fma_in_b,
    output wire [              `JV_VLEN-1:0] fma_in_c,
    input  wire                              fma_mark,
    input  wire                              fma_out_valid,
    input  wire [            `JV_XTAG_W-1:0] fma_out_tag,
    input  wire [              `JV_VLEN-1:0] fma_out_result,
    input  wire [            `JV_FLAG_W-1:0] fma_out_flags,
    input  wire                              fma_out_ovf,
    input  wire [            `JV_LANE_W-1:0] fma_out_ovf_lane,
    output wire                              cvt_in_valid,
    output wire [            `JV_XTAG_W-1:0] cvt_in_tag,
    output wire [            `JV_CVTK_W-1:0] cvt_in_kind,
    output wire [              `JV_RM_W-1:0] cvt_in_rm,
    output wire [              `JV_VLEN-1:0] cvt_in_data,
    input  wire                              cvt_out_valid,
    input  wire [            `JV_XTAG_W-1:0] cvt_out_tag,
    input  wire [            `JV_CVTK_W-1:0] cvt_out_kind,
    input  wire [              `JV_VLEN-1:0] cvt_out_result,
    input  wire [            `JV_FLAG_W-1:0] cvt_out_flags,
    input  wire                              cvt_out_ovf,
    input  wire [            `JV_LANE_W-1:0] cvt_out_ovf_lane,
    input  wire                              ld_wr_req,
    input  wire [            `JV_PREG_W-1:0] ld_wr_pd,
    input  wire                              ld_wr_half,
    input  wire [            `JV_HALF_W-1:0] ld_wr_data,
    input  wire                              ld_wr_aged,
    output wire                              ld_wr_gnt,
    input  wire                              st_rd_req,
    input  wire [            `JV_PREG_W-1:0] st_rd_pd,
    input  wire                              st_rd_half,
    input  wire                              st_rd_aged,
    output wire                              st_rd_gnt,
    output wire [            `JV_HALF_W-1:0] st_rd_data,
    output wire                              fma_done_valid,
    output wire [            `JV_DONE_W-1:0] fma_done,
    output wire                              cvt_done_valid,
    output wire [            `JV_DONE_W-1:0] cvt_done,
    output wire [             `JV_CTX_N-1:0] ev_fma_slot,
    output wire [             `JV_CTX_N-1:0] ev_cvt_group,
    output wire [             `JV_CTX_N-1:0] ev_fma_lost
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam PORT_N = `JV_PORT_N;
  localparam PORT_W = BANK_W + 1;
  localparam ROW_N = `JV_ROW_N;
  localparam ROW_W = `JV_ROW_W;
  localparam HALF_W = `JV_HALF_W;
  localparam CNT_W = $clog2(`JV_UQ_DEPTH) + 1;
  localparam RESV_N = 7;
  localparam RESV_AHEAD = 4;
  localparam SUM_W = `JV_SUM_W;

  function automatic [BANK_N-1:0] port_banks;
    input [PORT_N-1:0] ports;
    integer bank;
    begin
      for (bank = 0; bank < BANK_N; bank = bank + 1) begin
        port_banks[bank] = ports[2*bank] | ports[2*bank+1];
      end
    end
  endfunction

  function automatic [HALF_W-1:0] port_data;
    input [PORT_N*HALF_W-1:0] data;
    input [PORT_W-1:0] port;
    begin
      port_data = data[port*HALF_W+:HALF_W];
    end
  endfunction

  // memory path requests and the bank halves their aged forms reserve
  wire [PORT_W-1:0] ld_port = {ld_wr_pd[BANK_W-1:0], ld_wr_half};
  wire [PORT_W-1:0] st_port = {st_rd_pd[BANK_W-1:0], st_rd_half};
  wire [      PORT_N-1:0] ld_block_port = (ld_wr_req & ld_wr_aged) ?
                                          ({{(PORT_N - 1) {1'b0}}, 1'b1} << ld_port) :
                                          {PORT_N{1'b0}};
  wire [      PORT_N-1:0] st_block_port = (st_rd_req & st_rd_aged) ?
                                          ({{(PORT_N - 1) {1'b0}}, 1'b1} << st_port) :
                                          {PORT_N{1'b0}};

  // ready bits, two per physical register
  reg [2*PREG_N-1:0] ready_reg;
  reg [2*PREG_N-1:0] ready_next;

  // exponent summaries, three per register half
  reg [SUM_W*2*PREG_N-1:0] summary_reg;
  reg [SUM_W*2*PREG_N-1:0] summary_next;

  // fma side
  wire [BANK_N-1:0] cvt_block_wr_bank;
  wire [BANK_N-1:0] cvt_urgent_rd_bank;
  wire [BANK_N-1:0] cvt_urgent_wr_bank;
  wire [PORT_N-1:0] fma_urgent_hold_port;
  wire [PORT_N-1:0] fma_rd_en_next;
  wire [PORT_N-1:0] fma_hold_port;
  wire [PORT_N-1:0] cvt_rd_en_next;
  wire [CTX_N-1:0] cvt_grant;
  wire [CTX_N*PORT_N-1:0] cvt_claim_ports;
  wire [3:0] cvt_pipe_valid;
  wire [4*PREG_W-1:0] cvt_pipe_pd;
  wire [7:0] cvt_pipe_halves;
  wire [CTX_N*PREG_W-1:0] cvt_head_pd;
  wire [CTX_N*2-1:0] cvt_head_halves;
  wire [PORT_N*ROW_W-1:0] fma_rd_row_next;
  wire [RESV_N-1:0] resv_valid;
  // the state below is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESV_N*BANK_W-1:0] resv_bank;
  wire [RESV_N*CTX_W-1:0] resv_ctx;
  wire [CTX_N*CNT_W-1:0] fma_queue_count;
  wire [CTX_N-1:0] fma_grant;
  wire fma_slot_busy;
  wire [CTX_W-1:0] fma_slot_ctx;
  wire [1:0] fma_pipe_valid;
  wire [2*CTX_W-1:0] fma_pipe_ctx;
  wire [CTX_N-1:0] fma_keep;
  wire [CTX_N-1:0] fma_held;
  wire [CTX_N-1:0] fma_empty_grant;
  wire [CTX_N-1:0] fma_free_grant;
  wire [CTX_N-1:0] fma_head_eligible;
  wire [CTX_N*PORT_N-1:0] fma_head_ports;
  /* verilator lint_on UNUSEDSIGNAL */

  // register-file writes of this cycle, each a readiness notice for the half it writes, except
  // a drain
  reg [PORT_N-1:0] cvt_write;
  wire [PORT_N-1:0] drain;
  wire [PORT_N-1:0] port_read;
  wire [PORT_N-1:0] drain_meets_read;
  reg [PORT_N-1:0] load_write;

  // halves of the arriving convert result that enter a write buffer. they turn ready, give
  // their notice and write their summaries now, as a direct write would have
  wire [1:0] buffered_halves;
  wire [PREG_W-1:0] arrive_pd = cvt_out_tag[`JV_XTAG_PD];

  // read data of each port, from its write buffer when the read hit an entry
  reg [PORT_N*HALF_W-1:0] read_data;

  jv_sched_fma u_fma (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .csr_weight        (csr_weight),
      .csr_turn_limit    (csr_turn_limit),
      .rob_head          (rob_head),
      .rob_head_valid    (rob_head_valid),
      .disp_valid        (disp_valid),
      .disp_bus          (disp_bus),
      .fma_room          (fma_room),
      .ready             (ready_reg),
      .summary           (summary_reg),
      .block_rd_bank     (port_banks(st_block_port)),
      .block_wr_bank     (port_banks(ld_block_port)),
      .cvt_wr_bank       (cvt_block_wr_bank),
      .cvt_urgent_rd_bank(cvt_urgent_rd_bank),
      .cvt_urgent_wr_bank(cvt_urgent_wr_bank),
      .claim_select      (cvt_grant),
      .claim_ports       (cvt_claim_ports),
      .cvt_pipe_valid    (cvt_pipe_valid),
      .cvt_pipe_pd       (cvt_pipe_pd),
      .cvt_pipe_halves   (cvt_pipe_halves),
      .cvt_head_pd       (cvt_head_pd),
      .cvt_head_halves   (cvt_head_halves),
      .fma_mark          (fma_mark),
      .wb_overflow       (fma_out_valid & fma_out_ovf),
      .note              (cvt_write | load_write),
      .note_row          (vrf_wr_row),
      .note_buffered     (buffered_halves),
      .note_buffered_pd  (arrive_pd),
      .hold_port         (fma_hold_port),
      .urgent_hold_port  (fma_urgent_hold_port),
      .rd_en_next        (fma_rd_en_next),
      .rd_row_next       (fma_rd_row_next),
      .rd_data           (read_data),
      .fma_in_valid      (fma_in_valid),
      .fma_in_tag        (fma_in_tag),
      .fma_in_rm         (fma_in_rm),
      .fma_in_a          (fma_in_a),
      .fma_in_b          (fma_in_b),
      .fma_in_c          (fma_in_c),
      .resv_valid        (resv_valid),
      .resv_bank         (resv_bank),
      .resv_ctx          (resv_ctx),
      .queue_count       (fma_queue_count),
      .grant             (fma_grant),
      .slot_busy         (fma_slot_busy),
      .slot_ctx          (fma_slot_ctx),
      .pipe_valid        (fma_pipe_valid),
      .pipe_ctx          (fma_pipe_ctx),
      .ev_fma_slot       (ev_fma_slot),
      .ev_fma_lost       (ev_fma_lost),
      .keep_turns        (fma_keep),
      .held              (fma_held),
      .empty_grant       (fma_empty_grant),
      .free_grant        (fma_free_grant),
      .head_eligible     (fma_head_eligible),
      .head_ports        (fma_head_ports)
  );

  // fma writeback, dropped in its context's flush cycle
  wire [       CTX_W-1:0] wb_ctx = fma_out_tag[`JV_XTAG_CTX];
  wire [      PREG_W-1:0] wb_pd = fma_out_tag[`JV_XTAG_PD];
  wire                    wb_valid = fma_out_valid & ~flush[wb_ctx];

  // convert side
  wire [PORT_N*ROW_W-1:0] cvt_rd_row_next;
  wire [    2*PORT_N-1:0] buffer_count;
  wire [      PORT_N-1:0] buffer_aged;
  wire                    arrive_valid;
  wire                    arrive_due;
  wire [             1:0] arrive_halves;
  wire [             1:0] arrive_direct;
  wire [      PORT_N-1:0] direct_next;
  // the state below is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ CTX_N*CNT_W-1:0] cvt_queue_count;
  wire [     4*CTX_W-1:0] cvt_pipe_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sched_cvt u_cvt (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .disp_valid      (disp_valid),
      .disp_bus        (disp_bus),
      .cvt_room        (cvt_room),
      .ready_next      (ready_next),
      .summary         (summary_reg),
      .rob_head        (rob_head),
      .rob_head_valid  (rob_head_valid),
      .hold_port       (fma_hold_port),
      .urgent_hold_port(fma_urgent_hold_port),
      .block_rd_port   (st_block_port),
      .block_wr_port   (ld_block_port),
      .resv_ahead_valid(resv_valid[RESV_AHEAD]),
      .resv_ahead_bank (resv_bank[RESV_AHEAD*BANK_W+:BANK_W]),
      .buffer_count    (buffer_count),
      .buffer_aged     (buffer_aged),
      .wb_valid        (wb_valid),
      .wb_pd           (wb_pd),
      .wb_ctx          (wb_ctx),
      .wb_result       (fma_out_result),
      .rd_data         (read_data),
      .rd_en_next      (cvt_rd_en_next),
      .claim_ports     (cvt_claim_ports),
      .rd_row_next     (cvt_rd_row_next),
      .cvt_in_valid    (cvt_in_valid),
      .cvt_in_tag      (cvt_in_tag),
      .cvt_in_kind     (cvt_in_kind),
      .cvt_in_rm       (cvt_in_rm),
      .cvt_in_data     (cvt_in_data),
      .cvt_out_valid   (cvt_out_valid),
      .arrive_valid    (arrive_valid),
      .arrive_due      (arrive_due),
      .arrive_halves   (arrive_halves),
      .arrive_direct   (arrive_direct),
      .direct_next     (direct_next),
      .block_wr_bank   (cvt_block_wr_bank),
      .urgent_rd_bank  (cvt_urgent_rd_bank),
      .urgent_wr_bank  (cvt_urgent_wr_bank),
      .queue_count     (cvt_queue_count),
      .grant           (cvt_grant),
      .pipe_valid      (cvt_pipe_valid),
      .pipe_ctx        (cvt_pipe_ctx),
      .pipe_pd         (cvt_pipe_pd),
      .pipe_halves     (cvt_pipe_halves),
      .head_pd         (cvt_head_pd),
      .head_halves     (cvt_head_halves),
      .ev_cvt_group    (ev_cvt_group)
  );

  // a narrowed group sits in the low half of the result whichever half it writes
  wire [ROW_W-1:0] arrive_row = arrive_pd[PREG_W-1:BANK_W];
  wire arrive_narrow = cvt_out_kind == `JV_CVTK_NARROW;
  wire [    2*HALF_W-1:0] arrive_data = arrive_narrow ?
                                        {cvt_out_result[0+:HALF_W], cvt_out_result[0+:HALF_W]} :
                                        cvt_out_result;
  reg [PORT_N-1:0] buffer_insert;
  reg [PORT_N-1:0] direct_due;
  wire [PORT_N*ROW_W-1:0] drain_row;
  wire [PORT_N*HALF_W-1:0] drain_data;
  wire [PORT_N-1:0] drain_booked;
  wire [PORT_N-1:0] buffer_hit;
  wire [PORT_N*HALF_W-1:0] buffer_data;
  // the state below is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*PORT_N-1:0] buffer_valid;
  wire [2*PORT_N*ROW_W-1:0] buffer_row;
  /* verilator lint_on UNUSEDSIGNAL */

  integer port;
  integer taken_port;
  integer write_port;
  integer read_port;
  integer set_port;

  always @* begin
    for (port = 0; port < PORT_N; port = port + 1) begin
      cvt_write[port] = arrive_valid & (arrive_pd[BANK_W-1:0] == port[PORT_W-1:1]) &
                        arrive_halves[port[0]] & arrive_direct[port[0]];
      direct_due[port] = arrive_due & (arrive_pd[BANK_W-1:0] == port[PORT_W-1:1]) &
                         arrive_halves[port[0]] & arrive_direct[port[0]];
      buffer_insert[port] = arrive_valid & (arrive_pd[BANK_W-1:0] == port[PORT_W-1:1]) &
                            arrive_halves[port[0]] & ~arrive_direct[port[0]];
    end
  end

  // a buffered result is ready from the next cycle, in which its entry is valid, and every
  // reader reads the file at least a cycle after its select, so it finds the entry or the data
  // drained from it. the test leaves out the convert's valid, which the out stage already
  // knows, to keep its fanout off the write-port grants
  assign buffered_halves = {2{arrive_due}} & arrive_halves & ~arrive_direct;

  jv_sched_wbuf u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .insert(buffer_insert),
      .insert_row(arrive_row),
      .insert_data({BANK_N{arrive_data}}),
      .fma_next_bank(resv_valid[1] ? ({{(BANK_N - 1) {1'b0}}, 1'b1} << resv_bank[BANK_W+:BANK_W]) :
                                     {BANK_N{1'b0}}),
      .direct_next(direct_next),
      .block_port(ld_block_port),
      .free_return(free_return),
      .read_en(port_read),
      .read_row(vrf_rd_row),
      .read_hit(buffer_hit),
      .read_data(buffer_data),
      .booked(drain_booked),
      .drain(drain),
      .drain_row(drain_row),
      .drain_data(drain_data),
      .count(buffer_count),
      .entry_valid(buffer_valid),
      .entry_row(buffer_row),
      .aged(buffer_aged)
  );

  // write ports: fma writeback, convert result, write buffer, load beat
  reg [PORT_N-1:0] fma_write;
  reg [PORT_N-1:0] port_taken;
  reg [PORT_N-1:0] load_blocked;

  // the load grant takes the fma writeback from its booking and a direct convert write from
  // the scheduler's own out stage, because both units' valids come late and also drive the wide
  // write-data selects. a booked drain keeps the port even when its entry is dropped
  always @* begin
    for (taken_port = 0; taken_port < PORT_N; taken_port = taken_port + 1) begin
      fma_write[taken_port] = wb_valid & (wb_pd[BANK_W-1:0] == taken_port[PORT_W-1:1]);
      port_taken[taken_port] = fma_write[taken_port] | cvt_write[taken_port] | drain[taken_port];
      load_blocked[taken_port] = (resv_valid[0] & ~flush[resv_ctx[0+:CTX_W]] &
                                  (resv_bank[0+:BANK_W] == taken_port[PORT_W-1:1])) |
          direct_due[taken_port] | drain_booked[taken_port];
    end
  end

  assign ld_wr_gnt = ld_wr_req & ~load_blocked[ld_port];

  always @* begin
    for (write_port = 0; write_port < PORT_N; write_port = write_port + 1) begin
      load_write[write_port] = ld_wr_gnt & (ld_port == write_port[PORT_W-1:0]);
      vrf_wr_en[write_port]  = port_taken[write_port] | load_write[write_port];
      if (fma_write[write_port]) begin
        vrf_wr_row[write_port*ROW_W+:ROW_W] = wb_pd[PREG_W-1:BANK_W];
        vrf_wr_data[write_port*HALF_W+:HALF_W] = fma_out_result[write_port[0]*HALF_W+:HALF_W];
      end else if (cvt_write[write_port]) begin
        vrf_wr_row[write_port*ROW_W+:ROW_W] = arrive_row;
        vrf_wr_data[write_port*HALF_W+:HALF_W] = arrive_data[write_port[0]*HALF_W+:HALF_W];
      end else if (drain_booked[write_port]) begin
        vrf_wr_row[write_port*ROW_W+:ROW_W] = drain_row[write_port*ROW_W+:ROW_W];
        vrf_wr_data[write_port*HALF_W+:HALF_W] = drain_data[write_port*HALF_W+:HALF_W];
      end else begin
        vrf_wr_row[write_port*ROW_W+:ROW_W] = ld_wr_pd[PREG_W-1:BANK_W];
        vrf_wr_data[write_port*HALF_W+:HALF_W] = ld_wr_data;
      end
    end
  end

  // read ports: registered fma and convert reads, then a store in a port they leave idle
  reg  [      PORT_N-1:0] rd_en_reg;
  reg  [PORT_N*ROW_W-1:0] rd_row_reg;
  reg  [PORT_N*ROW_W-1:0] rd_row_next;
  reg  [      PORT_W-1:0] st_port_reg;
  wire [      PORT_N-1:0] st_read;

  always @* begin
    for (read_port = 0; read_port < PORT_N; read_port = read_port + 1) begin
      rd_row_next[read_port*ROW_W+:ROW_W] = fma_rd_en_next[read_port] ?
                                       fma_rd_row_next[read_port*ROW_W+:ROW_W] :
                                       cvt_rd_row_next[read_port*ROW_W+:ROW_W];
      vrf_rd_row[read_port*ROW_W+:ROW_W] = st_read[read_port] ? st_rd_pd[PREG_W-1:BANK_W] :
                                                      rd_row_reg[read_port*ROW_W+:ROW_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_reg   <= {PORT_N{1'b0}};
      rd_row_reg  <= {(PORT_N * ROW_W) {1'b0}};
      st_port_reg <= {PORT_W{1'b0}};
    end else begin
      rd_en_reg  <= fma_rd_en_next | cvt_rd_en_next;
      rd_row_reg <= rd_row_next;
      if (st_rd_gnt) begin
        st_port_reg <= st_port;
      end
    end
  end

  assign st_rd_gnt  = st_rd_req & ~rd_en_reg[st_port];
  assign st_read    = st_rd_gnt ? ({{(PORT_N - 1) {1'b0}}, 1'b1} << st_port) : {PORT_N{1'b0}};
  assign port_read  = rd_en_reg | st_read;
  assign vrf_rd_en  = port_read & ~drain_meets_read;
  assign st_rd_data = port_data(read_data, st_port_reg);

  // the macros are not read at a row that a drain writes in the same cycle, because their
  // read data are then undefined. the buffer serves that read from the draining entry
  genvar meet_port;
  generate
    for (meet_port = 0; meet_port < PORT_N; meet_port = meet_port + 1) begin : g_meet
      assign drain_meets_read[meet_port] = drain[meet_port] &
          (vrf_rd_row[meet_port*ROW_W+:ROW_W] == drain_row[meet_port*ROW_W+:ROW_W]);
    end
  endgenerate

  integer data_port;

  always @* begin
    for (data_port = 0; data_port < PORT_N; data_port = data_port + 1) begin
      read_data[data_port*HALF_W+:HALF_W] = buffer_hit[data_port] ?
          buffer_data[data_port*HALF_W+:HALF_W] : vrf_rd_data[data_port*HALF_W+:HALF_W];
    end
  end

  // ready bits: every register-file write but a drain sets its half, and so does a buffered
  // convert result as it enters, a capture clears the destination
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire [PREG_W-1:0] disp_pd0 = disp_bus[`JV_DISP_PD0];
  wire [PREG_W-1:0] disp_pd1 = disp_bus[`JV_DISP_PD1];
  wire clear_pd0 = disp_valid & (disp_opc != `JV_UOPC_ST);
  wire                  clear_pd1 = disp_valid & (disp_opc == `JV_UOPC_FMAW_VV |
                                                  disp_opc == `JV_UOPC_FMAW_VF |
                                                  disp_opc == `JV_UOPC_CVT_W);

  wire [PORT_N-1:0] set_write = fma_write | cvt_write | load_write;

  integer row;
  integer preg;

  always @* begin
    ready_next = ready_reg;
    for (set_port = 0; set_port < PORT_N; set_port = set_port + 1) begin
      for (row = 0; row < ROW_N; row = row + 1) begin
        if (set_write[set_port] && vrf_wr_row[set_port*ROW_W+:ROW_W] == row[ROW_W-1:0]) begin
          ready_next[2*(BANK_N*row+(set_port>>1))+(set_port&1)] = 1'b1;
        end
      end
    end
    for (preg = 0; preg < PREG_N; preg = preg + 1) begin
      if (arrive_pd == preg[PREG_W-1:0]) begin
        ready_next[2*preg+:2] = ready_next[2*preg+:2] | buffered_halves;
      end
    end

    // a new destination cannot be in flight, so the clear wins
    if (clear_pd0) begin
      ready_next[{disp_pd0, 1'b0}+:2] = 2'b00;
    end
    if (clear_pd1) begin
      ready_next[{disp_pd1, 1'b0}+:2] = 2'b00;
    end
  end

  // architectural registers hold data from reset, and a free register is cleared before use
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= {(2 * PREG_N) {1'b1}};
    end else begin
      ready_reg <= ready_next;
    end
  end

  // exponent fields (bits 14:7 of each 16-bit slot) of the data written to each port
  localparam SLOT_N = HALF_W / 16;
  localparam [7:0] FIELD_PRODUCT = 8'd190;
  localparam [7:0] FIELD_ADDEND = 8'd254;

  function automatic [SUM_W-1:0] half_summary;
    input [HALF_W-1:0] data;
    integer slot;
    reg [7:0] field;
    begin
      half_summary = {SUM_W{1'b0}};
      for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
        field = data[16*slot+7+:8];
        if (slot % 2 == 0) begin
          half_summary[`JV_SUM_E190] = half_summary[`JV_SUM_E190] | (field >= FIELD_PRODUCT);
        end else begin
          half_summary[`JV_SUM_O190] = half_summary[`JV_SUM_O190] | (field >= FIELD_PRODUCT);
          half_summary[`JV_SUM_O254] = half_summary[`JV_SUM_O254] | (field >= FIELD_ADDEND);
        end
      end
    end
  endfunction

  reg [PORT_N*SUM_W-1:0] write_summary;
  reg [2*SUM_W-1:0] arrive_summary;
  integer sum_port;
  integer sum_row;
  integer sum_preg;

  always @* begin
    for (sum_port = 0; sum_port < PORT_N; sum_port = sum_port + 1) begin
      write_summary[sum_port*SUM_W+:SUM_W] = half_summary(vrf_wr_data[sum_port*HALF_W+:HALF_W]);
    end
    arrive_summary = {
      half_summary(arrive_data[HALF_W+:HALF_W]), half_summary(arrive_data[0+:HALF_W])
    };

    summary_next = summary_reg;
    for (sum_port = 0; sum_port < PORT_N; sum_port = sum_port + 1) begin
      for (sum_row = 0; sum_row < ROW_N; sum_row = sum_row + 1) begin
        if (set_write[sum_port] && vrf_wr_row[sum_port*ROW_W+:ROW_W] == sum_row[ROW_W-1:0]) begin
          summary_next[SUM_W*(2*(BANK_N*sum_row+(sum_port>>1))+(sum_port&1))+:SUM_W] =
              write_summary[sum_port*SUM_W+:SUM_W];
        end
      end
    end
    for (sum_preg = 0; sum_preg < PREG_N; sum_preg = sum_preg + 1) begin
      if (arrive_pd == sum_preg[PREG_W-1:0]) begin
        if (buffered_halves[0]) begin
          summary_next[SUM_W*2*sum_preg+:SUM_W] = arrive_summary[0+:SUM_W];
        end
        if (buffered_halves[1]) begin
          summary_next[SUM_W*(2*sum_preg+1)+:SUM_W] = arrive_summary[SUM_W+:SUM_W];
        end
      end
    end
  end

  // a register read before its first write counts as able to overflow
  always @(posedge clk) begin
    if (!rst_n) begin
      summary_reg <= {(SUM_W * 2 * PREG_N) {1'b1}};
    end else begin
      summary_reg <= summary_next;
    end
  end

  // completion reports
  assign fma_done_valid = wb_valid;
  assign fma_done = {
    fma_out_ovf_lane,
    fma_out_ovf,
    fma_out_flags,
    fma_out_tag[`JV_XTAG_GRP],
    fma_out_tag[`JV_XTAG_ROB],
    fma_out_tag[`JV_XTAG_CTX]
  };
  assign cvt_done_valid = arrive_valid;
  assign cvt_done = {
    cvt_out_ovf_lane,
    cvt_out_ovf,
    cvt_out_flags,
    cvt_out_tag[`JV_XTAG_GRP],
    cvt_out_tag[`JV_XTAG_ROB],
    cvt_out_tag[`JV_XTAG_CTX]
  };

endmodule
