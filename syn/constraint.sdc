# CLOCK
set period 2500
create_clock -name clk -period $period [get_ports i_clk]

# PORTS
# Every port is timed against the clock of the neighbouring unit. The sender may use 40 %
# of the cycle before its port and the receiver 40 % after ours, which leaves 20 % for
# top-level wiring, so a port delay is 60 % of the cycle. The minimum delays meet at the
# boundary: a sender holds its output for 25 ps after the edge, which is just under the
# fastest clock-to-output of a flop (30 ps for DFFHQNx1 at the fast corner), and a
# receiver assumes exactly that.
# The neighbouring flops hang from the same balanced tree as ours, so every delay is taken
# from the clock pin of one of our registers, which follows the tree at every corner.
# Before CTS that pin sees the ideal edge. Timed from the ideal edge after CTS, every input
# that reaches a register needed the whole insertion delay in hold buffers.
set port_delay 1500
set hold_delay 25
set reference [lindex [all_registers -clock_pins] 0]
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set driven_inputs [delete_from_list $data_inputs [get_ports i_rst_n]]

set_input_delay -max $port_delay -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $hold_delay -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $port_delay -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min -$hold_delay -clock clk -reference_pin $reference [all_outputs]
set_load 2 [all_outputs]

# RESET
# i_rst_n comes from a reset synchronizer on i_clk and must reach the engine's port 300 ps
# after the edge. The top-level tree then takes it to every unit port, clock gate and port
# mask within another 300 ps, so a unit times it from 600 ps and dhk_top from its own port.
# It gets no driving cell because that tree is built by layout.
set reset_delay [expr {$::env(DESIGN_NAME) eq "dhk_top" ? 300 : 600}]
set_input_delay -max $reset_delay -clock clk -reference_pin $reference [get_ports i_rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs

# PORT BUDGETS
# A path that crosses a block from port to port, or that leaves its sender straight from a
# register, gets its own split of the cycle. Each entry sets the maximum delay of one port
# of one block, and the entries of both ends of a path are kept together so that the two
# ends and 500 ps of wiring add up to the cycle. The table is read line by line, so a line
# that starts with # is a comment.
set port_budgets {
  # dhk_mkeccak_share state controls
  # Each control reaches every bit of the 1,600-bit state, and its sender in dhk_mkeccak is
  # a register (abs_lane_r, abs_valid_r, insert_r, slot_r) or a decode of phase_r and step_r.
  # The sender keeps 400 or 500 ps, which make synth DESIGN=dhk_mkeccak checks with the
  # share flattened into the unit.
  dhk_mkeccak_share i_absorb_lane  900
  dhk_mkeccak_share i_absorb_valid 900
  dhk_mkeccak_share i_insert       900
  dhk_mkeccak_share i_lane_index   900
  dhk_mkeccak_share i_linear       1000
  dhk_mkeccak_share i_chi          1000

  # dhk_mkeccak commands into the clear of a share
  # The command leaves registers of dhk_seq and its decode in dhk_mkeccak drives the clear of
  # every share, which reaches the whole state.
  dhk_seq           o_mk_cmd_valid 2000
  dhk_seq           o_mk_cmd       2000
  dhk_mkeccak       i_cmd_valid    1000
  dhk_mkeccak       i_cmd          1000
  dhk_mkeccak_share i_clear        1300

  # c fields into the bound products of dhk_pams
  # The coefficient and its valid leave registers of dhk_dma, and the destination a register
  # of dhk_seq. The route and the mask in dhk_top take the place of wiring.
  dhk_dma           o_coef         2000
  dhk_dma           o_coef_valid   2000
  dhk_seq           o_dma_dest     2000
  dhk_pams          i_code         1000

  # Dry flag, from underflow_r of dhk_rng
  dhk_rng           o_rng_underflow 2140
  dhk_keyslot       i_res_dry       860
  dhk_cbd           i_res_underflow 860

  # Residue lanes, from res_r of the residue sampler
  dhk_rng           o_res          2060
  dhk_rng_residue   o_res          2060
  dhk_keyslot       i_res          940

  # CBD residues, from res_cbd_r of the CBD sampler
  dhk_rng           o_res_cbd      1950
  dhk_rng_cbd       o_res_cbd      1950
  dhk_cbd           i_res          1050

  # Polynomial commands, from issue_r and poly_cmd_r of dhk_seq
  dhk_seq           o_poly_cmd_valid 1950
  dhk_seq           o_poly_cmd     1950
  dhk_poly          i_cmd_valid    1050
  dhk_poly          i_cmd          1050

  # Engine control, from ctl_r of the controller in dhk_poly
  dhk_poly_engine   i_ctl          1050

  # Keyslot stop and busy
  # The stop leaves mode_r of dhk_seq through a decode, crosses dhk_keyslot into o_busy and
  # returns to dhk_seq, so the chain has two wiring legs and three ends to share.
  dhk_seq           o_ks_stop      2070
  dhk_keyslot       i_stop         930
  dhk_keyslot       o_busy         1240
  dhk_seq           i_ks_busy      1760
}
foreach line [split $port_budgets "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  if {[llength $line] != 3} {
    error "port budget needs a block, a port and a delay: $line"
  }
  lassign $line block port delay
  if {$block ne $::env(DESIGN_NAME)} {
    continue
  }
  set pins [get_ports $port]
  if {[llength $pins] == 0} {
    error "port budget for $block names no port $port"
  }
  if {[get_property [lindex $pins 0] direction] eq "input"} {
    set_input_delay -max $delay -clock clk -reference_pin $reference $pins
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $reference $pins
  }
}

# RESET BEFORE PLACEMENT
# Until placement the reset tree into the registers is only what ABC built against its own
# load model, and repair_design rebuilds it after global placement. The synthesis timing
# report therefore cuts i_rst_n into register and macro pins. It still times i_rst_n into
# the test enables of the clock gates and into the output ports that it masks, because in
# dhk_top those sit in glue that no layout covers. The layout flow never sets
# DHK_PRE_PLACE, so it times the reset like any other input.
if {[info exists ::env(DHK_PRE_PLACE)]} {
  set reset_ends [all_registers -data_pins]
  set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
  if {[llength $macros] > 0} {
    set reset_ends [concat $reset_ends [get_pins -of_objects $macros -filter "direction == input && is_clock == 0"]]
  }
  set_false_path -from [get_ports i_rst_n] -to $reset_ends
}
