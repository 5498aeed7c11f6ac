`include "jv_defs.vh"

module jv_rename_chk (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [                      `JV_CTX_N-1:0] iq_valid,
    input wire [            `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    input wire [                      `JV_CTX_N-1:0] iq_pop,
    input wire [                      `JV_CTX_N-1:0] fma_room,
    input wire [                      `JV_CTX_N-1:0] cvt_room,
    input wire [                      `JV_CTX_N-1:0] ld_room,
    input wire [                      `JV_CTX_N-1:0] st_room,
    input wire                                       disp_valid,
    // register fields and opcode only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                     `JV_DISP_W-1:0] disp_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [                      `JV_CTX_N-1:0] rob_empty,
    input wire [                      `JV_CTX_N-1:0] flush,
    input wire [                      `JV_CTX_N-1:0] trap_valid,
    input wire [          `JV_CTX_N*`JV_CAUSE_W-1:0] trap_cause,
    input wire [            `JV_CTX_N*`JV_TAG_W-1:0] trap_tag,
    input wire [           `JV_CTX_N*`JV_ELEM_W-1:0] trap_element,
    input wire [           `JV_CTX_N*`JV_FLAG_W-1:0] trap_flags,
    input wire [                      `JV_CTX_N-1:0] trap_ack,
    input wire [                      `JV_CTX_N-1:0] retire_valid,
    input wire [            `JV_CTX_N*`JV_TAG_W-1:0] retire_tag,
    input wire [                     `JV_PREG_N-1:0] free_vec,
    input wire [                     `JV_PREG_N-1:0] free_return,
    input wire [                     `JV_FREE_W-1:0] free_count,
    input wire [           `JV_CTX_N*`JV_PREG_N-1:0] alloc_mask_reg,
    input wire [`JV_CTX_N*`JV_AREG_N*`JV_PREG_W-1:0] committed_map_reg,
    input wire [           `JV_CTX_N*`JV_FREE_W-1:0] held_reg,
    input wire [        `JV_CTX_N*(`JV_ROB_W+1)-1:0] rob_count,
    input wire [                      `JV_CTX_N-1:0] eligible,
    input wire [                      `JV_CTX_N-1:0] commit_now,
    input wire [                      `JV_CTX_N-1:0] trap_now
);

  localparam CTX_N = `JV_CTX_N;
  localparam AREG_N = `JV_AREG_N;
  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam UOP_W = `JV_UOP_W;
  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam TAG_W = `JV_TAG_W;
  localparam COUNT_W = `JV_FREE_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam integer SPARE_N = `JV_FREE_N;

  // ownership of every physical register
  int unsigned owners[PREG_N];
  logic partition_ok;
  int bad_preg;
  logic [PREG_W-1:0] mapped_preg;
  int unsigned reserve_sum;

  always_comb begin
    for (int preg = 0; preg < PREG_N; preg++) begin
      owners[preg] = free_vec[preg] ? 1 : 0;
      for (int ctx = 0; ctx < CTX_N; ctx++) begin
        owners[preg] += alloc_mask_reg[PREG_N*ctx+preg] ? 1 : 0;
      end
    end
    for (int ctx = 0; ctx < CTX_N; ctx++) begin
      for (int areg = 0; areg < AREG_N; areg++) begin
        mapped_preg = committed_map_reg[MAP_W*ctx+PREG_W*areg+:PREG_W];
        if (mapped_preg < PREG_N) owners[mapped_preg] += 1;
        else owners[0] += 2;
      end
    end
    partition_ok = 1'b1;
    bad_preg = -1;
    for (int preg = PREG_N - 1; preg >= 0; preg--) begin
      if (owners[preg] != 1) begin
        partition_ok = 1'b0;
        bad_preg = preg;
      end
    end

    reserve_sum = 0;
    for (int ctx = 0; ctx < CTX_N; ctx++) begin
      if (held_reg[COUNT_W*ctx+:COUNT_W] < `JV_RESERVE) begin
        reserve_sum += `JV_RESERVE - int'(held_reg[COUNT_W*ctx+:COUNT_W]);
      end
    end
  end

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) partition_ok)
  else
    $error("rename: physical register %0d is not exactly one of free, mapped, pending", bad_preg);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == $countones(free_vec))
  else $error("rename: free count %0d, free list holds %0d", free_count, $countones(free_vec));

  // the scheduler drops a register's write-buffer entry in the cycle after its return, which
  // is the first cycle in which rename can take the register again
  a_return_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (free_return & free_vec) == '0);
  a_return_free_next :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (free_vec & $past(
      free_return
  )) == $past(
      free_return
  ));

  a_reserve_cover :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) >= reserve_sum)
  else $error("rename: free count %0d below the unused reserves %0d", free_count, reserve_sum);

  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> int'(free_count) == SPARE_N && held_reg == '0 &&
      alloc_mask_reg == '0 && rob_empty == '1 && trap_valid == '0 && retire_valid == '0)
  else $error("rename: state not reset");

  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(iq_pop))
  else $error("rename: more than one context renamed");

  // dispatched registers
  logic [PREG_W-1:0] pd0, pd1, pa0, pa1, pb, pc0, pc1;
  logic [2:0] disp_opc;
  logic sources_ok;
  logic dests_ok;

  function automatic logic in_use(input logic [PREG_W-1:0] preg, input logic [PREG_N-1:0] free);
    return (preg < PREG_N) && !free[preg];
  endfunction

  function automatic logic takeable(input logic [PREG_W-1:0] preg, input logic [PREG_N-1:0] free);
    return (preg < PREG_N) && free[preg];
  endfunction

  always_comb begin
    pd0 = disp_bus[`JV_DISP_PD0];
    pd1 = disp_bus[`JV_DISP_PD1];
    pa0 = disp_bus[`JV_DISP_PA0];
    pa1 = disp_bus[`JV_DISP_PA1];
    pb = disp_bus[`JV_DISP_PB];
    pc0 = disp_bus[`JV_DISP_PC0];
    pc1 = disp_bus[`JV_DISP_PC1];
    disp_opc = disp_bus[`JV_DISP_OPC];
    case (disp_opc)
      `JV_UOPC_FMAW_VV: begin
        sources_ok = in_use(pa0, free_vec) && in_use(pb, free_vec) && in_use(pc0, free_vec) &&
            in_use(pc1, free_vec);
        dests_ok = takeable(pd0, free_vec) && takeable(pd1, free_vec) && (pd0 != pd1);
      end
      `JV_UOPC_FMAW_VF: begin
        sources_ok = in_use(pa0, free_vec) && in_use(pc0, free_vec) && in_use(pc1, free_vec);
        dests_ok   = takeable(pd0, free_vec) && takeable(pd1, free_vec) && (pd0 != pd1);
      end
      `JV_UOPC_FMA_VV: begin
        sources_ok = in_use(pa0, free_vec) && in_use(pb, free_vec) && in_use(pc0, free_vec);
        dests_ok   = takeable(pd0, free_vec);
      end
      `JV_UOPC_CVT_N: begin
        sources_ok = in_use(pa0, free_vec) && in_use(pa1, free_vec);
        dests_ok   = takeable(pd0, free_vec);
      end
      `JV_UOPC_CVT_W: begin
        sources_ok = in_use(pa0, free_vec);
        dests_ok   = takeable(pd0, free_vec) && takeable(pd1, free_vec) && (pd0 != pd1);
      end
      `JV_UOPC_LD: begin
        sources_ok = 1'b1;
        dests_ok   = takeable(pd0, free_vec);
      end
      `JV_UOPC_ST: begin
        sources_ok = in_use(pa0, free_vec);
        dests_ok   = 1'b1;
      end
      default: begin
        sources_ok = in_use(pa0, free_vec);
        dests_ok   = takeable(pd0, free_vec);
      end
    endcase
  end

  a_disp_sources :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> sources_ok)
  else $error("rename: dispatch of opcode %0d reads a free register", disp_opc);

  a_disp_dests :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> dests_ok)
  else $error("rename: dispatch of opcode %0d writes a register that is not free", disp_opc);

  a_disp_pick :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |->
      iq_pop[disp_bus[`JV_DISP_CTX]])
  else $error("rename: dispatch without a rename");

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      /* verilator lint_off UNUSEDSIGNAL */
      wire [UOP_W-1:0] head_uop = iq_uop[UOP_W*c+:UOP_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [2:0] head_opc = head_uop[`JV_UOP_OPC];
      wire head_illegal = head_uop[`JV_UOP_ILLEGAL];
      wire [ROB_W:0] count = rob_count[(ROB_W+1)*c+:ROB_W+1];
      wire [ROB_W-1:0] head = rob_head[ROB_W*c+:ROB_W];
      wire [COUNT_W-1:0] held = held_reg[COUNT_W*c+:COUNT_W];
      wire [PREG_N-1:0] mask = alloc_mask_reg[PREG_N*c+:PREG_N];
      wire [`JV_CAUSE_W+TAG_W+`JV_ELEM_W+`JV_FLAG_W-1:0] record = {
        trap_cause[`JV_CAUSE_W*c+:`JV_CAUSE_W],
        trap_tag[TAG_W*c+:TAG_W],
        trap_element[`JV_ELEM_W*c+:`JV_ELEM_W],
        trap_flags[`JV_FLAG_W*c+:`JV_FLAG_W]
      };
      wire fma_kind = (head_opc == `JV_UOPC_FMAW_VV) || (head_opc == `JV_UOPC_FMAW_VF) ||
          (head_opc == `JV_UOPC_FMA_VV);
      wire cvt_kind = (head_opc == `JV_UOPC_CVT_N) || (head_opc == `JV_UOPC_CVT_W) ||
          (head_opc == `JV_UOPC_MOV);

      // tags in rename order, for the retire order check
      logic [TAG_W-1:0] shadow_tag[ROB_N];
      logic [ROB_W-1:0] shadow_head;
      logic [ROB_W:0] shadow_count;
      logic [TAG_W-1:0] expected_tag;

      // last cycle's values, with no event in a reset cycle; kept by hand because $past inside
      // this generate loop sampled another context's signal in Verilator
      logic [ROB_W-1:0] last_head;
      logic last_commit;
      logic last_trap_now;
      logic last_hold;
      logic last_release;
      logic [$bits(record)-1:0] last_record;

      always_ff @(posedge clk) begin
        last_head <= head;
        last_commit <= rst_n && commit_now[c];
        last_trap_now <= rst_n && trap_now[c];
        last_hold <= rst_n && trap_valid[c] && !trap_ack[c];
        last_release <= rst_n && trap_valid[c] && trap_ack[c];
        last_record <= record;
      end

      always_ff @(posedge clk) begin
        if (!rst_n || trap_now[c]) begin
          shadow_count <= '0;
          if (!rst_n) shadow_head <= '0;
        end else begin
          if (commit_now[c]) begin
            expected_tag <= shadow_tag[shadow_head];
            shadow_head  <= shadow_head + 1'b1;
          end
          if (iq_pop[c]) begin
            shadow_tag[shadow_head+shadow_count[ROB_W-1:0]] <= head_uop[`JV_UOP_TAG];
          end
          shadow_count <= shadow_count + (ROB_W + 1)'(iq_pop[c]) - (ROB_W + 1)'(commit_now[c]);
        end
      end

      // bookkeeping
      a_held :
      assert property (@(posedge clk) disable iff (!rst_n) int'(held) == $countones(mask))
      else $error("rename ctx %0d: held %0d, allocation mask holds %0d", c, held, $countones(mask));

      a_rob_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= ROB_N)
      else $error("rename ctx %0d: reorder count %0d", c, count);

      a_rob_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) !(count == ROB_N && iq_pop[c] &&
          !commit_now[c]))
      else $error("rename ctx %0d: rename into a full reorder buffer", c);

      a_rob_empty :
      assert property (@(posedge clk) disable iff (!rst_n) rob_empty[c] == (count == 0))
      else $error("rename ctx %0d: rob_empty disagrees with the count", c);

      a_shadow_count :
      assert property (@(posedge clk) disable iff (!rst_n) shadow_count == count)
      else
        $error(
            "rename ctx %0d: reorder count %0d, renamed and not retired %0d", c, count, shadow_count
        );

      // commit
      a_commit_held :
      assert property (@(posedge clk) disable iff (!rst_n) commit_now[c] |-> count != 0)
      else $error("rename ctx %0d: commit from an empty reorder buffer", c);

      a_commit_order :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && last_commit |-> head == last_head + 1'b1)
      else $error("rename ctx %0d: commit out of order", c);

      a_head_hold :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && !last_commit |-> head == last_head)
      else $error("rename ctx %0d: head moved without a commit", c);

      a_retire_tag :
      assert property (@(posedge clk) disable iff (!rst_n) retire_valid[c] |->
          retire_tag[TAG_W*c+:TAG_W] == expected_tag)
      else
        $error(
            "rename ctx %0d: retired tag %0h, oldest renamed %0h",
            c,
            retire_tag[TAG_W*c+:TAG_W],
            expected_tag
        );

      a_retire_after_commit :
      assert property (@(posedge clk) disable iff (!rst_n) retire_valid[c] == last_commit)
      else $error("rename ctx %0d: retire is not the cycle after a commit", c);

      // trap
      a_trap_not_commit :
      assert property (@(posedge clk) disable iff (!rst_n) trap_now[c] |-> !commit_now[c])
      else $error("rename ctx %0d: trap and commit in one cycle", c);

      a_trap_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) trap_valid[c] |-> !retire_valid[c] &&
          !commit_now[c] && rob_empty[c] && !trap_now[c])
      else $error("rename ctx %0d: activity while its trap is pending", c);

      a_trap_empties :
      assert property (@(posedge clk) disable iff (!rst_n) last_trap_now |-> rob_empty[c] &&
          held == 0 && trap_valid[c])
      else $error("rename ctx %0d: rollback incomplete", c);

      a_flush_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) flush[c] == last_trap_now)
      else $error("rename ctx %0d: flush is not the cycle after the trap", c);

      a_trap_hold :
      assert property (@(posedge clk) disable iff (!rst_n) last_hold |-> trap_valid[c] &&
          record == last_record)
      else $error("rename ctx %0d: trap record changed before its acknowledge", c);

      a_trap_release :
      assert property (@(posedge clk) disable iff (!rst_n) last_release |-> !trap_valid[c])
      else $error("rename ctx %0d: trap record kept after its acknowledge", c);

      a_trap_rise :
      assert property (@(posedge clk) disable iff (!rst_n) trap_valid[c] |-> last_trap_now ||
          last_hold)
      else $error("rename ctx %0d: trap record without a trap", c);

      // rename eligibility
      a_pop_blocked :
      assert property (@(posedge clk) disable iff (!rst_n) iq_pop[c] |-> iq_valid[c] &&
          !trap_now[c] && !flush[c] && !trap_valid[c])
      else $error("rename ctx %0d: rename while not eligible", c);

      // round robin: a context that stays eligible is renamed within one turn
      logic [2:0] passed_over;

      always_ff @(posedge clk) begin
        if (!rst_n || !eligible[c] || iq_pop[c]) passed_over <= '0;
        else if (passed_over != '1) passed_over <= passed_over + 1'b1;
      end

      a_pop_eligible :
      assert property (@(posedge clk) disable iff (!rst_n) iq_pop[c] |-> eligible[c])
      else $error("rename ctx %0d: renamed while not eligible", c);

      a_round_robin :
      assert property (@(posedge clk) disable iff (!rst_n) passed_over < CTX_N)
      else $error("rename ctx %0d: eligible and passed over %0d times", c, passed_over);

      a_pop_room :
      assert property (@(posedge clk) disable iff (!rst_n) iq_pop[c] && !head_illegal |->
          (fma_kind ? fma_room[c] : cvt_kind ? cvt_room[c] :
           (head_opc == `JV_UOPC_LD) ? ld_room[c] : st_room[c]))
      else $error("rename ctx %0d: rename with no room in the unit queue", c);

      a_disp_illegal :
      assert property (@(posedge clk) disable iff (!rst_n) iq_pop[c] |->
          disp_valid == !head_illegal)
      else $error("rename ctx %0d: dispatch of an illegal op", c);
    end
  endgenerate

endmodule

bind jv_rename jv_rename_chk u_rename_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .iq_valid         (iq_valid),
    .iq_uop           (iq_uop),
    .iq_pop           (iq_pop),
    .fma_room         (fma_room),
    .cvt_room         (cvt_room),
    .ld_room          (ld_room),
    .st_room          (st_room),
    .disp_valid       (disp_valid),
    .disp_bus         (disp_bus),
    .rob_head         (rob_head),
    .rob_empty        (rob_empty),
    .flush            (flush),
    .trap_valid       (trap_valid),
    .trap_cause       (trap_cause),
    .trap_tag         (trap_tag),
    .trap_element     (trap_element),
    .trap_flags       (trap_flags),
    .trap_ack         (trap_ack),
    .retire_valid     (retire_valid),
    .retire_tag       (retire_tag),
    .free_vec         (free_vec),
    .free_return      (free_return),
    .free_count       (free_count),
    .alloc_mask_reg   (alloc_mask_reg),
    .committed_map_reg(committed_map_reg),
    .held_reg         (held_reg),
    .rob_count        (rob_count),
    .eligible         (eligible),
    .commit_now       (commit_now),
    .trap_now         (trap_now)
);

module jv_rename_rob_chk (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire                                         ren_valid,
    input wire [                        `JV_ROB_W-1:0] head_reg,
    input wire [                        `JV_ROB_W-1:0] tail_reg,
    input wire [                          `JV_ROB_W:0] count_reg,
    input wire [                        `JV_ROB_N-1:0] valid_reg,
    input wire [                        `JV_ROB_N-1:0] illegal_reg,
    input wire                                         head_trap_reg,
    input wire                                         head_ready_reg,
    // the pad bits above the fields are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                                 63:0] ren_payload,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`JV_TAG_W+`JV_AREG_W+4*`JV_PREG_W-1:0] head_payload
);

  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam P_USED = `JV_TAG_W + `JV_AREG_W + 4 * `JV_PREG_W;

  // rows as written at rename
  logic [P_USED-1:0] shadow_row[ROB_N];
  logic [ ROB_N-1:0] window;

  always_ff @(posedge clk) begin
    if (ren_valid) shadow_row[tail_reg] <= ren_payload[P_USED-1:0];
  end

  always_comb begin
    for (int age = 0; age < ROB_N; age++) begin
      window[ROB_W'(head_reg+ROB_W'(age))] = age < int'(count_reg);
    end
  end

  a_rob_window :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= ROB_N &&
      tail_reg == head_reg + count_reg[ROB_W-1:0] && valid_reg == window)
  else
    $error(
        "rename rob: head %0d tail %0d count %0d valid %h", head_reg, tail_reg, count_reg, valid_reg
    );

  a_rob_head :
  assert property (@(posedge clk) disable iff (!rst_n) (!head_ready_reg || (count_reg != 0 &&
      !illegal_reg[head_reg] && !head_trap_reg)) && (!head_trap_reg || count_reg != 0))
  else $error("rename rob: head verdict for entry %0d does not match its state", head_reg);

  a_rob_payload :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg != 0 |->
      head_payload == shadow_row[head_reg])
  else $error("rename rob: head payload %h, written %h", head_payload, shadow_row[head_reg]);

endmodule

bind jv_rename_rob jv_rename_rob_chk u_rename_rob_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ren_valid     (ren_valid),
    .head_reg      (head_reg),
    .tail_reg      (tail_reg),
    .count_reg     (count_reg),
    .valid_reg     (valid_reg),
    .illegal_reg   (illegal_reg),
    .head_trap_reg (head_trap_reg),
    .head_ready_reg(head_ready_reg),
    .ren_payload   (ren_payload),
    .head_payload  (head_payload)
);

module jv_rename_chain_chk (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [            `JV_CTX_N*`JV_UOP_W-1:0] iq_uop,
    input wire [                      `JV_CTX_N-1:0] iq_pop,
    input wire [                     `JV_PREG_W-1:0] pd0,
    input wire [                     `JV_PREG_W-1:0] pd1,
    input wire [                     `JV_PREG_W-1:0] old0,
    input wire [                     `JV_PREG_W-1:0] old1,
    input wire [            `JV_CTX_N*`JV_ROB_W-1:0] rob_head,
    input wire [            `JV_CTX_N*`JV_ROB_W-1:0] rob_tail,
    input wire [        `JV_CTX_N*(`JV_ROB_W+1)-1:0] rob_count,
    input wire [                      `JV_CTX_N-1:0] commit_now,
    input wire [                      `JV_CTX_N-1:0] trap_now,
    input wire [           `JV_CTX_N*`JV_AREG_W-1:0] commit_vd,
    input wire [                    `JV_CTX_N*2-1:0] commit_need,
    input wire [           `JV_CTX_N*`JV_PREG_W-1:0] commit_new0,
    input wire [           `JV_CTX_N*`JV_PREG_W-1:0] commit_new1,
    input wire [           `JV_CTX_N*`JV_PREG_W-1:0] commit_old0,
    input wire [           `JV_CTX_N*`JV_PREG_W-1:0] commit_old1,
    input wire [`JV_CTX_N*`JV_AREG_N*`JV_PREG_W-1:0] spec_map_reg,
    input wire [`JV_CTX_N*`JV_AREG_N*`JV_PREG_W-1:0] committed_map_reg,
    input wire [           `JV_CTX_N*`JV_PREG_N-1:0] alloc_mask_reg,
    input wire [           `JV_CTX_N*`JV_FREE_W-1:0] held_reg,
    input wire [                     `JV_FREE_W-1:0] free_count,
    input wire [                    `JV_CTX_N*3-1:0] rule1_reg,
    input wire [                    `JV_CTX_N*3-1:0] rule2_reg
);

  localparam CTX_N = `JV_CTX_N;
  localparam AREG_N = `JV_AREG_N;
  localparam AREG_W = `JV_AREG_W;
  localparam PREG_N = `JV_PREG_N;
  localparam PREG_W = `JV_PREG_W;
  localparam UOP_W = `JV_UOP_W;
  localparam ROB_N = `JV_ROB_N;
  localparam ROB_W = `JV_ROB_W;
  localparam COUNT_W = `JV_FREE_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam NEED_N = 3;
  localparam integer RESERVE = `JV_RESERVE;
  localparam integer SPARE_N = `JV_FREE_N;

  function automatic int op_need(input logic [UOP_W-1:0] uop);
    if (uop[`JV_UOP_ILLEGAL]) return 0;
    case (uop[`JV_UOP_OPC])
      `JV_UOPC_FMAW_VV, `JV_UOPC_FMAW_VF, `JV_UOPC_CVT_W: return 2;
      `JV_UOPC_ST: return 0;
      default: return 1;
    endcase
  endfunction

  function automatic logic [AREG_W-1:0] odd_name(input logic [AREG_W-1:0] name);
    return {name[AREG_W-1:1], 1'b1};
  endfunction

  // unused reserves and the total held
  int reserve_left[CTX_N];
  int reserve_sum;
  int held_sum;

  always_comb begin
    reserve_sum = 0;
    held_sum = 0;
    for (int ctx = 0; ctx < CTX_N; ctx++) begin
      reserve_left[ctx] = (int'(held_reg[COUNT_W*ctx+:COUNT_W]) >= RESERVE) ? 0 :
          RESERVE - int'(held_reg[COUNT_W*ctx+:COUNT_W]);
      reserve_sum += reserve_left[ctx];
      held_sum += int'(held_reg[COUNT_W*ctx+:COUNT_W]);
    end
  end

  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) + held_sum == SPARE_N)
  else
    $error(
        "rename: free count %0d and held %0d do not add up to %0d", free_count, held_sum, SPARE_N
    );

  genvar c;
  generate
    for (c = 0; c < CTX_N; c = c + 1) begin : g_ctx
      wire [ROB_W-1:0] head = rob_head[ROB_W*c+:ROB_W];
      wire [ROB_W:0] count = rob_count[(ROB_W+1)*c+:ROB_W+1];
      wire [MAP_W-1:0] spec = spec_map_reg[MAP_W*c+:MAP_W];
      wire [MAP_W-1:0] committed = committed_map_reg[MAP_W*c+:MAP_W];
      wire [PREG_N-1:0] mask = alloc_mask_reg[PREG_N*c+:PREG_N];
      wire [COUNT_W-1:0] held = held_reg[COUNT_W*c+:COUNT_W];
      wire [NEED_N-1:0] rule1 = rule1_reg[NEED_N*c+:NEED_N];
      wire [NEED_N-1:0] rule2 = rule2_reg[NEED_N*c+:NEED_N];

      // entries as renamed
      logic [AREG_W-1:0] entry_vd[ROB_N];
      logic [PREG_W-1:0] entry_new0[ROB_N];
      logic [PREG_W-1:0] entry_new1[ROB_N];
      logic [PREG_W-1:0] entry_old0[ROB_N];
      logic [PREG_W-1:0] entry_old1[ROB_N];
      int entry_need[ROB_N];

      always_ff @(posedge clk) begin
        if (iq_pop[c]) begin
          entry_vd[rob_tail[ROB_W*c+:ROB_W]]   <= iq_uop[UOP_W*c+`JV_UOP_VD_LSB+:AREG_W];
          entry_new0[rob_tail[ROB_W*c+:ROB_W]] <= pd0;
          entry_new1[rob_tail[ROB_W*c+:ROB_W]] <= pd1;
          entry_old0[rob_tail[ROB_W*c+:ROB_W]] <= old0;
          entry_old1[rob_tail[ROB_W*c+:ROB_W]] <= old1;
          entry_need[rob_tail[ROB_W*c+:ROB_W]] <= op_need(iq_uop[UOP_W*c+:UOP_W]);
        end
      end

      // entries by slot, with their age behind the head
      logic [ROB_N-1:0] live;
      logic [ROB_W-1:0] age[ROB_N];
      logic [AREG_W-1:0] name[ROB_N][2];
      logic [PREG_W-1:0] fresh[ROB_N][2];
      logic [PREG_W-1:0] replaced[ROB_N][2];
      logic writes[ROB_N][2];

      always_comb begin
        for (int slot = 0; slot < ROB_N; slot++) begin
          age[slot] = ROB_W'(slot) - head;
          live[slot] = {1'b0, age[slot]} < count;
          name[slot][0] = entry_vd[slot];
          name[slot][1] = odd_name(entry_vd[slot]);
          fresh[slot][0] = entry_new0[slot];
          fresh[slot][1] = entry_new1[slot];
          replaced[slot][0] = entry_old0[slot];
          replaced[slot][1] = entry_old1[slot];
          writes[slot][0] = live[slot] && entry_need[slot] != 0;
          writes[slot][1] = live[slot] && entry_need[slot] == 2;
        end
      end

      // the writers of an architectural register form a chain, followed by recording for each
      // written half the writer it replaces and for each name its youngest writer
      logic link_valid[ROB_N][2];
      logic [ROB_W-1:0] link_slot[ROB_N][2];
      logic link_half[ROB_N][2];
      logic last_valid[AREG_N];
      logic [ROB_W-1:0] last_slot[AREG_N];
      logic last_half[AREG_N];
      logic link_kept[ROB_N][2];
      logic last_kept[AREG_N];
      logic [AREG_W-1:0] rename_name;
      logic rename_writes;

      always_comb begin
        for (int slot = 0; slot < ROB_N; slot++) begin
          for (int half = 0; half < 2; half++) begin
            link_kept[slot][half] = link_valid[slot][half] &&
                !(commit_now[c] && link_slot[slot][half] == head);
          end
        end
        for (int areg = 0; areg < AREG_N; areg++) begin
          last_kept[areg] = last_valid[areg] && !(commit_now[c] && last_slot[areg] == head);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || trap_now[c]) begin
          link_valid <= '{default: '{default: 1'b0}};
          last_valid <= '{default: 1'b0};
        end else begin
          link_valid <= link_kept;
          last_valid <= last_kept;
          if (iq_pop[c]) begin
            for (int half = 0; half < 2; half++) begin
              rename_name = half == 1 ? odd_name(iq_uop[UOP_W*c+`JV_UOP_VD_LSB+:AREG_W]) :
                  iq_uop[UOP_W*c+`JV_UOP_VD_LSB+:AREG_W];
              rename_writes = half == 1 ? op_need(iq_uop[UOP_W*c+:UOP_W]) == 2 :
                  op_need(iq_uop[UOP_W*c+:UOP_W]) != 0;
              link_valid[rob_tail[ROB_W*c+:ROB_W]][half] <= rename_writes && last_kept[rename_name];
              link_slot[rob_tail[ROB_W*c+:ROB_W]][half] <= last_slot[rename_name];
              link_half[rob_tail[ROB_W*c+:ROB_W]][half] <= last_half[rename_name];
              if (rename_writes) begin
                last_valid[rename_name] <= 1'b1;
                last_slot[rename_name]  <= rob_tail[ROB_W*c+:ROB_W];
                last_half[rename_name]  <= half[0];
              end
            end
          end
        end
      end

      // each written half replaces the register of the writer it follows, or the committed
      // mapping if it is the oldest writer, no writer of the name lies between the two, and
      // the speculative map holds the register of the youngest writer
      logic chain_ok;
      logic spec_ok;
      logic owed_ok;
      logic [PREG_N-1:0] owed;
      int need_sum;
      logic [ROB_W-1:0] from;
      logic from_half;

      always_comb begin
        chain_ok = 1'b1;
        for (int slot = 0; slot < ROB_N; slot++) begin
          for (int half = 0; half < 2; half++) begin
            if (writes[slot][half]) begin
              from = link_slot[slot][half];
              from_half = link_half[slot][half];
              if (link_valid[slot][half]) begin
                chain_ok &= writes[from][from_half] && name[from][from_half] == name[slot][half] &&
                    age[from] < age[slot] && replaced[slot][half] == fresh[from][from_half];
              end else begin
                chain_ok &= replaced[slot][half] == committed[PREG_W*name[slot][half]+:PREG_W];
              end
              for (int other = 0; other < ROB_N; other++) begin
                for (int other_half = 0; other_half < 2; other_half++) begin
                  if (writes[other][other_half] && name[other][other_half] == name[slot][half] &&
                      age[other] < age[slot] && (!link_valid[slot][half] || age[other] > age[from]))
                    chain_ok = 1'b0;
                end
              end
            end
          end
          if (writes[slot][1] && name[slot][0][0]) chain_ok = 1'b0;
        end

        spec_ok = 1'b1;
        for (int areg = 0; areg < AREG_N; areg++) begin
          from = last_slot[areg];
          from_half = last_half[areg];
          if (last_valid[areg]) begin
            spec_ok &= writes[from][from_half] && name[from][from_half] == AREG_W'(areg) &&
                spec[PREG_W*areg+:PREG_W] == fresh[from][from_half];
          end else begin
            spec_ok &= spec[PREG_W*areg+:PREG_W] == committed[PREG_W*areg+:PREG_W];
          end
          for (int slot = 0; slot < ROB_N; slot++) begin
            for (int half = 0; half < 2; half++) begin
              if (writes[slot][half] && name[slot][half] == AREG_W'(areg) &&
                  (!last_valid[areg] || age[slot] > age[from]))
                spec_ok = 1'b0;
            end
          end
        end

        owed_ok = 1'b1;
        owed = '0;
        need_sum = 0;
        for (int slot = 0; slot < ROB_N; slot++) begin
          if (live[slot]) need_sum += entry_need[slot];
          for (int half = 0; half < 2; half++) begin
            if (writes[slot][half]) begin
              owed_ok &= fresh[slot][half] < PREG_N && !owed[fresh[slot][half]];
              owed[fresh[slot][half]] = 1'b1;
            end
          end
        end
      end

      a_chain :
      assert property (@(posedge clk) disable iff (!rst_n) chain_ok)
      else $error("rename ctx %0d: a writer does not replace the register it follows", c);

      a_spec_map :
      assert property (@(posedge clk) disable iff (!rst_n) spec_ok)
      else $error("rename ctx %0d: speculative map is not the youngest writer's register", c);

      a_alloc_mask :
      assert property (@(posedge clk) disable iff (!rst_n) mask == owed && int'(held) == need_sum)
      else $error("rename ctx %0d: allocation mask is not the registers its entries owe", c);

      a_owed_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) owed_ok)
      else $error("rename ctx %0d: two entries owe one register", c);

      // the reorder buffer hands commit the fields written at rename
      a_head_entry :
      assert property (@(posedge clk) disable iff (!rst_n) count != 0 && entry_need[head] != 0 |->
          int'(commit_need[2*c+:2]) == entry_need[head] &&
          commit_vd[AREG_W*c+:AREG_W] == entry_vd[head] &&
          commit_new0[PREG_W*c+:PREG_W] == entry_new0[head] &&
          commit_old0[PREG_W*c+:PREG_W] == entry_old0[head] && (entry_need[head] != 2 ||
          (commit_new1[PREG_W*c+:PREG_W] == entry_new1[head] &&
          commit_old1[PREG_W*c+:PREG_W] == entry_old1[head])))
      else $error("rename ctx %0d: head entry %0d differs from its rename", c, head);

      // registered allocation tests against the counts they were computed for
      logic [NEED_N-1:0] rule1_expected;
      logic [NEED_N-1:0] rule2_bound;

      always_comb begin
        for (int n = 0; n < NEED_N; n++) begin
          rule1_expected[n] = int'(held) + n <= RESERVE;
          rule2_bound[n] = int'(free_count) >= reserve_sum - reserve_left[c] + n;
        end
      end

      a_rule1 :
      assert property (@(posedge clk) disable iff (!rst_n) rule1 == rule1_expected)
      else $error("rename ctx %0d: reserve test %b for held %0d", c, rule1, held);

      a_rule2 :
      assert property (@(posedge clk) disable iff (!rst_n) (rule2 & ~rule2_bound) == '0)
      else $error("rename ctx %0d: share test %b passes with free count %0d", c, rule2, free_count);
    end
  endgenerate

endmodule

bind jv_rename jv_rename_chain_chk u_rename_chain_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .iq_uop           (iq_uop),
    .iq_pop           (iq_pop),
    .pd0              (pd0),
    .pd1              (pd1),
    .old0             (old0),
    .old1             (old1),
    .rob_head         (rob_head),
    .rob_tail         (rob_tail),
    .rob_count        (rob_count),
    .commit_now       (commit_now),
    .trap_now         (trap_now),
    .commit_vd        (commit_vd),
    .commit_need      (commit_need),
    .commit_new0      (commit_new0),
    .commit_new1      (commit_new1),
    .commit_old0      (commit_old0),
    .commit_old1      (commit_old1),
    .spec_map_reg     (spec_map_reg),
    .committed_map_reg(committed_map_reg),
    .alloc_mask_reg   (alloc_mask_reg),
    .held_reg         (held_reg),
    .free_count       (free_count),
    .rule1_reg        (rule1_reg),
    .rule2_reg        (rule2_reg)
);
