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

# the cores, the load-store unit and the apb bridge take about a third of the cycle
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [jv_setting INPUT_DELAY_MAX 900] {*}$reference $data_inputs
set_input_delay -clock clk -min [jv_setting INPUT_DELAY_MIN 50] {*}$reference $data_inputs

# these leave a register of the driving unit through at most a few gates (the
# and of two FMA stage-1 registers for fma_mark, the valid and flush gate of the
# FMA and convert outputs, the flush gate and age compare of the memory
# requests), so only their wire and buffers across the block count
set registered_inputs [get_ports -quiet -filter "direction==input" \
  {flush fma_mark csr_weight rob_head rob_head_valid fma_out_* cvt_out_* ld_wr_* st_rd_*}]
if {[llength $registered_inputs] > 0} {
  set_input_delay -clock clk -max [jv_setting REGISTERED_INPUT_DELAY_MAX 400] {*}$reference $registered_inputs
}

# the register-file ports of jv_vrf leave registers of the scheduler, the
# convert buffers and the memory path, which sit on the same clock tree as the
# macro they reach, so each port counts from the clock pin of that macro and
# not from one register of the unit. a reference elsewhere in the unit's own
# tree would show the skew between macros as a hold violation at every port
set macro_ports [get_ports -quiet -filter "direction==input" {wr_data* wr_row* wr_en* rd_row* rd_en*}]
foreach port $macro_ports {
  set clock_pin [expr {[string match w* [get_name $port]] ? "wclk" : "rclk"}]
  set loads [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]] -filter "direction==input"]
  set macro_clock {}
  if {[llength $loads] > 0} {
    set macro [get_cells -of_objects [lindex $loads 0]]
    set macro_clock [get_pins -quiet -of_objects $macro -filter "lib_pin_name==$clock_pin"]
  }
  if {[llength $macro_clock] != 1} {
    error "no macro clock pin found for port [get_full_name $port]"
  }
  set_input_delay -clock clk -max [jv_setting INPUT_DELAY_MAX 900] -reference_pin $macro_clock $port
  set_input_delay -clock clk -min [jv_setting INPUT_DELAY_MIN 50] -reference_pin $macro_clock $port
}

set_output_delay -clock clk -max [jv_setting OUTPUT_DELAY_MAX 900] {*}$reference [all_outputs]
set_output_delay -clock clk -min [jv_setting OUTPUT_DELAY_MIN 0] {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
