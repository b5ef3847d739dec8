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

# Connections that leave the sender more than 500 ps (see pnr/README.rst).
# cs_evq picks its issue records in the cycle they leave it, from the arrival
# register or a queue head, and gates them with init_done and the quiesce
# request. The forwarding views of cs_rate and cs_pacer pass through the row
# merge of their stage, and cs_pacer merges the view into its write-back.
# Each entry gives the sender's output delay and the receiver's matching
# input delay, which add up to the period.
set sender_output_delays [dict create \
  cs_evq {
    {1400 {s_valid_o s_issue_o* r_valid_o r_issue_o* hold_s_o hold_r_o hold_e_o
           cmd_accept_o quiesce_ack_o err_valid_o* err_o*}}
    {1800 {e_valid_o e_obs_o*}}
  } \
  cs_rate {
    {1800 {rate_view_o*}}
  } \
  cs_pacer {
    {1800 {pacer_send_view_o*}}
    {1400 {wb_send_row_o*}}
  }]
set receiver_input_delays [dict create \
  cs_ctxmem {
    {1100 {s_valid_i s_issue_i* r_valid_i r_issue_i* s_wb_send_row_i*}}
  } \
  cs_egress {
    {700 {in_valid_i in_obs_i*}}
  } \
  cs_csr {
    {1100 {cmd_accept_i quiesce_ack_i evq_err_valid_i* evq_err_i* hold_s_i hold_r_i hold_e_i}}
  } \
  cs_rate {
    {700 {send_view_i*}}
  } \
  cs_pacer {
    {700 {send_view_i*}}
  }]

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

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Inputs, the reset included
set inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_driving_cell -lib_cell $port_driver -pin Y $inputs
if {[dict exists $receiver_input_delays $unit]} {
  foreach entry [dict get $receiver_input_delays $unit] {
    lassign $entry delay names
    foreach name $names {
      set_input_delay -max $delay -clock clk [get_ports $name]
    }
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
if {[dict exists $sender_output_delays $unit]} {
  foreach entry [dict get $sender_output_delays $unit] {
    lassign $entry delay names
    foreach name $names {
      set_output_delay -max $delay -clock clk [get_ports $name]
    }
  }
}
set_load $port_load [all_outputs]
