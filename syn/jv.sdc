# one 400 MHz clock; ASAP7 times are in picoseconds
proc jv_setting {name default} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

set clock_period [jv_setting CLOCK_PERIOD 2500]
create_clock -name clk -period $clock_period [get_ports clk]

# the logic around the block is clocked by the same tree, so port delays count
# from the clock at one of the block's own registers (or macros); with an ideal
# clock that is the clock edge itself
set reference {}
set register_clocks [all_registers -clock_pins -edge_triggered]
if {[llength $register_clocks] == 0} {
  set register_clocks [get_pins -quiet -hierarchical -filter "is_clock==1"]
}
if {[llength $register_clocks] > 0} {
  set reference [list -reference_pin [lindex $register_clocks 0]]
}

# block ports: the cores, the load-store unit and the apb bridge take about a
# third of the cycle
set block_input_max [jv_setting INPUT_DELAY_MAX 900]
set block_input_min [jv_setting INPUT_DELAY_MIN 50]
set block_output_max [jv_setting OUTPUT_DELAY_MAX 900]
set block_output_min [jv_setting OUTPUT_DELAY_MIN 0]

# nets between the units of jv_top, for the layout of one unit. each net gives
# its driver's port, the latest and the earliest arrival there in ps after the
# clock, and the ports that it reaches. the driver is held to both, and every
# receiver assumes both with the wire allowance added to the latest, so the
# budgets of driver, wire and receiver add up to the clock period. the earliest
# arrival is 25 ps unless given otherwise, below a register's clock-to-output
# at the fast corner (45 ps with its output buffer), so that neither end needs
# hold buffers
set wire_delay 100
set unit_nets {}
proc jv_net {driver latest earliest args} {
  lappend ::unit_nets [list $driver $latest $earliest $args]
}

# configuration and reorder state, straight from registers
jv_net jv_csr.csr_rm 200 25 jv_issue.csr_rm
jv_net jv_csr.csr_trap_en 200 25 jv_issue.csr_trap_en
jv_net jv_csr.csr_weight 200 25 jv_rename.csr_weight jv_sched.csr_weight
jv_net jv_csr.csr_turn_limit 200 25 jv_sched.csr_turn_limit
jv_net jv_rename.rob_head 200 25 jv_sched.rob_head jv_vmem.rob_head
jv_net jv_rename.rob_wait 200 25 jv_vmem.rob_wait
jv_net jv_rename.rob_wait_valid 200 25 jv_vmem.rob_wait_valid
jv_net jv_rename.rob_head_valid 400 25 jv_sched.rob_head_valid jv_vmem.rob_head_valid
jv_net jv_rename.rob_empty 400 25 -.ctx_idle

# registers returned to the free list, decoded from the committing entry's payload
# macro or taken from the trapping context's allocation mask; the scheduler only
# registers them, so the budget is generous to the driver
jv_net jv_rename.free_return 800 25 jv_sched.free_return

# flush is gated again in jv_vmem on its way into the scheduler's write-port
# arbitration, so it leaves its register with less than the usual 200 ps
jv_net jv_rename.flush 150 25 jv_issue.flush jv_sched.flush jv_fma.flush jv_cvt.flush \
  jv_vmem.flush jv_csr.flush

# trap and retire records, also block outputs
jv_net jv_rename.trap_valid 200 25 jv_issue.trap_valid jv_csr.trap_valid -.ctx_idle
jv_net jv_rename.trap_cause 200 25 jv_csr.trap_cause
jv_net jv_rename.trap_tag 200 25 jv_csr.trap_tag
jv_net jv_rename.trap_element 200 25 jv_csr.trap_element
jv_net jv_rename.trap_flags 200 25 jv_csr.trap_flags
jv_net jv_rename.retire_valid 200 25 jv_csr.retire_valid
jv_net jv_rename.retire_flags 200 25 jv_csr.retire_flags

# the and of rob_empty, iq_valid and trap_valid in jv_top itself, one gate
# behind the wire from the latest of the three
jv_net -.ctx_idle 600 25 jv_csr.ctx_idle

# issue queue heads; iq_uop and disp_bus reach the reorder-payload and
# convert-queue macros with no gate in between, and the macros hold for 50 ps
jv_net jv_issue.iq_valid 400 25 jv_rename.iq_valid -.ctx_idle
jv_net jv_issue.iq_uop 450 60 jv_rename.iq_uop

# the rename pick and dispatch follow the queue heads and the room bits
jv_net jv_rename.iq_pop 1500 25 jv_issue.iq_pop
jv_net jv_rename.disp_valid 1150 25 jv_sched.disp_valid jv_vmem.disp_valid
jv_net jv_rename.disp_bus 1150 60 jv_sched.disp_bus jv_vmem.disp_bus
jv_net jv_sched.fma_room 200 25 jv_rename.fma_room
jv_net jv_sched.cvt_room 200 25 jv_rename.cvt_room
jv_net jv_vmem.ld_room 400 25 jv_rename.ld_room
jv_net jv_vmem.st_room 450 25 jv_rename.st_room
jv_net jv_vmem.ix_room 400 25 jv_rename.ix_room

# the issue unit's notes and events follow issue_wr_en and issue_op, which are
# block inputs at 900 ps
jv_net jv_issue.ld_note_valid 1400 25 jv_vmem.ld_note_valid
jv_net jv_issue.ld_note_seq 200 25 jv_vmem.ld_note_seq
jv_net jv_issue.ld_note_live 1400 25 jv_vmem.ld_note_live
jv_net jv_issue.st_note_valid 1400 25 jv_vmem.st_note_valid
jv_net jv_issue.st_note_live 1400 25 jv_vmem.st_note_live
jv_net jv_issue.ix_note_valid 1400 25 jv_vmem.ix_note_valid
jv_net jv_issue.ix_note_live 1400 25 jv_vmem.ix_note_live
jv_net jv_issue.ev_accept 1400 25 jv_csr.ev_accept
jv_net jv_issue.ev_discard 1400 25 jv_csr.ev_discard
jv_net jv_issue.ev_afull 1400 25 jv_csr.ev_afull
jv_net jv_issue.err_overflow 1400 25 jv_csr.err_overflow

# register file; its macros hold their inputs for 50 ps, and their read data
# leaves 218 ps after the clock at both corners because the macro Liberty has
# one corner
jv_net jv_sched.vrf_wr_en 1500 50 jv_vrf.wr_en
jv_net jv_sched.vrf_wr_row 1500 50 jv_vrf.wr_row
jv_net jv_sched.vrf_wr_data 1500 50 jv_vrf.wr_data
jv_net jv_sched.vrf_rd_en 1500 50 jv_vrf.rd_en
jv_net jv_sched.vrf_rd_row 1500 50 jv_vrf.rd_row
jv_net jv_vrf.rd_data 400 150 jv_sched.vrf_rd_data

# operands, from the register-file read data through the operand select
jv_net jv_sched.fma_in_valid 1000 25 jv_fma.in_valid
jv_net jv_sched.fma_in_tag 200 25 jv_fma.in_tag
jv_net jv_sched.fma_in_rm 200 25 jv_fma.in_rm jv_fma_lane.in_rm
jv_net jv_sched.fma_in_a 1100 25 jv_fma.in_a jv_fma_lane.in_a
jv_net jv_sched.fma_in_b 1100 25 jv_fma.in_b jv_fma_lane.in_b
jv_net jv_sched.fma_in_c 1100 25 jv_fma.in_c jv_fma_lane.in_c
jv_net jv_sched.cvt_in_valid 1000 25 jv_cvt.in_valid
jv_net jv_sched.cvt_in_tag 200 25 jv_cvt.in_tag
jv_net jv_sched.cvt_in_kind 200 25 jv_cvt.in_kind
jv_net jv_sched.cvt_in_rm 200 25 jv_cvt.in_rm
jv_net jv_sched.cvt_in_data 1000 25 jv_cvt.in_data

# the lanes' results feed the output stage of jv_fma, and the early overflow
# mark follows the lane's operands through the exponent compare
jv_net jv_fma_lane.result 1600 25
jv_net jv_fma_lane.flags 1600 25
jv_net jv_fma_lane.mark 1900 25

# results, from the output registers; valid, flags and overflow pass the flush
# gate. results reach the register-file macros through one gate of the
# scheduler's write-port select (20 ps at the fast corner), so they are held
# 40 ps to clear the macros' 50 ps hold time
jv_net jv_fma.mark 200 25 jv_sched.fma_mark
jv_net jv_fma.out_valid 500 25 jv_sched.fma_out_valid
jv_net jv_fma.out_tag 200 25 jv_sched.fma_out_tag
jv_net jv_fma.out_result 200 40 jv_sched.fma_out_result
jv_net jv_fma.out_flags 500 25 jv_sched.fma_out_flags
jv_net jv_fma.out_ovf 500 25 jv_sched.fma_out_ovf
jv_net jv_fma.out_ovf_lane 500 25 jv_sched.fma_out_ovf_lane
jv_net jv_cvt.out_valid 500 25 jv_sched.cvt_out_valid
jv_net jv_cvt.out_tag 200 25 jv_sched.cvt_out_tag
jv_net jv_cvt.out_kind 200 25 jv_sched.cvt_out_kind
jv_net jv_cvt.out_result 200 40 jv_sched.cvt_out_result
jv_net jv_cvt.out_flags 200 25 jv_sched.cvt_out_flags
jv_net jv_cvt.out_ovf 200 25 jv_sched.cvt_out_ovf
jv_net jv_cvt.out_ovf_lane 200 25 jv_sched.cvt_out_ovf_lane

# completion, from the writeback claims and the flush
jv_net jv_sched.fma_done_valid 1000 25 jv_rename.fma_done_valid
jv_net jv_sched.fma_done 800 25 jv_rename.fma_done
jv_net jv_sched.cvt_done_valid 1000 25 jv_rename.cvt_done_valid
jv_net jv_sched.cvt_done 600 25 jv_rename.cvt_done
jv_net jv_vmem.ld_done_valid 1400 25 jv_rename.ld_done_valid
jv_net jv_vmem.ld_done 200 25 jv_rename.ld_done
jv_net jv_vmem.st_done_valid 650 25 jv_rename.st_done_valid
jv_net jv_vmem.st_done 400 25 jv_rename.st_done

# memory path access to the register file. each request passes the flush gate
# of its context in jv_vmem and then the scheduler's port arbitration, so its
# budget sits between the two, and the grants follow the writeback claims. load
# data pass the same write-port select as the results on their way to the
# register-file macros, so they are held 40 ps too
jv_net jv_vmem.ld_wr_req 550 25 jv_sched.ld_wr_req
jv_net jv_vmem.ld_wr_pd 200 25 jv_sched.ld_wr_pd
jv_net jv_vmem.ld_wr_half 200 25 jv_sched.ld_wr_half
jv_net jv_vmem.ld_wr_data 200 40 jv_sched.ld_wr_data
jv_net jv_vmem.ld_wr_aged 580 25 jv_sched.ld_wr_aged
jv_net jv_vmem.st_rd_req 600 25 jv_sched.st_rd_req
jv_net jv_vmem.st_rd_pd 200 25 jv_sched.st_rd_pd
jv_net jv_vmem.st_rd_half 200 25 jv_sched.st_rd_half
jv_net jv_vmem.st_rd_aged 650 25 jv_sched.st_rd_aged
jv_net jv_sched.ld_wr_gnt 1150 25 jv_vmem.ld_wr_gnt
jv_net jv_sched.st_rd_gnt 1200 25 jv_vmem.st_rd_gnt
jv_net jv_sched.st_rd_data 900 25 jv_vmem.st_rd_data

# counter events and error pulses
jv_net jv_sched.ev_fma_slot 200 25 jv_csr.ev_fma_slot
jv_net jv_sched.ev_cvt_group 400 25 jv_csr.ev_cvt_group
jv_net jv_sched.ev_fma_lost 200 25 jv_csr.ev_fma_lost
jv_net jv_vmem.err_ldproto 200 25 jv_csr.err_ldproto
jv_net jv_vmem.err_chkproto 200 25 jv_csr.err_chkproto

# budgets of this unit's ports by name
set unit [current_design]
array set input_budget {}
array set output_budget {}
foreach net $unit_nets {
  lassign $net driver latest earliest receivers
  lassign [split $driver .] driver_unit driver_port
  if {$driver_unit eq $unit} {
    set output_budget($driver_port) [list [expr {$clock_period - $latest}] [expr {-$earliest}]]
  }
  foreach receiver $receivers {
    lassign [split $receiver .] receiver_unit receiver_port
    if {$receiver_unit eq $unit} {
      set input_budget($receiver_port) [list [expr {$latest + $wire_delay}] $earliest]
    }
  }
}
foreach port [concat [array names input_budget] [array names output_budget]] {
  if {[llength [get_ports -quiet $port]] == 0} {
    error "$unit has no port $port"
  }
}

# the register-file ports of jv_vrf count from the clock pin of the macro that
# each one reaches or leaves, because the logic on the far side sits on the
# same clock tree as that macro. a reference elsewhere in the unit's own tree
# would show the skew between macros as a hold violation at every port
proc jv_port_reference {port} {
  global reference unit
  if {$unit ne "jv_vrf"} {
    return $reference
  }
  set name [get_name $port]
  set clock_pin [expr {[string match w* $name] ? "wclk" : "rclk"}]
  set direction [expr {[string match rd_data* $name] ? "output" : "input"}]
  set pins [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]] \
    -filter "direction==$direction"]
  set macro_clock {}
  if {[llength $pins] > 0} {
    set macro [get_cells -of_objects [lindex $pins 0]]
    set macro_clock [get_pins -quiet -of_objects $macro -filter "lib_pin_name==$clock_pin"]
  }
  if {[llength $macro_clock] != 1} {
    error "no macro clock pin found for port [get_full_name $port]"
  }
  return [list -reference_pin $macro_clock]
}

# every port outside the unit budgets is a block port, and ports of one budget
# and reference share one constraint
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
array set port_groups {}
foreach port $data_inputs {
  set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
  set budget [list $block_input_max $block_input_min]
  if {[info exists input_budget($name)]} {
    set budget $input_budget($name)
  }
  lappend port_groups([list input $budget [jv_port_reference $port]]) $port
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
  set budget [list $block_output_max $block_output_min]
  if {[info exists output_budget($name)]} {
    set budget $output_budget($name)
  }
  lappend port_groups([list output $budget [jv_port_reference $port]]) $port
}
foreach group [array names port_groups] {
  lassign $group direction budget port_reference
  lassign $budget delay_max delay_min
  set_${direction}_delay -clock clk -max $delay_max {*}$port_reference $port_groups($group)
  set_${direction}_delay -clock clk -min $delay_min {*}$port_reference $port_groups($group)
}

# these unit outputs are the and of rst_n with registers that reset to zero, so
# they do not change when reset ends, and when it starts every register that
# they reach is reset in the same cycle or holds nothing read after reset. the
# exception runs through the reset net, not from its port, so that the floorplan
# step's removal of its own reset exception leaves it in place
foreach output {jv_issue.iq_valid jv_fma.out_valid jv_fma.out_flags jv_fma.out_ovf
  jv_fma.out_ovf_lane jv_cvt.out_valid} {
  lassign [split $output .] output_unit output_port
  if {$output_unit eq $unit} {
    set_false_path -through [get_nets rst_n] -to [get_ports $output_port]
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
