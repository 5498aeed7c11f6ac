`include "jv_defs.vh"

module jv_rename_rob #(
    parameter CTX = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ren_valid,
    // the entry keeps the fields that commit and trap need
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `JV_UOP_W-1:0] ren_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `JV_PREG_W-1:0] ren_pd0,
    input  wire [ `JV_PREG_W-1:0] ren_pd1,
    input  wire [ `JV_PREG_W-1:0] ren_old0,
    input  wire [ `JV_PREG_W-1:0] ren_old1,
    input  wire                   fma_done_valid,
    input  wire [ `JV_DONE_W-1:0] fma_done,
    input  wire                   cvt_done_valid,
    input  wire [ `JV_DONE_W-1:0] cvt_done,
    input  wire                   ld_done_valid,
    input  wire [ `JV_DONE_W-1:0] ld_done,
    input  wire                   st_done_valid,
    input  wire [ `JV_DONE_W-1:0] st_done,
    input  wire                   trap_ack,
    output wire [  `JV_ROB_W-1:0] head,
    output wire [  `JV_ROB_W-1:0] tail,
    output wire [    `JV_ROB_W:0] count,
    output wire                   empty,
    output wire                   full,
    output wire                   commit_now,
    output wire                   trap_now,
    output wire [ `JV_AREG_W-1:0] commit_vd,
    output wire [            1:0] commit_need,
    output wire [ `JV_PREG_W-1:0] commit_new0,
    output wire [ `JV_PREG_W-1:0] commit_new1,
    output wire [ `JV_PREG_W-1:0] commit_old0,
    output wire [ `JV_PREG_W-1:0] commit_old1,
    output wire                   flush,
    output wire                   trap_valid,
    output wire [`JV_CAUSE_W-1:0] trap_cause,
    output wire [  `JV_TAG_W-1:0] trap_tag,
    output wire [ `JV_ELEM_W-1:0] trap_element,
    output wire [ `JV_FLAG_W-1:0] trap_flags,
    output wire                   retire_valid,
    output wire                   retire_store,
    output wire [  `JV_ROB_W-1:0] wait_rob,
    output wire                   wait_valid,
    output wire [  `JV_TAG_W-1:0] retire_tag,
    output wire [ `JV_FLAG_W-1:0] retire_flags
);

  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam UOPC_W = `JV_UOPC_W;
  localparam AREG_W = `JV_AREG_W;
  localparam PREG_W = `JV_PREG_W;
  localparam TAG_W = `JV_TAG_W;
  localparam FLAG_W = `JV_FLAG_W;
  localparam ELEM_W = `JV_ELEM_W;
  localparam LANE_W = `JV_LANE_W;
  localparam DONE_W = `JV_DONE_W;
  localparam CAUSE_W = `JV_CAUSE_W;
  localparam PORT_N = 4;
  localparam PORT_ST = 3;
  localparam [`JV_CTX_W-1:0] CTX_ID = CTX;

  // fields that only commit and the trap record read, kept in a register-file macro
  localparam PAYLOAD_W = 64;
  localparam P_TAG = 0;
  localparam P_VD = P_TAG + TAG_W;
  localparam P_NEW0 = P_VD + AREG_W;
  localparam P_NEW1 = P_NEW0 + PREG_W;
  localparam P_OLD0 = P_NEW1 + PREG_W;
  localparam P_OLD1 = P_OLD0 + PREG_W;
  localparam P_USED = P_OLD1 + PREG_W;

  // entry state
  reg     [        ROB_N-1:0] valid_reg;
  reg     [        ROB_N-1:0] valid_next;
  reg     [        ROB_N-1:0] done0_reg;
  reg     [        ROB_N-1:0] done0_next;
  reg     [        ROB_N-1:0] done1_reg;
  reg     [        ROB_N-1:0] done1_next;
  reg     [        ROB_N-1:0] exc_reg;
  reg     [        ROB_N-1:0] exc_next;
  reg     [ ROB_N*FLAG_W-1:0] flags_reg;
  reg     [ ROB_N*FLAG_W-1:0] flags_next;
  reg     [ ROB_N*ELEM_W-1:0] elem_reg;
  reg     [ ROB_N*ELEM_W-1:0] elem_next;

  // entry payload, written at rename
  reg     [ ROB_N*UOPC_W-1:0] opc_reg;
  reg     [        ROB_N-1:0] illegal_reg;
  reg     [        ROB_N-1:0] trap_en_reg;
  wire    [    PAYLOAD_W-1:0] ren_payload;
  // the pad bits above the fields are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    PAYLOAD_W-1:0] ram_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       P_USED-1:0] head_payload;
  wire                        payload_bypass;
  reg                         payload_bypass_reg;
  reg     [       P_USED-1:0] bypass_payload_reg;

  // pointers
  reg     [        ROB_W-1:0] head_reg;
  reg     [        ROB_W-1:0] head_next;
  reg     [        ROB_W-1:0] tail_reg;
  reg     [        ROB_W-1:0] tail_next;
  reg     [          ROB_W:0] count_reg;
  reg     [          ROB_W:0] count_next;

  // trap record, flush and retire
  reg                         flush_reg;
  reg                         trap_valid_reg;
  reg                         trap_valid_next;
  reg     [      CAUSE_W-1:0] trap_cause_reg;
  reg     [        TAG_W-1:0] trap_tag_reg;
  reg     [       ELEM_W-1:0] trap_element_reg;
  reg     [       FLAG_W-1:0] trap_flags_reg;
  reg                         retire_valid_reg;
  reg                         retire_store_reg;
  reg     [        TAG_W-1:0] retire_tag_reg;
  reg     [       FLAG_W-1:0] retire_flags_reg;

  // completion ports, fma first
  wire    [       PORT_N-1:0] port_valid;
  wire    [PORT_N*DONE_W-1:0] port_event;
  reg     [       PORT_N-1:0] port_hit;
  reg     [ PORT_N*ROB_N-1:0] port_entry;

  reg     [        ROB_N-1:0] event_hit;
  reg     [        ROB_N-1:0] event_group;
  reg     [        ROB_N-1:0] event_done0;
  reg     [        ROB_N-1:0] event_done1;
  reg     [        ROB_N-1:0] event_exc;
  reg     [ ROB_N*FLAG_W-1:0] event_flags;
  reg     [ ROB_N*LANE_W-1:0] event_lane;

  // head verdicts
  reg                         head_trap_reg;
  reg                         head_trap_next;
  reg                         head_ready_reg;
  reg                         head_ready_next;
  reg     [        ROB_N-1:0] trap_next_vec;
  reg     [        ROB_N-1:0] ready_next_vec;
  reg     [       UOPC_W-1:0] verdict_opc;
  reg                         verdict_illegal;
  reg                         verdict_trap_en;
  reg                         verdict_done;
  reg                         verdict_trap;
  reg     [        ROB_N-1:0] ren_write;
  reg     [        ROB_N-1:0] wait_pending;
  reg     [        ROB_N-1:0] wait_upper;
  reg     [        ROB_W-1:0] wait_rob_next;
  reg     [        ROB_W-1:0] wait_rob_reg;
  reg                         wait_valid_reg;

  reg     [       UOPC_W-1:0] ren_opc;
  reg                         ren_done0;
  reg                         ren_done1;

  wire                        head_illegal;
  wire    [       UOPC_W-1:0] head_opc;
  wire    [       FLAG_W-1:0] head_flags;
  wire    [       ELEM_W-1:0] head_elem;
  wire    [        TAG_W-1:0] head_tag;

  reg     [       DONE_W-1:0] done_event;
  integer                     decode_port;
  integer                     decode_entry;
  integer                     update_entry;
  integer                     verdict_entry;
  integer                     write_entry;

  assign port_valid = {st_done_valid, ld_done_valid, cvt_done_valid, fma_done_valid};
  assign port_event = {st_done, ld_done, cvt_done, fma_done};

  // event decode
  always @* begin
    for (decode_port = 0; decode_port < PORT_N; decode_port = decode_port + 1) begin
      done_event = port_event[DONE_W*decode_port+:DONE_W];
      port_hit[decode_port] = port_valid[decode_port] & (done_event[`JV_DONE_CTX] == CTX_ID);
      for (decode_entry = 0; decode_entry < ROB_N; decode_entry = decode_entry + 1) begin
        port_entry[ROB_N*decode_port+decode_entry] = port_hit[decode_port] &
            (done_event[`JV_DONE_ROB] == decode_entry[ROB_W-1:0]);
      end
    end

    // at most one port reports a given entry in a cycle
    for (decode_entry = 0; decode_entry < ROB_N; decode_entry = decode_entry + 1) begin
      event_hit[decode_entry] = 1'b0;
      event_group[decode_entry] = 1'b0;
      event_done0[decode_entry] = 1'b0;
      event_done1[decode_entry] = 1'b0;
      event_exc[decode_entry] = 1'b0;
      event_flags[FLAG_W*decode_entry+:FLAG_W] = {FLAG_W{1'b0}};
      event_lane[LANE_W*decode_entry+:LANE_W] = {LANE_W{1'b0}};
      for (decode_port = 0; decode_port < PORT_N; decode_port = decode_port + 1) begin
        done_event = port_event[DONE_W*decode_port+:DONE_W];
        if (port_entry[ROB_N*decode_port+decode_entry]) begin
          event_hit[decode_entry]   = 1'b1;
          event_group[decode_entry] = event_group[decode_entry] | done_event[`JV_DONE_GRP];
          // a store's event completes it, and its group bit is the half of a faulting slot
          if (decode_port == PORT_ST || done_event[`JV_DONE_GRP]) begin
            event_done1[decode_entry] = 1'b1;
          end else begin
            event_done0[decode_entry] = 1'b1;
          end
          event_flags[FLAG_W*decode_entry+:FLAG_W] = event_flags[FLAG_W*decode_entry+:FLAG_W] |
              done_event[`JV_DONE_FLAGS];
          event_lane[LANE_W*decode_entry+:LANE_W] = event_lane[LANE_W*decode_entry+:LANE_W] |
              done_event[`JV_DONE_LANE];
          event_exc[decode_entry] = event_exc[decode_entry] | done_event[`JV_DONE_EXC];
        end
      end
      event_hit[decode_entry] = event_hit[decode_entry] & valid_reg[decode_entry];
    end
  end

  // groups an op still owes: a store reports only its group 1
  always @* begin
    ren_opc = ren_uop[`JV_UOP_OPC];
    case (ren_opc)
      `JV_UOPC_FMA_VV, `JV_UOPC_MOV: begin
        ren_done0 = 1'b0;
        ren_done1 = 1'b1;
      end
      `JV_UOPC_ST: begin
        ren_done0 = 1'b1;
        ren_done1 = 1'b0;
      end
      default: begin
        ren_done0 = 1'b0;
        ren_done1 = 1'b0;
      end
    endcase
    if (ren_uop[`JV_UOP_ILLEGAL]) begin
      ren_done0 = 1'b1;
      ren_done1 = 1'b1;
    end
  end

  // entry update
  always @* begin
    for (update_entry = 0; update_entry < ROB_N; update_entry = update_entry + 1) begin
      ren_write[update_entry] = ren_valid & (tail_reg == update_entry[ROB_W-1:0]);
      done0_next[update_entry] = done0_reg[update_entry];
      done1_next[update_entry] = done1_reg[update_entry];
      exc_next[update_entry] = exc_reg[update_entry];
      flags_next[FLAG_W*update_entry+:FLAG_W] = flags_reg[FLAG_W*update_entry+:FLAG_W];
      elem_next[ELEM_W*update_entry+:ELEM_W] = elem_reg[ELEM_W*update_entry+:ELEM_W];

      if (ren_write[update_entry]) begin
        done0_next[update_entry] = ren_done0;
        done1_next[update_entry] = ren_done1;
        exc_next[update_entry] = 1'b0;
        flags_next[FLAG_W*update_entry+:FLAG_W] = {FLAG_W{1'b0}};
        elem_next[ELEM_W*update_entry+:ELEM_W] = {ELEM_W{1'b0}};
      end else if (event_hit[update_entry]) begin
        done0_next[update_entry] = done0_reg[update_entry] | event_done0[update_entry];
        done1_next[update_entry] = done1_reg[update_entry] | event_done1[update_entry];
        flags_next[FLAG_W*update_entry+:FLAG_W] = flags_reg[FLAG_W*update_entry+:FLAG_W] |
            event_flags[FLAG_W*update_entry+:FLAG_W];

        // group 0 holds the lower elements, so its lane wins
        if (event_exc[update_entry] && (!exc_reg[update_entry] || !event_group[update_entry])) begin
          exc_next[update_entry] = 1'b1;
          elem_next[ELEM_W*update_entry+:ELEM_W] = {
            event_group[update_entry], event_lane[LANE_W*update_entry+:LANE_W]
          };
        end
      end

      if (trap_now) begin
        valid_next[update_entry] = 1'b0;
      end else if (ren_write[update_entry]) begin
        valid_next[update_entry] = 1'b1;
      end else if (commit_now && (head_reg == update_entry[ROB_W-1:0])) begin
        valid_next[update_entry] = 1'b0;
      end else begin
        valid_next[update_entry] = valid_reg[update_entry];
      end
    end
  end

  // verdicts of every entry as it stands next cycle, so the head's are ready from a register
  always @* begin
    for (verdict_entry = 0; verdict_entry < ROB_N; verdict_entry = verdict_entry + 1) begin
      if (ren_write[verdict_entry]) begin
        verdict_opc = ren_opc;
        verdict_illegal = ren_uop[`JV_UOP_ILLEGAL];
        verdict_trap_en = ren_uop[`JV_UOP_TRAP_EN];
      end else begin
        verdict_opc = opc_reg[UOPC_W*verdict_entry+:UOPC_W];
        verdict_illegal = illegal_reg[verdict_entry];
        verdict_trap_en = trap_en_reg[verdict_entry];
      end
      verdict_done = done0_next[verdict_entry] & done1_next[verdict_entry];
      verdict_trap = verdict_illegal | (verdict_done & exc_next[verdict_entry] &
          ((verdict_opc == `JV_UOPC_LD) | (verdict_opc == `JV_UOPC_ST) | verdict_trap_en));
      trap_next_vec[verdict_entry] = valid_next[verdict_entry] & verdict_trap;
      ready_next_vec[verdict_entry] = valid_next[verdict_entry] & verdict_done & ~verdict_trap;
    end
    head_trap_next  = trap_next_vec[head_next];
    head_ready_next = ready_next_vec[head_next];
  end

  // the macro reads the next head a cycle ahead, and an entry written in that cycle is
  // taken from a copy instead, because the macro must not read the row it writes
  assign ren_payload = {
    {(PAYLOAD_W - P_USED) {1'b0}},
    ren_old1,
    ren_old0,
    ren_pd1,
    ren_pd0,
    ren_uop[`JV_UOP_VD],
    ren_uop[`JV_UOP_TAG]
  };
  assign payload_bypass = ren_valid & (tail_reg == head_next);

  jv_ram_1r1w #(
      .DEPTH(ROB_N),
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk    (clk),
      .rd_en  (~payload_bypass),
      .rd_addr(head_next),
      .rd_data(ram_payload),
      .wr_en  (ren_valid),
      .wr_addr(tail_reg),
      .wr_data(ren_payload)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_bypass_reg <= 1'b0;
    end else begin
      payload_bypass_reg <= payload_bypass;
    end
  end

  always @(posedge clk) begin
    bypass_payload_reg <= ren_payload[P_USED-1:0];
  end

  assign head_payload = payload_bypass_reg ? bypass_payload_reg : ram_payload[P_USED-1:0];

  assign head_illegal = illegal_reg[head_reg];
  assign head_opc = opc_reg[UOPC_W*head_reg+:UOPC_W];
  assign head_flags = flags_reg[FLAG_W*head_reg+:FLAG_W];
  assign head_elem = elem_reg[ELEM_W*head_reg+:ELEM_W];
  assign head_tag = head_payload[P_TAG+:TAG_W];

  assign trap_now = head_trap_reg;
  assign commit_now = head_ready_reg;

  assign commit_vd = head_payload[P_VD+:AREG_W];
  assign commit_new0 = head_payload[P_NEW0+:PREG_W];
  assign commit_new1 = head_payload[P_NEW1+:PREG_W];
  assign commit_old0 = head_payload[P_OLD0+:PREG_W];
  assign commit_old1 = head_payload[P_OLD1+:PREG_W];
  assign commit_need  = (head_opc == `JV_UOPC_FMAW_VV || head_opc == `JV_UOPC_FMAW_VF ||
      head_opc == `JV_UOPC_CVT_W) ? 2'd2 : (head_opc == `JV_UOPC_ST) ? 2'd0 : 2'd1;

  // oldest entry not yet done, as it stands next cycle
  always @* begin : b_wait
    integer entry;

    wait_pending = valid_next & ~(done0_next & done1_next);
    wait_upper = wait_pending & ({ROB_N{1'b1}} << head_next);
    wait_rob_next = {ROB_W{1'b0}};
    for (entry = ROB_N - 1; entry >= 0; entry = entry - 1) begin
      if (wait_pending[entry]) wait_rob_next = entry[ROB_W-1:0];
    end
    for (entry = ROB_N - 1; entry >= 0; entry = entry - 1) begin
      if (wait_upper[entry]) wait_rob_next = entry[ROB_W-1:0];
    end
  end

  // pointers
  always @* begin
    head_next  = head_reg + {{(ROB_W - 1) {1'b0}}, commit_now};
    tail_next  = tail_reg + {{(ROB_W - 1) {1'b0}}, ren_valid};
    count_next = count_reg + {{ROB_W{1'b0}}, ren_valid} - {{ROB_W{1'b0}}, commit_now};
    if (trap_now) begin
      tail_next  = head_reg;
      count_next = {(ROB_W + 1) {1'b0}};
    end
    trap_valid_next = trap_now | (trap_valid_reg & ~trap_ack);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ROB_N{1'b0}};
      head_reg <= {ROB_W{1'b0}};
      tail_reg <= {ROB_W{1'b0}};
      count_reg <= {(ROB_W + 1) {1'b0}};
      head_trap_reg <= 1'b0;
      head_ready_reg <= 1'b0;
      flush_reg <= 1'b0;
      trap_valid_reg <= 1'b0;
      retire_valid_reg <= 1'b0;
      retire_store_reg <= 1'b0;
      wait_rob_reg <= {ROB_W{1'b0}};
      wait_valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      count_reg <= count_next;
      head_trap_reg <= head_trap_next;
      head_ready_reg <= head_ready_next;
      flush_reg <= trap_now;
      trap_valid_reg <= trap_valid_next;
      retire_valid_reg <= commit_now;
      retire_store_reg <= commit_now & (head_opc == `JV_UOPC_ST);
      wait_rob_reg <= wait_rob_next;
      wait_valid_reg <= |wait_pending;
    end
  end

  // group state is written at rename before any use
  always @(posedge clk) begin
    done0_reg <= done0_next;
    done1_reg <= done1_next;
    exc_reg   <= exc_next;
    flags_reg <= flags_next;
    elem_reg  <= elem_next;
  end

  always @(posedge clk) begin
    for (write_entry = 0; write_entry < ROB_N; write_entry = write_entry + 1) begin
      if (ren_write[write_entry]) begin
        opc_reg[UOPC_W*write_entry+:UOPC_W] <= ren_opc;
        illegal_reg[write_entry] <= ren_uop[`JV_UOP_ILLEGAL];
        trap_en_reg[write_entry] <= ren_uop[`JV_UOP_TRAP_EN];
      end
    end
  end

  // trap record, held until acknowledged
  always @(posedge clk) begin
    if (!rst_n) begin
      trap_cause_reg <= `JV_CAUSE_NONE;
      trap_tag_reg <= {TAG_W{1'b0}};
      trap_element_reg <= {ELEM_W{1'b0}};
      trap_flags_reg <= {FLAG_W{1'b0}};
    end else if (trap_now) begin
      trap_tag_reg <= head_tag;
      if (head_illegal) begin
        trap_cause_reg   <= `JV_CAUSE_ILLEGAL;
        trap_element_reg <= {ELEM_W{1'b0}};
        trap_flags_reg   <= {FLAG_W{1'b0}};
      end else if (head_opc == `JV_UOPC_LD || head_opc == `JV_UOPC_ST) begin
        trap_cause_reg   <= `JV_CAUSE_MEMFAULT;
        trap_element_reg <= head_elem;
        trap_flags_reg   <= {FLAG_W{1'b0}};
      end else begin
        trap_cause_reg   <= `JV_CAUSE_OVERFLOW;
        trap_element_reg <= head_elem;
        trap_flags_reg   <= head_flags;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_tag_reg   <= {TAG_W{1'b0}};
      retire_flags_reg <= {FLAG_W{1'b0}};
    end else if (commit_now) begin
      retire_tag_reg   <= head_tag;
      retire_flags_reg <= head_flags;
    end
  end

  assign head         = head_reg;
  assign tail         = tail_reg;
  assign count        = count_reg;
  assign empty        = (count_reg == {(ROB_W + 1) {1'b0}});
  assign full         = count_reg[ROB_W];
  assign flush        = flush_reg;
  assign trap_valid   = trap_valid_reg;
  assign trap_cause   = trap_cause_reg;
  assign trap_tag     = trap_tag_reg;
  assign trap_element = trap_element_reg;
  assign trap_flags   = trap_flags_reg;
  assign retire_valid = retire_valid_reg;
  assign retire_store = retire_store_reg;
  assign wait_rob     = wait_rob_reg;
  assign wait_valid   = wait_valid_reg;
  assign retire_tag   = retire_tag_reg;
  assign retire_flags = retire_flags_reg;

endmodule
