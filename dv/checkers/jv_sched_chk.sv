`include "jv_defs.vh"
`include "jv_sched_fma.vh"

module jv_sched_chk (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire                                          disp_valid,
    // only a few fields of each bundle are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                        `JV_DISP_W-1:0] disp_bus,
    input wire [                        `JV_XTAG_W-1:0] fma_in_tag,
    input wire [                        `JV_XTAG_W-1:0] cvt_in_tag,
    input wire [                        `JV_DONE_W-1:0] fma_done,
    input wire [                        `JV_DONE_W-1:0] cvt_done,
    input wire [                        `JV_XTAG_W-1:0] fma_out_tag,
    input wire [                        `JV_XTAG_W-1:0] cvt_out_tag,
    input wire [                      7*`JV_BANK_W-1:0] resv_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                         `JV_CTX_N-1:0] flush,
    input wire [            `JV_CTX_N*`JV_WEIGHT_W-1:0] csr_weight,
    input wire [              `JV_CTX_N*`JV_TURN_W-1:0] csr_turn_limit,
    input wire [                         `JV_CTX_N-1:0] fma_room,
    input wire [                         `JV_CTX_N-1:0] cvt_room,
    input wire [                        `JV_PORT_N-1:0] vrf_rd_en,
    input wire [              `JV_PORT_N*`JV_ROW_W-1:0] vrf_rd_row,
    input wire [                        `JV_PORT_N-1:0] vrf_wr_en,
    input wire [              `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row,
    input wire                                          fma_in_valid,
    input wire                                          fma_out_valid,
    input wire                                          cvt_in_valid,
    input wire                                          cvt_out_valid,
    input wire                                          ld_wr_req,
    input wire                                          ld_wr_aged,
    input wire                                          ld_wr_gnt,
    input wire                                          st_rd_req,
    input wire                                          st_rd_aged,
    input wire                                          st_rd_gnt,
    input wire                                          fma_done_valid,
    input wire                                          cvt_done_valid,
    input wire [                      2*`JV_PREG_N-1:0] ready_reg,
    input wire [`JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] fma_queue_count,
    input wire [`JV_CTX_N*($clog2(`JV_UQ_DEPTH)+1)-1:0] cvt_queue_count,
    input wire [                         `JV_CTX_N-1:0] fma_grant,
    input wire [                         `JV_CTX_N-1:0] cvt_grant,
    input wire                                          fma_slot_busy,
    input wire [                         `JV_CTX_W-1:0] fma_slot_ctx,
    input wire [                                   1:0] fma_pipe_valid,
    input wire [                       2*`JV_CTX_W-1:0] fma_pipe_ctx,
    input wire [                         `JV_CTX_N-1:0] ev_fma_slot,
    input wire [                                   3:0] cvt_pipe_valid,
    input wire [                       4*`JV_CTX_W-1:0] cvt_pipe_ctx,
    input wire [                                   6:0] resv_valid,
    input wire [                       7*`JV_CTX_W-1:0] resv_ctx,
    input wire [                      2*`JV_PORT_N-1:0] buffer_valid,
    input wire [            2*`JV_PORT_N*`JV_ROW_W-1:0] buffer_row,
    input wire [                        `JV_PORT_N-1:0] buffer_insert,
    input wire [                        `JV_PREG_W-1:0] arrive_pd,
    input wire [                        `JV_CVTK_W-1:0] cvt_out_kind,
    input wire [                          `JV_VLEN-1:0] cvt_out_result,
    input wire [                        `JV_PREG_N-1:0] free_return,
    input wire [                        `JV_PORT_N-1:0] drain_booked,
    input wire [                        `JV_PORT_N-1:0] drain,
    input wire [              `JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data,
    input wire [              `JV_PORT_N*`JV_HALF_W-1:0] vrf_rd_data,
    input wire [              `JV_PORT_N*`JV_HALF_W-1:0] read_data,
    input wire [                        `JV_PORT_N-1:0] fma_write,
    input wire [                        `JV_PORT_N-1:0] cvt_write,
    input wire [                        `JV_PORT_N-1:0] load_write,
    input wire [                         `JV_CTX_N-1:0] fma_keep,
    input wire [                         `JV_CTX_N-1:0] fma_held,
    input wire                                          fma_mark,
    input wire [                         `JV_CTX_N-1:0] fma_empty_grant,
    input wire [                         `JV_CTX_N-1:0] fma_free_grant,
    input wire [                         `JV_CTX_N-1:0] fma_head_eligible,
    input wire [              `JV_CTX_N*`JV_PORT_N-1:0] fma_head_ports,
    input wire [                        `JV_PORT_N-1:0] cvt_rd_en_next,
    input wire [                        `JV_PORT_N-1:0] fma_rd_en_next,
    input wire [                        `JV_PORT_N-1:0] st_read,
    input wire                                          fma_issue,
    input wire [                        `JV_PORT_N-1:0] fma_ports_a,
    input wire [                        `JV_PORT_N-1:0] fma_ports_b,
    input wire [                        `JV_PORT_N-1:0] fma_ports_c
);

  localparam CTX_N = `JV_CTX_N;
  localparam CTX_W = `JV_CTX_W;
  localparam PORT_N = `JV_PORT_N;
  localparam ROW_W = `JV_ROW_W;
  localparam BANK_N = `JV_BANK_N;
  localparam BANK_W = `JV_BANK_W;
  localparam HALF_W = `JV_HALF_W;
  localparam CNT_W = $clog2(`JV_UQ_DEPTH) + 1;
  localparam AGED_BOUND = 16;
  localparam PARK_LIMIT = 64;
  localparam PARK_AGED = 3;
  localparam CLAIM_LIMIT = 2;

  default clocking cb @(posedge clk);
  endclocking

  // ready bit of the half behind a port and row
  function automatic logic half_ready(input logic [2*`JV_PREG_N-1:0] bits, input int port,
                                      input logic [ROW_W-1:0] row);
    int index;
    index = 2 * (4 * int'(row) + port / 2) + port % 2;
    return index < 2 * `JV_PREG_N && bits[index];
  endfunction

  // ready bits that the writes of this cycle set, other than drains, and those of a convert
  // result that enters a write buffer
  logic [2*`JV_PREG_N-1:0] write_mask;
  always_comb begin
    write_mask = '0;
    for (int port = 0; port < PORT_N; port++) begin
      if (vrf_wr_en[port] && !drain[port] && vrf_wr_row[port*ROW_W+:ROW_W] < `JV_ROW_N) begin
        write_mask[2*(4*int'(vrf_wr_row[port*ROW_W+:ROW_W])+port/2)+port%2] = 1'b1;
      end
      if (buffer_insert[port] && arrive_pd < `JV_PREG_N) write_mask[2*int'(arrive_pd)+port%2] = 1'b1;
    end
  end

  // registers returned to the free list one and two cycles before
  logic [`JV_PREG_N-1:0] returned_reg;
  logic [`JV_PREG_N-1:0] returned_old_reg;
  always_ff @(posedge clk) begin
    returned_reg <= rst_n ? free_return : '0;
    returned_old_reg <= rst_n ? returned_reg : '0;
  end

  wire [CTX_W-1:0] disp_ctx = disp_bus[`JV_DISP_CTX];
  wire [`JV_UOPC_W-1:0] disp_opc = disp_bus[`JV_DISP_OPC];
  wire disp_fma = disp_valid && disp_opc <= `JV_UOPC_FMA_VV;
  wire disp_cvt = disp_valid && disp_opc >= `JV_UOPC_CVT_N && disp_opc <= `JV_UOPC_MOV;

  // selects
  a_one_fma_select :
  assert property (disable iff (!rst_n) $onehot0(fma_grant));
  a_one_cvt_select :
  assert property (disable iff (!rst_n) $onehot0(cvt_grant));
  a_fma_slot_free :
  assert property (disable iff (!rst_n) fma_grant != '0 |-> !fma_slot_busy || flush[fma_slot_ctx]);
  a_done_at_write :
  assert property (disable iff (!rst_n) fma_done_valid |-> fma_write != '0);
  // bits that may be set: those set or written in the cycle before, and every bit after a
  // reset cycle, because reset sets them all
  logic [2*`JV_PREG_N-1:0] settable_reg;
  always_ff @(posedge clk) begin
    settable_reg <= rst_n ? ready_reg | write_mask : '1;
  end

  a_ready_set_by_write :
  assert property (disable iff (!rst_n) (ready_reg & ~settable_reg) == '0);
  a_capture_of_written :
  assert property (disable iff (!rst_n)
    disp_valid && disp_opc != `JV_UOPC_ST |-> (write_mask[{disp_bus[`JV_DISP_PD0], 1'b0}+:2]) == '0);

  // empty turns: one grant per slot, nothing issued, the slot held one more cycle unless the
  // hold that the turn stood for ended
  a_one_turn :
  assert property (disable iff (!rst_n) $onehot0(fma_grant | fma_empty_grant));

  // writeback slots: the unit's output lands exactly in its reserved slot
  a_resv_origin :
  assert property (disable iff (!rst_n) fma_out_valid |-> resv_valid[0] &&
    {6'd0, resv_bank[0+:BANK_W]} == fma_out_tag[`JV_XTAG_PD] % 8'd4 &&
    resv_ctx[0+:CTX_W] == fma_out_tag[`JV_XTAG_CTX]);
  a_resv_delivered :
  assert property (disable iff (!rst_n)
    resv_valid[0] && !flush[resv_ctx[0+:CTX_W]] |-> fma_out_valid);
  a_no_double_book :
  assert property (disable iff (!rst_n) (fma_write & (cvt_write | drain | load_write)) == '0);
  a_cvt_direct_free :
  assert property (disable iff (!rst_n) (cvt_write & (drain | load_write)) == '0);
  // the read stage holds only a group issued from the slot in the cycle before
  a_read_stage_issued :
  assert property (disable iff (!rst_n) fma_pipe_valid[0] |-> ev_fma_slot[fma_pipe_ctx[0+:CTX_W]]);
  // a mark arrives for a group booked four cycles before its writeback
  a_mark_booked :
  assert property (disable iff (!rst_n) fma_mark |-> resv_valid[4]);
  a_cvt_shadow :
  assert property (disable iff (!rst_n) cvt_out_valid |-> cvt_pipe_valid[3] &&
    cvt_pipe_ctx[3*CTX_W+:CTX_W] == cvt_out_tag[`JV_XTAG_CTX]);
  a_cvt_shadow_delivered :
  assert property (disable iff (!rst_n)
    cvt_pipe_valid[3] && !flush[cvt_pipe_ctx[3*CTX_W+:CTX_W]] |-> cvt_out_valid);

  // memory path grants and aged requests
  a_ld_gnt :
  assert property (disable iff (!rst_n) ld_wr_gnt |-> ld_wr_req);
  a_st_gnt :
  assert property (disable iff (!rst_n) st_rd_gnt |-> st_rd_req);

  int ld_aged_wait;
  int st_aged_wait;
  always_ff @(posedge clk) begin
    ld_aged_wait <= (!rst_n || !(ld_wr_req && ld_wr_aged) || ld_wr_gnt) ? 0 : ld_aged_wait + 1;
    st_aged_wait <= (!rst_n || !(st_rd_req && st_rd_aged) || st_rd_gnt) ? 0 : st_aged_wait + 1;
  end

  a_ld_aged_served :
  assert property (disable iff (!rst_n) ld_aged_wait < AGED_BOUND);
  a_st_aged_served :
  assert property (disable iff (!rst_n) st_aged_wait < AGED_BOUND);

  // read requests of the cycle before, each FMA operand apart, as they reach the port mux
  logic [PORT_N-1:0] read_a_reg;
  logic [PORT_N-1:0] read_b_reg;
  logic [PORT_N-1:0] read_c_reg;
  logic [PORT_N-1:0] read_cvt_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_a_reg   <= '0;
      read_b_reg   <= '0;
      read_c_reg   <= '0;
      read_cvt_reg <= '0;
    end else begin
      read_a_reg   <= fma_issue ? fma_ports_a : '0;
      read_b_reg   <= fma_issue ? fma_ports_b : '0;
      read_c_reg   <= fma_issue ? fma_ports_c : '0;
      read_cvt_reg <= cvt_rd_en_next;
    end
  end

  a_fma_read_ports :
  assert property (disable iff (!rst_n) fma_rd_en_next == (fma_issue ? fma_ports_a | fma_ports_b | fma_ports_c : '0));

  // register-file ports
  genvar port;
  generate
    for (port = 0; port < PORT_N; port = port + 1) begin : g_port
      wire [ROW_W-1:0] read_row = vrf_rd_row[port*ROW_W+:ROW_W];
      wire [4:0] read_requests = {
        read_a_reg[port], read_b_reg[port], read_c_reg[port], read_cvt_reg[port], st_read[port]
      };

      a_read_port_one :
      assert property (disable iff (!rst_n) $onehot0(read_requests))
      else $error("read port %0d requested by %b (fma a, b, c, convert, store)", port, read_requests);
      wire [ROW_W-1:0] write_row = vrf_wr_row[port*ROW_W+:ROW_W];
      wire [HALF_W-1:0] write_data = vrf_wr_data[port*HALF_W+:HALF_W];

      // the results held in this port's write buffer, oldest first, as the specification
      // keeps them: each enters as it leaves the convert unit unless it is written directly,
      // leaves at its drain, or is dropped in the cycle after its register returns to the
      // free list
      logic [2:0] held_valid;
      logic [ROW_W-1:0] held_row[3];
      logic [HALF_W-1:0] held_data[3];
      logic [2:0] held_drop;
      logic [2:0] held_hit;
      logic [2:0] next_valid;
      logic [ROW_W-1:0] next_row[3];
      logic [HALF_W-1:0] next_data[3];
      logic [HALF_W-1:0] insert_data;
      logic [HALF_W-1:0] hit_data;
      int next_count;

      always_comb begin
        insert_data = cvt_out_kind == `JV_CVTK_NARROW ? cvt_out_result[0+:HALF_W] :
            cvt_out_result[(port%2)*HALF_W+:HALF_W];
        hit_data = '0;
        for (int entry = 0; entry < 3; entry++) begin
          held_drop[entry] = held_valid[entry] && returned_reg[BANK_N*int'(held_row[entry])+port/2];
          held_hit[entry] = held_valid[entry] && !held_drop[entry] && vrf_rd_en[port] &&
              held_row[entry] == read_row;
          if (held_hit[entry]) hit_data = held_data[entry];
        end
        next_count = 0;
        next_valid = '0;
        for (int entry = 0; entry < 3; entry++) begin
          next_row[entry]  = '0;
          next_data[entry] = '0;
        end
        for (int entry = 0; entry < 3; entry++) begin
          if (held_valid[entry] && !held_drop[entry] && !(entry == 0 && drain[port]) && next_count < 3) begin
            next_valid[next_count] = 1'b1;
            next_row[next_count] = held_row[entry];
            next_data[next_count] = held_data[entry];
            next_count++;
          end
        end
        if (buffer_insert[port] && next_count < 3) begin
          next_valid[next_count] = 1'b1;
          next_row[next_count] = arrive_pd[`JV_PREG_W-1:BANK_W];
          next_data[next_count] = insert_data;
          next_count++;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_valid <= '0;
        end else begin
          held_valid <= next_valid;
        end
        held_row  <= next_row;
        held_data <= next_data;
      end

      // the held results and the buffer's entries agree
      a_buffer_held :
      assert property (disable iff (!rst_n) buffer_valid[2*port+:2] == held_valid[1:0] &&
          (!held_valid[0] || buffer_row[2*port*ROW_W+:ROW_W] == held_row[0]) &&
          (!held_valid[1] || buffer_row[(2*port+1)*ROW_W+:ROW_W] == held_row[1]))
      else $error("write buffer of port %0d: entries %b, results held %b", port, buffer_valid[2*port+:2],
                  held_valid);
      a_buffer_overflow :
      assert property (disable iff (!rst_n) next_count <= 2);

      // a drain writes the older held result, never a dropped one, and a booked drain is
      // made unless that result is dropped
      a_drain_entry :
      assert property (disable iff (!rst_n) drain[port] |->
          held_valid[0] && !held_drop[0] && vrf_wr_en[port] && write_row == held_row[0] &&
          write_data == held_data[0])
      else $error("drain on port %0d to row %0d: not the older held result", port, write_row);
      a_drain_booked :
      assert property (disable iff (!rst_n) drain[port] |-> drain_booked[port]);
      a_booked_made :
      assert property (disable iff (!rst_n) drain_booked[port] |->
          held_valid[0] && (drain[port] || held_drop[0]));

      // no entry outlives the cycle after the return of its register
      for (genvar entry = 0; entry < 2; entry++) begin : g_entry
        wire [ROW_W-1:0] entry_row = buffer_row[(2*port+entry)*ROW_W+:ROW_W];
        a_entry_returned :
        assert property (disable iff (!rst_n) buffer_valid[2*port+entry] |->
            !returned_old_reg[BANK_N*int'(entry_row)+port/2]);
      end

      // a read of a held result's register takes that result in the next cycle, also when
      // the result drains in the read cycle, and any other read takes the register file
      logic hit_reg;
      logic read_reg;
      logic [HALF_W-1:0] hit_data_reg;
      always_ff @(posedge clk) begin
        hit_reg <= rst_n && held_hit != '0;
        read_reg <= rst_n && vrf_rd_en[port];
        hit_data_reg <= hit_data;
      end
      wire [HALF_W-1:0] delivered = read_data[port*HALF_W+:HALF_W];

      a_read_through :
      assert property (disable iff (!rst_n) hit_reg |-> delivered == hit_data_reg)
      else $error("read of port %0d: data other than the held result", port);
      a_read_file :
      assert property (disable iff (!rst_n) read_reg && !hit_reg |->
          delivered == vrf_rd_data[port*HALF_W+:HALF_W]);
      c_read_through :
      cover property (disable iff (!rst_n) held_hit != '0);
      c_read_draining :
      cover property (disable iff (!rst_n) held_hit[0] && drain[port]);
      c_drop_booked :
      cover property (disable iff (!rst_n) drain_booked[port] && held_drop[0]);

      // only a drain meets a read of its row, and it writes a half that is ready already
      a_same_row :
      assert property (disable iff (!rst_n) vrf_rd_en[port] && vrf_wr_en[port] && read_row == write_row
          |-> drain[port]);
      a_drain_ready :
      assert property (disable iff (!rst_n) drain[port] |-> half_ready(ready_reg, port, write_row));
      a_write_not_ready :
      assert property (disable iff (!rst_n) vrf_wr_en[port] && !drain[port] |-> !half_ready(
          ready_reg, port, write_row
      ));
      a_read_ready :
      assert property (disable iff (!rst_n) vrf_rd_en[port] |-> half_ready(
          ready_reg, port, read_row
      ));

      // write buffer: two entries, filled in order
      a_buffer_order :
      assert property (disable iff (!rst_n) buffer_valid[2*port+1] |-> buffer_valid[2*port]);

      // a parked result is written within its bound, counted from the cycle it entered, and
      // once the older one has waited three cycles no convert result selected after that
      // passes it (those in the four-stage pipe may)
      logic [6:0] park_wait;
      logic [6:0] young_park_wait;
      wire keep_old = held_valid[0] && !drain[port] && !held_drop[0];
      wire keep_young = held_valid[1] && !held_drop[1];
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          park_wait <= '0;
          young_park_wait <= '0;
        end else begin
          park_wait <= keep_old ? park_wait + 7'd1 : keep_young ? young_park_wait + 7'd1 : '0;
          young_park_wait <= keep_old && keep_young ? young_park_wait + 7'd1 : '0;
        end
      end
      a_park_bound :
      assert property (disable iff (!rst_n) park_wait < PARK_LIMIT);
      a_cvt_no_pass_aged :
      assert property (disable iff (!rst_n) cvt_write[port] && buffer_valid[2*port] |->
          park_wait < PARK_AGED + 4);
    end
  endgenerate

  // per-context queues and flush
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      wire [CNT_W-1:0] fma_count = fma_queue_count[ctx*CNT_W+:CNT_W];
      wire [CNT_W-1:0] cvt_count = cvt_queue_count[ctx*CNT_W+:CNT_W];
      logic in_flight;

      always_comb begin
        in_flight = fma_slot_busy && fma_slot_ctx == ctx;
        for (int stage = 0; stage < 2; stage++) begin
          in_flight |= fma_pipe_valid[stage] && fma_pipe_ctx[stage*CTX_W+:CTX_W] == ctx;
        end
        for (int stage = 0; stage < 4; stage++) begin
          in_flight |= cvt_pipe_valid[stage] && cvt_pipe_ctx[stage*CTX_W+:CTX_W] == ctx;
        end
        for (int offset = 0; offset < 7; offset++) begin
          in_flight |= resv_valid[offset] && resv_ctx[offset*CTX_W+:CTX_W] == ctx;
        end
      end

      a_weight :
      assert property (disable iff (!rst_n) csr_weight[ctx*`JV_WEIGHT_W+:`JV_WEIGHT_W] != '0);
      a_fma_overflow :
      assert property (disable iff (!rst_n)
        disp_fma && disp_ctx == ctx |-> fma_room[ctx] && fma_count < `JV_UQ_DEPTH);
      a_cvt_overflow :
      assert property (disable iff (!rst_n)
        disp_cvt && disp_ctx == ctx |-> cvt_room[ctx] && cvt_count < `JV_UQ_DEPTH);
      a_fma_underflow :
      assert property (disable iff (!rst_n) fma_grant[ctx] |-> fma_count != '0);
      a_cvt_underflow :
      assert property (disable iff (!rst_n) cvt_grant[ctx] |-> cvt_count != '0);

      // nothing of a context survives its flush cycle
      a_flush_quiet :
      assert property (disable iff (!rst_n) flush[ctx] |->
        !(fma_done_valid && fma_done[`JV_DONE_CTX] == ctx) &&
        !(cvt_done_valid && cvt_done[`JV_DONE_CTX] == ctx) &&
        !(fma_in_valid && fma_in_tag[`JV_XTAG_CTX] == ctx) &&
        !(cvt_in_valid && cvt_in_tag[`JV_XTAG_CTX] == ctx) &&
        !fma_grant[ctx] && !cvt_grant[ctx]);
      // a context keeps its turns only after its own trap, and only for its limit, counted
      // against the limit of the previous cycle because a written limit acts a cycle later
      int kept_cycles;
      always_ff @(posedge clk) begin
        kept_cycles <= (!rst_n || !fma_keep[ctx]) ? 0 : kept_cycles + 1;
      end

      a_keep_after_flush :
      assert property (disable iff (!rst_n) $rose(fma_keep[ctx]) |-> $past(flush[ctx]));
      a_keep_bounded :
      assert property (disable iff (!rst_n)
        fma_keep[ctx] |-> kept_cycles < $past(csr_turn_limit[ctx*`JV_TURN_W+:`JV_TURN_W]));
      a_keep_limit_zero :
      assert property (disable iff (!rst_n)
        $rose(fma_keep[ctx]) |-> $past(csr_turn_limit[ctx*`JV_TURN_W+:`JV_TURN_W]) != '0);
      a_empty_turn_kept :
      assert property (disable iff (!rst_n)
        fma_empty_grant[ctx] |-> fma_keep[ctx] || fma_held[ctx] || flush[ctx]);
      a_empty_turn_quiet :
      assert property (disable iff (!rst_n)
        fma_empty_grant[ctx] |=> !fma_slot_busy && (fma_grant == '0 || !fma_held[ctx]));
      a_held_not_granted :
      assert property (disable iff (!rst_n) fma_held[ctx] |-> !fma_grant[ctx]);
      a_empty_turn_no_op :
      assert property (disable iff (!rst_n) fma_empty_grant[ctx] |-> !(fma_keep[ctx] && fma_queue_count[ctx*CNT_W+:CNT_W] != '0));

      // the op the arbiter would pick loses its first read cycle to convert reads at most twice
      wire first_blocked = fma_free_grant[ctx] && fma_head_eligible[ctx] &&
          (fma_head_ports[ctx*PORT_N+:PORT_N] & cvt_rd_en_next) != '0;
      int first_blocked_cycles;
      always_ff @(posedge clk) begin
        if (!rst_n || flush[ctx] || fma_grant[ctx]) begin
          first_blocked_cycles <= 0;
        end else if (first_blocked) begin
          first_blocked_cycles <= first_blocked_cycles + 1;
        end
      end

      a_first_read_claims :
      assert property (disable iff (!rst_n) first_blocked |-> first_blocked_cycles < CLAIM_LIMIT);
      a_free_pick_granted :
      assert property (disable iff (!rst_n)
        fma_free_grant[ctx] && !first_blocked |-> fma_grant[ctx] || fma_empty_grant[ctx]);

      a_flush_empty :
      assert property (disable iff (!rst_n) flush[ctx] |=>
        fma_count == '0 && cvt_count == '0 && !in_flight);
    end
  endgenerate

endmodule

bind jv_sched jv_sched_chk u_jv_sched_chk (
    .*,
    .fma_issue  (u_fma.u_issue.issue),
    .fma_ports_a(u_fma.u_issue.ports_a),
    .fma_ports_b(u_fma.u_issue.ports_b),
    .fma_ports_c(u_fma.u_issue.ports_c)
);

// exponent summary of every half written and of every convert result that enters a write buffer, recomputed from its
// data: E190 from the even 16-bit slots, O190 and O254 from the odd ones, with the field in bits 14 to 7 of a slot
module jv_sched_summary_chk (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire [                  `JV_PORT_N-1:0] vrf_wr_en,
    input wire [        `JV_PORT_N*`JV_ROW_W-1:0] vrf_wr_row,
    input wire [       `JV_PORT_N*`JV_HALF_W-1:0] vrf_wr_data,
    input wire [                  `JV_PORT_N-1:0] buffer_insert,
    input wire [                  `JV_PREG_W-1:0] arrive_pd,
    input wire [                  `JV_CVTK_W-1:0] cvt_out_kind,
    input wire [                    `JV_VLEN-1:0] cvt_out_result,
    input wire [`JV_SUM_W*2*`JV_PREG_N-1:0] summary_reg
);

  localparam HALF_W = `JV_HALF_W;
  localparam ROW_W = `JV_ROW_W;
  localparam BANK_N = `JV_BANK_N;
  localparam SUM_W = `JV_SUM_W;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic [SUM_W-1:0] data_summary(input logic [HALF_W-1:0] data);
    data_summary = '0;
    for (int slot = 0; slot < HALF_W / 16; slot++) begin
      int field;
      field = int'(data[16*slot+7+:8]);
      if (slot % 2 == 0) data_summary[`JV_SUM_E190] |= field >= 190;
      else begin
        data_summary[`JV_SUM_O190] |= field >= 190;
        data_summary[`JV_SUM_O254] |= field >= 254;
      end
    end
  endfunction

  genvar port;
  generate
    for (port = 0; port < `JV_PORT_N; port = port + 1) begin : g_port
      wire [SUM_W-1:0] expected = data_summary(vrf_wr_data[port*HALF_W+:HALF_W]);
      wire [SUM_W-1:0] insert_expected = data_summary(
          cvt_out_kind == `JV_CVTK_NARROW ? cvt_out_result[0+:HALF_W] :
                                            cvt_out_result[(port%2)*HALF_W+:HALF_W]
      );
      int half_index;
      always_comb half_index = 2 * (BANK_N * int'(vrf_wr_row[port*ROW_W+:ROW_W]) + port / 2) + port % 2;

      // the write or the buffered result of the last cycle, compared in this one
      logic written_reg;
      int written_index_reg;
      logic [SUM_W-1:0] written_expected_reg;
      logic inserted_reg;
      int inserted_index_reg;
      logic [SUM_W-1:0] inserted_expected_reg;
      always_ff @(posedge clk) begin
        written_reg <= rst_n && vrf_wr_en[port];
        written_index_reg <= half_index;
        written_expected_reg <= expected;
        inserted_reg <= rst_n && buffer_insert[port];
        inserted_index_reg <= 2 * int'(arrive_pd) + port % 2;
        inserted_expected_reg <= insert_expected;
      end
      wire [SUM_W-1:0] written_got = summary_reg[SUM_W*written_index_reg+:SUM_W];
      wire [SUM_W-1:0] inserted_got = summary_reg[SUM_W*inserted_index_reg+:SUM_W];

      a_summary_written :
      assert property (disable iff (!rst_n) written_reg |-> written_got == written_expected_reg)
      else
        $error("summary of half %0d: %b, expected %b from the data written", written_index_reg, written_got,
               written_expected_reg);
      a_summary_buffered :
      assert property (disable iff (!rst_n) inserted_reg |-> inserted_got == inserted_expected_reg)
      else
        $error("summary of half %0d: %b, expected %b from the convert result buffered", inserted_index_reg,
               inserted_got, inserted_expected_reg);
    end
  endgenerate

  a_summary_reset :
  assert property ($rose(rst_n) |-> summary_reg == '1);

endmodule

bind jv_sched jv_sched_summary_chk u_jv_sched_summary_chk (.*);

// select hold: from the cycle after a predicted trap-enabled op is granted until two cycles after its last read
// cycle, its context is granted no op while another context has an op it could select
module jv_sched_hold_chk (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`JV_CTX_N-1:0] flush,
    input wire [`JV_CTX_N-1:0] grant,
    input wire [`JV_CTX_N-1:0] predict,
    input wire [`JV_CTX_N-1:0] held_eligible,
    input wire                 last_read,
    input wire [`JV_CTX_W-1:0] cur_ctx
);

  localparam CTX_N = `JV_CTX_N;

  default clocking cb @(posedge clk);
  endclocking

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      logic reading;
      int tail;
      always_ff @(posedge clk) begin
        if (!rst_n || flush[ctx]) begin
          reading <= 1'b0;
          tail <= 0;
        end else begin
          if (reading && last_read && cur_ctx == ctx) begin
            reading <= 1'b0;
            tail <= 2;
          end else if (tail > 0) tail <= tail - 1;
          if (grant[ctx] && predict[ctx]) reading <= 1'b1;
        end
      end
      wire window = reading || tail > 0;
      wire competed = (held_eligible & ~(CTX_N'(1) << ctx)) != '0;

      a_select_hold :
      assert property (disable iff (!rst_n) window && competed |-> !grant[ctx]);
      c_select_hold :
      cover property (disable iff (!rst_n) window && competed && grant != '0);
      c_select_hold_alone :
      cover property (disable iff (!rst_n) window && !competed && grant[ctx]);
    end
  endgenerate

endmodule

bind jv_sched_fma jv_sched_hold_chk u_jv_sched_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .grant        (grant),
    .predict      (predict),
    .held_eligible(held_eligible),
    .last_read    (u_issue.last_read),
    .cur_ctx      (u_issue.cur_ctx)
);

// urgent convert ops: only an oldest trap-enabled CVT.N, and an urgent group that can be selected goes before every
// other group
module jv_sched_cvt_urgent_chk #(
    parameter ENTRY_W = 1,
    parameter E_KIND = 0,
    parameter E_TRAP = 0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [        `JV_CTX_N-1:0] urgent_reg,
    input wire [        `JV_CTX_N-1:0] eligible,
    input wire [        `JV_CTX_N-1:0] select,
    input wire [        `JV_CTX_N-1:0] head_valid,
    input wire [`JV_CTX_N*ENTRY_W-1:0] head_entry,
    input wire [        `JV_CTX_N-1:0] flush
);

  localparam CTX_N = `JV_CTX_N;

  default clocking cb @(posedge clk);
  endclocking

  a_urgent_first :
  assert property (disable iff (!rst_n) (eligible & urgent_reg) != '0 |-> (select & urgent_reg) != '0);

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      a_urgent_narrow :
      assert property (disable iff (!rst_n) urgent_reg[ctx] && !flush[ctx] |->
        head_valid[ctx] && head_entry[ctx*ENTRY_W+E_KIND+:`JV_CVTK_W] == `JV_CVTK_NARROW &&
        head_entry[ctx*ENTRY_W+E_TRAP]);
      c_urgent_selected :
      cover property (disable iff (!rst_n) urgent_reg[ctx] && select[ctx]);
      c_urgent_passes :
      cover property (disable iff (!rst_n) urgent_reg[ctx] && select[ctx] && (eligible & ~urgent_reg) != '0);
    end
  endgenerate

endmodule

bind jv_sched_cvt jv_sched_cvt_urgent_chk #(
    .ENTRY_W(ENTRY_W),
    .E_KIND (E_KIND),
    .E_TRAP (E_TRAP)
) u_jv_sched_cvt_urgent_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .urgent_reg(urgent_reg),
    .eligible  (eligible),
    .select    (select),
    .head_valid(head_valid),
    .head_entry(head_entry),
    .flush     (flush)
);

// the wait that the trap-latency bound leaves an op of k read cycles that is its context's
// oldest entry, 12 - k cycles, while no other context has a due or urgent op, its context is
// not a whole step ahead by its urgent lead, no urgent convert op claims its banks and no aged
// load write or store read blocks them
module jv_sched_wait_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire [  `JV_CTX_N-1:0] flush,
    input wire [  `JV_CTX_N-1:0] op_oldest,
    input wire [3*`JV_CTX_N-1:0] head_slots,
    input wire [  `JV_CTX_N-1:0] first_turn,
    input wire [  `JV_CTX_N-1:0] op_urgent,
    input wire [  `JV_CTX_N-1:0] head_mem_blocked,
    input wire [  `JV_CTX_N-1:0] head_cvt_claimed,
    input wire [  `JV_CTX_N-1:0] step_ahead,
    input wire [  `JV_CTX_N-1:0] op_grant
);

  localparam CTX_N = `JV_CTX_N;
  localparam OLDEST_WAIT = 10;

  default clocking cb @(posedge clk);
  endclocking

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_ctx
      wire others_first = ((first_turn | op_urgent) & ~(CTX_N'(1) << ctx)) != '0;
      wire clear_path = !step_ahead[ctx] && !others_first &&
          !head_mem_blocked[ctx] && !head_cvt_claimed[ctx];
      int waited;
      logic qualified;
      int wait_bound;
      always_comb wait_bound = OLDEST_WAIT + 2 - int'(head_slots[3*ctx+:3]);

      always_ff @(posedge clk) begin
        if (!rst_n || !op_oldest[ctx] || op_grant[ctx] || flush[ctx]) begin
          waited <= 0;
          qualified <= 1'b1;
        end else begin
          waited <= waited + 1;
          qualified <= qualified && clear_path;
        end
      end

      a_oldest_granted :
      assert property (disable iff (!rst_n)
        op_oldest[ctx] && qualified && clear_path && waited >= wait_bound |-> op_grant[ctx]);
      c_oldest_waited :
      cover property (disable iff (!rst_n) op_oldest[ctx] && qualified && waited >= 6 && op_grant[ctx]);
    end
  endgenerate

endmodule

bind jv_sched_fma jv_sched_wait_chk u_jv_sched_wait_chk (
    .*,
    .step_ahead(u_arb.step_ahead)
);

// readiness notices ahead of the hold: a head op predicted to turn ready in d cycles does so exactly then unless its
// context is flushed, and no grant other than a due or urgent one goes to a context while a context that goes before
// it by rate or lead in the predicted cycle is predicted to turn ready within the grant's hold, except to an oldest entry
// whose context is a whole step ahead by its urgent lead
module jv_sched_notice_chk (
    input wire                                           clk,
    input wire                                           rst_n,
    input wire        [                   `JV_CTX_N-1:0] flush,
    input wire        [                   `JV_CTX_N-1:0] held,
    input wire        [       `JV_CTX_N*`JV_WEIGHT_W-1:0] weight,
    input wire        [                   `JV_CTX_N-1:0] head_valid,
    input wire        [          `JV_CTX_N*`JV_FQ_W-1:0] head_entry,
    input wire        [                2*`JV_PREG_N-1:0] ready,
    input wire        [       `JV_CTX_N*`JV_AHEAD_N-1:0] ahead,
    input wire        [                   `JV_CTX_N-1:0] op_soon,
    input wire        [                   `JV_CTX_N-1:0] op_later,
    input wire        [                 3*`JV_CTX_N-1:0] op_slots,
    input wire        [                   `JV_CTX_N-1:0] op_oldest,
    input wire        [                   `JV_CTX_N-1:0] grant,
    input wire        [                   `JV_CTX_N-1:0] op_due,
    input wire        [                   `JV_CTX_N-1:0] urgent_now,
    input wire        [                            11:0] lead         [`JV_CTX_N],
    input wire        [                            11:0] urgent_lead  [`JV_CTX_N],
    input wire        [                            11:0] step         [`JV_CTX_N],
    input wire signed [     `JV_WEIGHT_W+`JV_CTX_W+4:0] allow        [`JV_CTX_N]
);

  localparam CTX_N = `JV_CTX_N;
  localparam AHEAD_N = `JV_AHEAD_N;

  default clocking cb @(posedge clk);
  endclocking

  // sources of each head op ready, both halves of every register it reads
  logic [CTX_N-1:0] sources_ready;
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      logic [`JV_FQ_W-1:0] entry;
      logic [`JV_FQ_KIND_W-1:0] kind;
      logic [3:0] used;
      logic [4*`JV_PREG_W-1:0] regs;
      entry = head_entry[c*`JV_FQ_W+:`JV_FQ_W];
      kind = entry[`JV_FQ_KIND+:`JV_FQ_KIND_W];
      used = {kind != `JV_FQ_KIND_FMA_VV, 1'b1, kind != `JV_FQ_KIND_FMAW_VF, 1'b1};
      regs = {entry[`JV_FQ_PC1+:`JV_PREG_W], entry[`JV_FQ_PC0+:`JV_PREG_W],
              entry[`JV_FQ_PB+:`JV_PREG_W], entry[`JV_FQ_PA0+:`JV_PREG_W]};
      sources_ready[c] = head_valid[c];
      for (int r = 0; r < 4; r++) begin
        if (used[r]) sources_ready[c] &= ready[2*int'(regs[r*`JV_PREG_W+:`JV_PREG_W])+:2] == 2'b11;
      end
    end
  end

  // C1: outstanding predictions by cycles from now, bit 0 due in this cycle
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_met
      logic [AHEAD_N:0] expected_reg;
      wire  [AHEAD_N:0] expected = expected_reg | {ahead[ctx*AHEAD_N+:AHEAD_N], 1'b0};
      always_ff @(posedge clk) begin
        if (!rst_n || flush[ctx]) expected_reg <= '0;
        else expected_reg <= expected >> 1;
      end

      a_notice_met :
      assert property (disable iff (!rst_n) expected[0] && !flush[ctx] |-> sources_ready[ctx])
      else $error("ctx %0d: head op predicted ready in this cycle, sources not ready", ctx);
      a_notice_exact :
      assert property (disable iff (!rst_n) expected[AHEAD_N:1] != '0 && !flush[ctx] |-> !sources_ready[ctx])
      else $error("ctx %0d: head op ready before its predicted cycle", ctx);
      c_notice_far :
      cover property (disable iff (!rst_n) ahead[ctx*AHEAD_N+AHEAD_N-1] && !held[ctx]);
    end
  endgenerate

  // C2: each context's notices by cycles ahead, bit d-1 for readiness in d cycles, a held
  // context's included, and whether it is within its rate then, its allowance grown by its
  // weight in every cycle up to then
  logic [AHEAD_N-1:0] notice[CTX_N];
  logic [AHEAD_N:0] in_rate[CTX_N];
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      notice[c] = flush[c] ? '0 : ahead[c*AHEAD_N+:AHEAD_N];
      notice[c][0] |= op_soon[c];
      notice[c][1] |= op_later[c];
      for (int d = 0; d <= AHEAD_N; d++)
        in_rate[c][d] = int'(allow[c]) + d * int'(weight[c*`JV_WEIGHT_W+:`JV_WEIGHT_W]) > 0;
    end
  end

  generate
    for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin : g_withheld
      int hold_cycles;
      logic noticed_first;
      always_comb begin
        hold_cycles = int'(op_slots[3*ctx+:3]);
        noticed_first = 1'b0;
        for (int c = 0; c < CTX_N; c++) begin
          for (int d = 1; d <= AHEAD_N; d++) begin
            if (c != ctx && d < hold_cycles && notice[c][d-1] &&
                ((in_rate[c][d] && !in_rate[ctx][d]) ||
                 (in_rate[c][d] == in_rate[ctx][d] && lead[c] < lead[ctx])))
              noticed_first = 1'b1;
          end
        end
      end

      a_notice_withheld :
      assert property (disable iff (!rst_n) grant[ctx] && op_due == '0 && urgent_now == '0 &&
          !(op_oldest[ctx] && urgent_lead[ctx] >= step[ctx]) |-> !noticed_first)
      else $error("ctx %0d granted for %0d cycles while a context that goes first is predicted ready within them",
                  ctx, hold_cycles);
      c_notice_withheld :
      cover property (disable iff (!rst_n) noticed_first && grant == '0 && op_due == '0);
    end
  endgenerate

endmodule

bind jv_sched_fma jv_sched_notice_chk u_jv_sched_notice_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .held         (held),
    .weight       (csr_weight),
    .head_valid   (head_valid),
    .head_entry   (head_entry),
    .ready        (ready),
    .ahead        (ahead),
    .op_soon      (op_soon),
    .op_later     (op_later),
    .op_slots     (head_slots),
    .op_oldest    (op_oldest),
    .grant        (u_arb.grant),
    .op_due       (u_arb.op_due),
    .urgent_now   (u_arb.urgent_now),
    .lead         (u_arb.lead_reg),
    .urgent_lead  (u_arb.urgent_lead_reg),
    .step         (u_arb.step),
    .allow        (u_arb.allow_reg)
);
