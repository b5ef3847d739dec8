# Constraints of every unit laid out alone, in the ASAP7 kit's units (ps, fF)

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500

# Synthesis returns the design as an object here and the router as a name
set design [current_design]
if {[catch {get_name $design} unit]} {
  set unit $design
}

# Every input, whether it comes from the block's pins or from another unit
set input_delay_max 500
set input_delay_min 50

# Outputs to other units. The receiver keeps 2,000 ps of the period for
# itself, and the minimum matches the receiver's 50 ps input minimum.
set unit_output_delay_max 2000
set unit_output_delay_min -50

# Outputs that are the block's own pins, as in synthesis of cs_top
set block_output_delay_max 500
set block_output_delay_min 0

# A few unit outputs depend on inputs of the same unit in the same cycle
# (cs_evq gates its issue with init_done and the quiesce request, cs_pacer
# merges the forwarded sender row into its write-back). Such a connection
# spans three units' budgets: 500 ps in the unit that drives the input,
# 1,000 ps through the unit, and 1,000 ps in the receiver, whose matching
# inputs therefore arrive at 1,500 ps.
set through_output_delay_max 1000
set late_input_delay_max 1500

set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

# Block outputs of each unit. init_done_o of cs_ctxmem also feeds cs_evq and
# cs_csr, so it keeps the tighter budget of a unit output.
set block_output_names [dict create \
  cs_evq {send_credit_o fb_credit_o rx_credit_o egr_credit_o} \
  cs_ctxmem {} \
  cs_rate {} \
  cs_pacer {send_rsp_valid_o send_rsp_o*} \
  cs_rxest {fb_out_valid_o fb_out_o*} \
  cs_egress {rsp_valid_o rsp_o*} \
  cs_csr {s_axi_* irq_o}]
if {![dict exists $block_output_names $unit]} {
  error "cs_unit.sdc: no port budgets for $unit"
}

# Outputs with a path from an input of their unit, and the inputs they reach
set through_output_names [dict create \
  cs_evq {s_issue_o* r_issue_o*} \
  cs_pacer {wb_send_row_o*}]
set late_input_names [dict create \
  cs_ctxmem {s_issue_i* r_issue_i* s_wb_send_row_i*}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Inputs, the reset included
set inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_driving_cell -lib_cell $port_driver -pin Y $inputs
if {[dict exists $late_input_names $unit]} {
  foreach name [dict get $late_input_names $unit] {
    set_input_delay -max $late_input_delay_max -clock clk [get_ports $name]
  }
}

# Outputs
set block_outputs {}
foreach name [dict get $block_output_names $unit] {
  set block_outputs [concat $block_outputs [get_ports -quiet $name]]
}
set unit_outputs [delete_from_list [all_outputs] $block_outputs]
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_output_delay_max -clock clk $block_outputs
  set_output_delay -min $block_output_delay_min -clock clk $block_outputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $unit_output_delay_max -clock clk $unit_outputs
  set_output_delay -min $unit_output_delay_min -clock clk $unit_outputs
}
if {[dict exists $through_output_names $unit]} {
  foreach name [dict get $through_output_names $unit] {
    set_output_delay -max $through_output_delay_max -clock clk [get_ports $name]
  }
}
set_load $port_load [all_outputs]
