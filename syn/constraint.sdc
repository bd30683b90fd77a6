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
# ends and 500 ps of wiring add up to the cycle, or 250 ps on each hop of a feedthrough.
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

  # unit_en[0] through dhk_host to the DMA clock gate
  dhk_seq      o_unit_en[0]        1500
  dhk_host     i_seq_dma_en        1250
  dhk_host     o_dma_clk_en         500

  # i_rst_n masks of the host ports
  dhk_host     o_axil_awready      1250
  dhk_host     o_axil_wready       1250
  dhk_host     o_axil_bvalid       1250
  dhk_host     o_axil_arready      1250
  dhk_host     o_axil_rvalid       1250
  dhk_host     o_irq               1250

  # descriptor request address
  dhk_host     o_desc_req_addr     1100
  dhk_dma      i_desc_req_addr     1900

  # completion request address
  dhk_host     o_comp_req_addr     1100
  dhk_dma      i_comp_req_addr     1900

  # descriptor request through dhk_dma
  dhk_host     o_desc_req_valid    1380
  dhk_dma      i_desc_req_valid    1370
  dhk_dma      o_desc_req_ready     730
  dhk_host     i_desc_req_ready    2020

  # completion request through dhk_dma
  dhk_host     o_comp_req_valid    1690
  dhk_dma      i_comp_req_valid    1060
  dhk_dma      o_comp_req_ready     850
  dhk_host     i_comp_req_ready    1900

  # ring hold through dhk_dma
  dhk_seq      o_ring_hold         1800
  dhk_dma      i_ring_hold          950

  # output stop through dhk_dma to AWVALID
  dhk_host     o_dma_stop          2050
  dhk_dma      i_stop               700
  dhk_dma      o_axi_awvalid       1250

  # held K through dhk_dma to WDATA
  dhk_dma      i_key                700
  dhk_dma      o_axi_wdata         1250

  # DMA command fields
  dhk_seq      o_dma_cmd           1900
  dhk_dma      i_cmd               1100

  # control request through dhk_seq
  dhk_host     o_ctrl_valid        1950
  dhk_seq      i_ctrl_valid         800
  dhk_seq      o_unit_en[8]         500
  dhk_seq      o_ks_abort          1250
  dhk_keyslot  i_abort             1500
  dhk_seq      o_rng_abort         1250
  dhk_rng      i_abort             1500
  dhk_seq      o_dma_cmd_valid     1250
  dhk_dma      i_cmd_valid         1500
  dhk_seq      o_job_ready         1250
  dhk_host     i_job_ready         1500

  # zeroize mask through dhk_seq
  dhk_host     o_ctrl_zeroize      2050
  dhk_seq      i_ctrl_zeroize       700
  dhk_seq      o_ks_abort_zeroize  1250
  dhk_keyslot  i_abort_zeroize     1500

  # job and control done into dhk_host
  dhk_seq      o_job_done           767
  dhk_host     i_job_done          1983
  dhk_seq      o_ctrl_done          700
  dhk_host     i_ctrl_done         2050

  # unit events through dhk_seq to the dones
  dhk_dma      o_status            1870
  dhk_seq      i_dma_status         880
  dhk_dma      o_done              1850
  dhk_seq      i_dma_done           900
  dhk_dma      o_busy              1750
  dhk_seq      i_dma_busy          1000
  dhk_rng      o_es_failure        1950
  dhk_seq      i_rng_es_failure     800
  dhk_seq      i_rng_underflow      860
  dhk_rng      o_done              1950
  dhk_seq      i_rng_done           800
  dhk_xof      o_limit             1950
  dhk_seq      i_xof_limit          800
  dhk_keyslot  o_kb_timeout        1950
  dhk_seq      i_ks_kb_timeout      800
  dhk_keyslot  o_key_done          1950
  dhk_seq      i_ks_key_done        800
  dhk_keyslot  o_load_done         1750
  dhk_seq      i_ks_load_done      1000
  dhk_seq      i_hash_valid         800
  dhk_seq      i_hash_equal         800

  # drain stop through the keyslot busy and dhk_seq
  dhk_seq      o_ks_stop           2035
  dhk_keyslot  i_stop               715
  dhk_keyslot  o_busy              1423
  dhk_seq      i_ks_busy           1327

  # randomness request through dhk_seq
  # The request of dhk_mkeccak leaves its register, crosses dhk_seq into bit 7 of the
  # allocation and reaches the residue buffer of dhk_rng: 120 ps in dhk_mkeccak, 250 ps of
  # wiring, 80 ps in dhk_seq, 250 ps of wiring and 1,800 ps in dhk_rng. Every other
  # allocation bit leaves a register of dhk_seq through the OR of its windows in 400 ps,
  # and the chunk steering of dhk_rng gets 1,600 ps. A bit entry follows the bus entry it
  # overrides.
  dhk_mkeccak       o_rand_req     2380
  dhk_seq           i_mk_rand_req  370
  dhk_seq           o_unit_en[6]   500
  dhk_seq           o_rand_alloc   2100
  dhk_seq           o_rand_alloc[7] 2050
  dhk_rng           i_alloc        900
  dhk_rng           i_alloc[7]     700

  # keystream and block counts between the parts of dhk_rng
  # The glue of dhk_rng takes the place of wiring, and make synth DESIGN=dhk_rng times it.
  dhk_trivium       o_stream       1300
  dhk_trivium       i_blocks       1700
  dhk_trivium       i_load         1800
  dhk_rng_residue   i_chunks       1450
  dhk_rng_cbd       i_chunks       2050

  # draws into the dry tests of the parts, registered in the glue as underflow_r
  dhk_rng_residue   i_pop          1150
  dhk_rng_residue   o_underflow    300
  dhk_rng_cbd       i_draw         1150
  dhk_rng_cbd       o_underflow    300
}

# The table is read line by line, because a label line inside the braces would otherwise be
# taken for list elements and shift every entry after it.
foreach line [split $port_budgets "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  if {[llength $line] != 3 || ![string is double -strict [lindex $line 2]]} {
    error "port budget line is not block, port and delay: $line"
  }
  lassign $line block port delay
  if {$block ne $::env(DESIGN_NAME)} {
    continue
  }
  set pins [get_ports -quiet $port]
  if {[llength $pins] == 0} {
    error "port budget for $block names no port $port"
  }
  set inputs {}
  set outputs {}
  foreach pin $pins {
    if {[get_property $pin direction] eq "input"} {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
  if {[llength $inputs]} {
    set_input_delay -max $delay -clock clk -reference_pin $reference $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max $delay -clock clk -reference_pin $reference $outputs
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
