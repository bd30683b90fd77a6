yosys -import

set top $::env(TOP)
set filelist $::env(FILELIST)
set platform $::env(FLOW_HOME)/platforms/asap7

# SHARE TYPES
# Bits of one share in each shared port type. A port of type T carries share i in bits
# [i * W, (i + 1) * W) of every group of three elements.
set share_width [dict create \
  bit_sh_t 1 coef_sh_t 12 lane_sh_t 14 word32_sh_t 32 word64_sh_t 64 key_sh_t 256]

# GADGETS
# Output port and share width of every gadget. A width of 0 means a third of the port.
set gadgets [dict create \
  dhk_hpc2_and {o_c 1} dhk_ref_arith {o_x 12} dhk_mul_arith {o_c 12} \
  dhk_keyslot_ref_bool {o_x 0}]
set gate dhk_share_gate
set random_ports {i_rand i_res}

proc fail {message} {
  log -stderr "NETLIST CHECK FAIL: $message"
  error $message
}

proc count {args} {
  regexp {(\d+) objects} [tee -q -s result.string select -count {*}$args] -> number
  return $number
}

# Names of the selected objects without the module prefix, or of modules with -list-mod.
proc names {args} {
  if {[lindex $args 0] ne "-list-mod"} {
    set args [linsert $args 0 -list]
  }
  set result {}
  foreach line [split [tee -q -s result.string select {*}$args] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match Warning:* $line]} {
      lappend result [lindex [split $line /] end]
    }
  }
  return $result
}

# Select expression for a list of plain wire names.
proc wires {list} {
  if {[llength $list] == 0} {
    return {w:* %n w:* %i}
  }
  return [lmap wire $list { string cat "w:" [pattern $wire] }]
}

# Bit wires of a top-level port after splitnets, for a direction of i or o, or of any wire
# of the top for a direction of w. A netlist from the layout flow declares internal nets
# bit by bit as name[bit], which splitnets leaves alone.
proc port_bits {port direction} {
  set bits {}
  foreach wire [names "${direction}:${port}_*" "${direction}:${port}?*?" %u] {
    if {[regexp "^${port}_(\\d+)\$" $wire -> bit] || [regexp "^${port}\\\[(\\d+)\\\]\$" $wire -> bit]} {
      dict set bits $bit $wire
    }
  }
  return [lmap bit [lsort -integer [dict keys $bits]] { dict get $bits $bit }]
}

# Module names carry brackets from generate blocks, which select reads as a pattern.
proc pattern {name} {
  return [string map {[ ? ] ?} $name]
}

# SOURCES
set sources {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne "" && ![string match rtl/macros/* $line]} {
    lappend sources $line
  }
}
close $handle

# UNMASK POINTS
# The elaborated RTL names the instances of the unmask modules. Their share gates are
# the only places where a cone may stop without being a gadget.
proc read_libraries {platform} {
  foreach lib [glob $platform/lib/NLDM/fake*.lib $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_*.lib*] {
    read_liberty -lib $lib
  }
}

read_libraries $platform
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top $top {*}$sources
set unmask_paths {}
foreach module [names -list-mod dhk_unmask_*] {
  lappend unmask_paths [lindex [split $module \$] end].
}
log "unmask points: $unmask_paths"

# GADGETS IN THE RTL
# Every instance keeps its own module after --keep-hierarchy, so instances are counted as
# cells of the gadget types anywhere in the hierarchy.
set counted_types [concat [dict keys $gadgets] $gate]
set rtl_gadgets [dict create]
foreach type $counted_types {
  dict set rtl_gadgets $type [count "t:${type}*"]
}

# NETLIST
# The netlist of the layout flow when there is one, else a Yosys synthesis without ABC in
# which the gadgets keep their hierarchy.
if {[info exists ::env(NETLIST)] && $::env(NETLIST) ne ""} {
  design -reset
  read_libraries $platform
  read_verilog $::env(NETLIST)
  hierarchy -check -top $top
  set origin $::env(NETLIST)
} else {
  synth -top $top -flatten -noabc
  set origin "Yosys synthesis without ABC"
}
log "netlist: $origin"

# Every port and net bit becomes its own wire, named with a _<bit> suffix.
splitnets -ports -format _

# GADGETS IN THE NETLIST
set netlist_gadgets [dict create]
foreach type $counted_types {
  dict set netlist_gadgets $type [count "t:${type}*"]
}

# KEPT MODULES
# Every module other than the top must be a gadget or a share gate known to the check.
set kept_types [concat [dict keys $gadgets] $gate]
set unmask_gates {}
foreach module [names -list-mod *] {
  set known [expr {$module eq $top}]
  foreach type $kept_types {
    if {$module eq $type || [string first "${type}\$" $module] == 0} {
      set known 1
    }
  }
  if {!$known} {
    fail "module $module is kept but is neither a gadget nor a share gate"
  }
  foreach path $unmask_paths {
    if {[string first "${gate}\$${path}" $module] == 0} {
      lappend unmask_gates $module
    }
  }
}

# Gadget output pins of each share, as pairs of a cell pattern and a pin list. Gadgets of
# one type share a pattern unless their share width depends on a parameter.
foreach share {0 1 2} {
  set gadget_pins($share) {}
}
foreach type [dict keys $gadgets] {
  lassign [dict get $gadgets $type] port element
  set groups {}
  foreach module [names "${type}*"] {
    set width [count "[pattern $module]/o:${port}_*"]
    if {$element == 0} {
      dict set groups "t:[pattern $module]" [list $width [expr {$width / 3}]]
    } elseif {![dict exists $groups "t:${type}*"] || [lindex [dict get $groups "t:${type}*"] 0] < $width} {
      dict set groups "t:${type}*" [list $width $element]
    }
  }
  dict for {cells shape} $groups {
    lassign $shape width size
    foreach share {0 1 2} {
      set pins {}
      for {set bit 0} {$bit < $width} {incr bit} {
        if {($bit % (3 * $size)) / $size == $share} {
          lappend pins ${port}_${bit}
        }
      }
      if {[llength $pins] > 0} {
        lappend gadget_pins($share) [list $cells [join $pins ,]]
      }
    }
  }
}

# SHARED PORTS
# Ports of a *_sh_t type, and ports named *_share<i>, in the declaration of the top.
set top_file ""
foreach source $sources {
  if {[file tail $source] eq "${top}.sv"} {
    set top_file $source
  }
}
if {$top_file eq ""} {
  fail "no source file ${top}.sv in $filelist"
}
set handle [open $top_file r]
set declarations [split [read $handle] "\n"]
close $handle

yosys cd $top

foreach share {0 1 2} {
  set in_share($share) {}
  set out_share($share) {}
}
set shared_ports 0
set declaration {^\s*(input|output)\s+(\w+)\s*(?:\[[^\]]*\]\s*)*(\w+)\s*[,)]?\s*(?://.*)?$}
foreach line $declarations {
  if {![regexp $declaration $line -> direction type port]} {
    continue
  }
  set list [expr {$direction eq "input" ? "in_share" : "out_share"}]
  set bits [port_bits $port [string index $direction 0]]
  set width [llength $bits]
  if {[dict exists $share_width $type]} {
    set element [dict get $share_width $type]
    for {set bit 0} {$bit < $width} {incr bit} {
      lappend ${list}([expr {($bit % (3 * $element)) / $element}]) ${port}_${bit}
    }
    incr shared_ports
  } elseif {[regexp {_share([0-2])$} $port -> share]} {
    for {set bit 0} {$bit < $width} {incr bit} {
      lappend ${list}($share) ${port}_${bit}
    }
    incr shared_ports
  } elseif {[string match *_sh_t $type]} {
    fail "port $port has the shared type $type of unknown share width"
  }
}
if {$shared_ports == 0} {
  fail "$top has no shared port, so there is nothing to check"
}

# NAMED SELECTIONS
select -set gadget_cells {*}[lmap type [dict keys $gadgets] { string cat "t:" $type "*" }] \
  {*}[lrepeat [expr {[dict size $gadgets] - 1}] %u]
select -set sequential {t:*DFF*} {t:*DHL*} {t:*DLL*} {t:ICG*} {t:fake*} {t:$*dff*} \
  {t:$_*DFF*} {t:$mem*} %u %u %u %u %u %u %u
foreach share {0 1 2} {
  set terms {}
  foreach group $gadget_pins($share) {
    lassign $group cells pins
    lappend terms $cells %co1:+\[$pins\] $cells %d
  }
  if {[llength $terms] == 0} {
    set terms [wires {}]
  }
  select -set gadget_share$share {*}$terms {*}[lrepeat [expr {max(0, [llength $terms] / 4 - 1)}] %u]
  select -set source$share {*}[wires $in_share($share)] \
    {*}[lrepeat [expr {max(0, [llength $in_share($share)] - 1)}] %u] @gadget_share$share %u
}
select -set stop_cells @gadget_cells {*}[lmap module $unmask_gates { string cat "t:" [pattern $module] }] \
  {*}[lrepeat [llength $unmask_gates] %u]
set stop ":[join [names @stop_cells] :]"
set gadget_count [count @gadget_cells]
set gate_count [llength $unmask_gates]
log "$shared_ports shared ports, $gadget_count gadgets, $gate_count share gates at unmask points"

# RANDOM SOURCES
# A unit takes fresh bits and residues at its ports. A block that contains dhk_rng takes them
# from its consumer registers, so the sources are the nets on the rand and residue outputs
# of that instance, and each of those bits must be driven by a register inside it.
set random_sources {}
foreach port $random_ports {
  lappend random_sources {*}[port_bits $port i]
}
set rng_nets {}
set text [join $declarations "\n"]
set start [string first "dhk_rng u_rng (" $text]
if {$start >= 0} {
  set body [string range $text $start [string first ");" $text $start]]
  foreach {match net} [regexp -all -inline {\.o_(?:rand_[a-z]+|res|res_cbd)\s*\(\s*(\w+)\s*\)} $body] {
    lappend rng_nets $net
  }
  if {[llength $rng_nets] == 0} {
    fail "no rand or residue output of u_rng found in $top_file"
  }
  set register_bits {}
  foreach net $rng_nets {
    set bits [port_bits $net w]
    if {[llength $bits] == 0} {
      fail "net $net of u_rng has no bits in the netlist"
    }
    log "random source $net: [llength $bits] bits"
    lappend register_bits {*}$bits
  }
  select -set rng_out {*}[wires $register_bits] {*}[lrepeat [expr {[llength $register_bits] - 1}] %u]
  set drivers [names @rng_out %ci1 @rng_out %d]
  set other [names @rng_out %ci1 @rng_out %d @sequential %d]
  set outside [lsearch -all -inline -not $drivers *u_rng.*]
  if {[llength $drivers] != [llength $register_bits] || [llength $other] > 0 ||
      [llength $outside] > 0} {
    fail "[llength $register_bits] random bits of u_rng have [llength $drivers] drivers,\
      [llength $other] of them not registers and [llength $outside] outside u_rng:\
      [lrange [concat $other $outside] 0 3]"
  }
  lappend random_sources {*}$register_bits
}
if {[llength $random_sources] == 0} {
  fail "$top has no random port and no u_rng consumer register"
}

# CHECK A: RANDOM BITS
# The forward cone of a random bit may pass only through combinational cells and must end
# on exactly one input pin of one gadget. A register, RAM, share gate or output port in the
# cone is an error.
set errors_a 0
set random_bits 0

# Every cone expansion walks the whole module, which takes hours at dhk_top with one cone a
# bit. The bits are therefore traced on a copy that keeps only their joint cone and the stop
# cells, and the full netlist is restored for checks B and C.
select -set random_all {*}[wires $random_sources] \
  {*}[lrepeat [expr {[llength $random_sources] - 1}] %u]
select -set random_cone @random_all %co*$stop
design -push-copy
yosys cd $top
delete @random_cone @stop_cells %u %n c:* %i
foreach bit $random_sources {
  incr random_bits
  select -set cone w:[pattern $bit] %co*$stop
  set sinks [names @cone @stop_cells %i]

  # A consumer register in dhk_rng holds its bit through its own enable mux, so the cone
  # returns to the register that drives the bit. Any other register in it is an error.
  set bad [names @cone @sequential %i w:[pattern $bit] %ci1 %d]
  if {[count @cone o:* %i] > 0} {
    lappend bad "an output port"
  }
  if {[llength $sinks] != 1 || [count @cone @gadget_cells %i] != 1} {
    log -stderr "random bit $bit reaches [llength $sinks] gadgets or unmask points: [lrange $sinks 0 3]"
    incr errors_a
    continue
  }
  if {[llength $bad] > 0} {
    log -stderr "random bit $bit also drives [lrange $bad 0 3]"
    incr errors_a
    continue
  }
  set cone_wires [names @cone w:* %i]
  set pins 0
  foreach line [split [tee -q -s result.string dump c:[pattern [lindex $sinks 0]]] "\n"] {
    if {[regexp {^\s*connect\s+\\?(\S+)\s+\\?(\S+)\s*$} $line -> pin net] && $net in $cone_wires} {
      incr pins
    }
  }
  if {$pins != 1} {
    log -stderr "random bit $bit drives $pins pins of [lindex $sinks 0]"
    incr errors_a
  }
}
design -pop
yosys cd $top
log "check a: $random_bits random bits, $errors_a errors"

# CHECK B: OUTPUT SHARE CONES
# The input cone of output share i, traced through registers and RAMs but not through a
# gadget or share gate, must hold no input bit and no gadget output of another share.
set errors_b 0
foreach share {0 1 2} {
  if {[llength $out_share($share)] == 0} {
    continue
  }
  select -set cone {*}[wires $out_share($share)] \
    {*}[lrepeat [expr {[llength $out_share($share)] - 1}] %u] %ci*$stop
  foreach other {0 1 2} {
    if {$other == $share} {
      continue
    }
    set hits [names @cone @source$other %i]
    if {[llength $hits] > 0} {
      log -stderr "output share $share depends on share $other at [lrange $hits 0 5]"
      incr errors_b
    }
  }
}
log "check b: [llength [concat $out_share(0) $out_share(1) $out_share(2)]] output share bits, $errors_b errors"

# CHECK C: NO CELL SEES TWO SHARES
# The forward cones of the share sources (input ports and gadget outputs), stopped at the
# inputs of gadgets and share gates, must be disjoint, so no ordinary cell or register
# combines two shares. Yosys expands a cone one level a pass over the whole module, which
# did not finish at dhk_top, so the cones are traced in one pass by netlist_cones.py on a
# JSON copy of the netlist.
set work [file join $::env(TMPDIR) "netlist_check_[pid]"]
file mkdir $work
proc write_list {path list} {
  set handle [open $path w]
  puts $handle [join $list "\n"]
  close $handle
}
write_list $work/stop.txt [names @stop_cells]
foreach share {0 1 2} {
  write_list $work/source$share.txt [names @source$share w:* %i]
}
write_json $work/netlist.json
if {[catch {exec python3 syn/netlist_cones.py \
      $work/netlist.json $top $work/stop.txt $work/source0.txt $work/source1.txt \
      $work/source2.txt} cones]} {
  fail "netlist_cones.py failed: [string range $cones 0 400]"
}
file delete -force $work
set errors_c -1
foreach line [split $cones "\n"] {
  if {[regexp {^errors (\d+)$} $line -> number]} {
    set errors_c $number
  } elseif {[string match "shares *" $line]} {
    log -stderr $line
  } else {
    log $line
  }
}
if {$errors_c < 0} {
  fail "netlist_cones.py gave no error count"
}
log "check c: $errors_c errors"

# CHECK D: GADGET COUNT
# The netlist must hold as many instances of each gadget and of the share gate as the RTL.
set errors_d 0
foreach type $counted_types {
  set in_rtl [dict get $rtl_gadgets $type]
  set in_netlist [dict get $netlist_gadgets $type]
  log "check d: $type, $in_rtl in the RTL, $in_netlist in the netlist"
  if {$in_rtl != $in_netlist} {
    log -stderr "$type: $in_rtl instances in the RTL but $in_netlist in the netlist"
    incr errors_d
  }
}
log "check d: $errors_d errors"

set errors [expr {$errors_a + $errors_b + $errors_c + $errors_d}]
if {$errors > 0} {
  fail "$top has $errors violations"
}
log "NETLIST CHECK PASS: $top ($origin), $random_bits random bits, $gadget_count gadgets"
