Physical design
===============

Every block goes through the stock OpenROAD flow scripts on ASAP7 from one
configuration and one constraint file, selected by the make variable DESIGN. The flow
reads the block's own file list, so the RTL that is simulated is the RTL that is laid
out. Results are written under the build folder and never into the repository.

Flow setup
----------

=========================  ===============================================================
File                       Contents
=========================  ===============================================================
syn/config.mk              Flow configuration for any block
syn/constraint.sdc         Clock and port constraints for any block
syn/flow.mk                make synth, make pnr, make netlist-check, make gate-reset and
                           make gate-top
syn/timing.tcl             Timing summary and worst paths of the synthesized netlist
syn/synth_report.py        Figures of make synth and the check of gadget instances
syn/pnr_check.tcl          Routing, DRC and timing checks of the finished layout
syn/netlist_check.tcl      Structural query on randomness and share separation
syn/netlist_cones.py       Cone tracer of the netlist check, on a JSON copy of the netlist
syn/netlist_faults.py      Copies of a netlist with one fault each, for the netlist check
syn/gate_reset.py          Reset of the synthesized netlist from X in Icarus
syn/gate_reset_pairs.txt   Data outputs of each block and the valid that qualifies each
syn/gate_top.tcl           Flat netlist of dhk_top in generic gates, for make gate-top
=========================  ===============================================================

The sources are rtl/filelists/<DESIGN>.f without the files under rtl/macros. The macro
models are for simulation only, because the PDK supplies the fakeram and fakeregfile
macros. The macros that the file list names are added to ADDITIONAL_LEFS and
ADDITIONAL_LIBS, so each block reads only its own. When a block is one part of a
larger build, FILELIST names that build's list (for example DESIGN=dhk_poly_engine
FILELIST=dhk_poly).

Synthesis is set up so that it cannot merge the logic of two shares:

* The front end is slang (SYNTH_HDL_FRONTEND = slang).
* The generic ABC pass inside Yosys is off (SYNTH_ARGS = -noabc). The one remaining ABC
  run maps cells, and it works on one module at a time.
* Every gadget (dhk_hpc2_and, dhk_ref_arith, dhk_mul_arith, dhk_keyslot_ref_bool) and
  every dhk_share_gate carries keep_hierarchy in its RTL, so flattening stops at it. We
  use the attribute rather than SYNTH_KEEP_MODULES because slang gives every instance
  its own module name (dhk_share_gate$dhk_poly.u_unmask.g_gate[0].u_gate).
* ADDER_MAP_FILE is empty, so Yosys does not extract full adders. That pass regroups
  XOR and majority logic of unrelated signals and is not needed at 400 MHz.
* Nothing is retimed. SYNTH_RETIME_MODULES is left empty and no ABC run gets -dff.

Timing is analysed at two corners. WC is the slow corner (SS, 0.63 V, 100 C) and BC the
fast corner (FF, 0.77 V, 0 C). Each corner reads its own standard-cell libraries plus
the macro libraries, which exist at one corner only. Layout uses CORE_UTILIZATION = 40,
PLACE_DENSITY = 0.60 and MACRO_PLACE_HALO = 2 2. dhk_rng_cbd is placed at 25 % and 0.45,
because every entry of its buffer can be written from every ranked chunk and that
crossbar does not route at 40 %. GDS_ALLOW_EMPTY = fake.* because the macros have no
layout.

Constraints
-----------

One clock of 2,500 ps (400 MHz) is defined on i_clk. ASAP7 libraries are in
picoseconds. All other ports are timed against that clock. The flops of the
neighbouring units hang from the same balanced tree as the block's own, so every port
delay is taken from the clock pin of one register of the block (-reference_pin, the
first register that STA lists). Before CTS that pin sees the ideal edge, and after it
the pin follows the propagated tree at each corner. Timed from the ideal edge, every
input that reaches a register would need the whole insertion delay in hold buffers, and
a virtual clock with a fixed latency cannot follow the tree at both corners. The top
level must keep the skew between blocks within the hold margin that the blocks leave at
their ports.

==================  =========  ==================================================================
Constraint          Value      Reason
==================  =========  ==================================================================
Reference pin       CLK        Clock pin of one register of the block, see above.
Input delay, max    1,500 ps   The sender and the receiver of a path between two units get 40 %
                               of the cycle each (1,000 ps), and top-level wiring 20 % (500 ps).
Output delay, max   1,500 ps   The same split seen from the sending block.
Input delay, min    25 ps      Just under the fastest clock-to-output of a sending flop, 30 ps
                               for DFFHQNx1 at the fast corner.
Output delay, min   -25 ps     An output must hold for 25 ps after the edge, which is what
                               every receiving block assumes.
Reset, max          600 ps     A unit port, 300 ps at dhk_top's own port (see below).
Driving cell        BUFx2      On every data input except i_rst_n.
Output load         2 fF       A few gate inputs in the next unit.
==================  =========  ==================================================================

With these figures the two ends of every path between units and its wiring add up to one
cycle, and the minimum delays of both ends meet, so a block that meets its own
constraints also meets them when it is placed beside its neighbours. The hold margin at
the boundary is what the receiving flop needs beyond the 25 ps (8 ps for DFFHQNx1 at the
fast corner) less the clock skew between the two blocks, which the top level must keep
within it.

Some paths do not fit the even split. The port_budgets table of syn/constraint.sdc
gives them their own maximum delays, one port of one block a line, with the ends of
each path kept together under a label. Two kinds of path are listed:

* A feedthrough, which crosses a block from an input to an output without a register.
  Its sender, the feedthrough block and its receiver share the cycle with 250 ps of
  wiring on each of the two hops.
* A path whose sender leaves a register straight through its port, or through a short
  decode, into a receiver with deep logic behind the port. The sender's output delay is
  raised and the receiver's input delay lowered by the same amount.

For every connection the output delay of the sender and the input delay of the
receiver add up to at least the cycle plus the wiring (3,000 ps, or 2,750 ps for each
hop of a feedthrough). When a sender's output delay is raised, its other receivers keep
their default budget, which still adds up. A part of dhk_rng, dhk_mkeccak or dhk_poly
whose sender or receiver lies in the glue of its unit is checked on that side by make
synth of the whole unit, which flattens the part with the glue.

The reset has a budget of its own. i_rst_n comes from a reset synchronizer on i_clk and
reaches the port of the engine 300 ps after the edge. The top-level tree takes it to
every unit port, clock gate and port mask within another 300 ps, so every unit times
i_rst_n with a maximum input delay of 600 ps, and dhk_top from 300 ps at its own port,
where the tree that synthesis built stands for the top-level tree. Its minimum delay is the 25 ps of the
other inputs, and it gets no driving cell because layout builds the tree that feeds it.
The reset paths are timed in three places:

* Into the registers and macros of a unit, by the layout of that unit from its own
  i_rst_n port. Until placement the reset buffer tree is only what ABC built against its
  own load model, so the synthesis timing of make synth cuts these paths and no others.
  It sets DHK_PRE_PLACE, which the SDC tests. The layout flow never sets it, so
  repair_design rebuilds the tree after global placement and every later stage times
  the reset like any other input.
* Into the test enables (SE) of the ten clock gates of dhk_top, which are driven by
  !i_rst_n to hold every gate open during reset. When i_rst_n rises, SE must meet the
  setup and hold of the ICG cell against its CLK pin, or the first gated edge of a unit
  whose enable is low is cut short. The gates sit in the glue of dhk_top, which no layout
  covers, so these paths are timed at both corners by make synth DESIGN=dhk_top.
* Into the output ports that i_rst_n masks combinationally, which are the ready and
  valid outputs of both AXI ports, o_irq, o_es_ready, o_kb_valid and the key-bus shares
  and tag. make synth times them in every block. The layout of a unit times the masks
  of its own ports, and the masks of dhk_top are timed by make synth DESIGN=dhk_top.

syn/synth_report.py prints the worst reset setup slack at the slow corner, the worst
reset hold slack at the fast corner and the number of clock-gate test pins and output
ports that i_rst_n reaches. It fails the target on a negative reset slack at either
corner, on a missing figure, and when one of those endpoints has no timed path, which
would mean that the cut reaches too far.


Layout plan
-----------

A block past 40,000 cells is laid out as parts of its own RTL. Each part is synthesized
from the file list of the whole block (FILELIST) and timed against the same SDC, so every
port of a part gets the budgets of a unit port.

* dhk_poly is laid out by one of its three identical share engines with its eight bank
  RAMs (make pnr DESIGN=dhk_poly_engine FILELIST=dhk_poly).
* dhk_mkeccak is laid out by one of its three share domains (make pnr
  DESIGN=dhk_mkeccak_share FILELIST=dhk_mkeccak). The module holds the 1,600-bit state of
  one share with its linear layer, chi write-back and PRF lane register, behind 1,066 port
  bits. Every input feeds
  a register inside it and every output comes from one, so no path runs from port to
  port. The round constant is a port (i_iota), which shares 1 and 2 tie to zero, so one
  layout stands for all three. The module has no reset port, so STA warns that the reset
  lines of the SDC find no i_rst_n (STA-0366, and STA-0471 for the cut path before
  placement) without any effect on the constraints. The 200 gadgets, the sequencer, the
  saved seed and the rho unmask point of dhk_mkeccak are outside this layout.
* dhk_rng is laid out by the four parts below. Every part holds whole registers with the
  logic in front of them, and no register or cycle of the unit was moved to make them.

==================  ===========  ============================================
Part                Instances    Contents
==================  ===========  ============================================
dhk_trivium         u_trivium_a  State of one instance (288 flops), its six
                    u_trivium_b  unrolled blocks and the block-count select
dhk_rng_consumer    u_consumer   The five consumer registers (907 flops) and
                                 their steering from the keystream
dhk_rng_residue     u_residue    Residue sampler, its 82-entry buffer, the
                                 residue lanes and the dry test
dhk_rng_cbd         u_cbd        CBD chunk stage, ranking, 108-entry buffer,
                                 output block and the dry test
==================  ===========  ============================================

The two Trivium instances are the same module with the same ports, so one layout stands
for both. The layouts are run with these commands:

.. code-block:: sh

   make pnr DESIGN=dhk_trivium FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_consumer FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_residue FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_cbd FILELIST=dhk_rng

What is left in dhk_rng itself is glue of about 24,000 cells, taken as the cells of the
whole unit less those of the parts (dhk_trivium counted twice) in the synthesis table.
The parts were synthesized alone, so this figure is an estimate. The glue holds the
command state machine, the entropy port, the reseed register (288 flops), the three
shares of both seeds (1,536 flops), the allocation flags and their sums, the block-count
table and the two chunk buses (stream_chunks and stream_cbd_chunks). The chunk buses stay
in the glue because the top-level tests force them there. The largest logic of the glue
is the shifter of the CBD chunks, which selects 144 bits of the keystream at any offset.

The glue is not laid out on its own. Its paths, and every path from one part through the
glue into another, are timed by make synth DESIGN=dhk_rng, which has the parts flattened
with the real glue between them, and again in the synthesis of dhk_top. In the layout of
a part, each port stands for the glue on its side, and the port budget table gives the
ports whose glue is long its own delay:

* The keystream leaves dhk_trivium from its state through the unrolled rounds about
  990 ps after the edge before placement and about 1,170 ps after routing, so o_stream
  gets an output delay of 1,300 ps. The glue in front of the CBD chunks (the shifter) is
  the longest, so i_chunks of dhk_rng_cbd is timed from 2,050 ps and i_chunks of
  dhk_rng_residue from 1,450 ps, which leaves the residue buffer 1,050 ps and the glue in
  front of it 250 ps.
* The block counts (i_blocks) and load flags (i_load) of dhk_trivium come from i_alloc
  through the block-count table of the glue, so they are timed from 1,700 and 1,800 ps.
* dhk_rng_residue and dhk_rng_cbd each have one combinational path from port to port, the
  draw into the dry test (i_pop and i_draw to o_underflow). The glue registers the flag
  in underflow_r one gate later, so o_underflow gets 300 ps and the draw inputs 1,150 ps.
  dhk_trivium and dhk_rng_consumer have no path from port to port.

Synthesis report
----------------

make synth ends with two steps on the synthesized netlist. syn/timing.tcl loads it in
OpenROAD with the SDC, and syn/synth_report.py reads what the flow and the timing step
wrote. The report fails the target on a missing file or section and on any line of the
timing summary that it does not recognise.

The timing summary holds the worst and total negative setup slack and the worst hold
slack at both corners. Every endpoint at the slow corner is taken once at its worst path
and assigned to a unit, which is the first instance below the top (u_rng, u_poly and so
on). An endpoint in the top module itself counts for the design, and an output port
counts as "port". The full paths are written to dhk_synth_paths.rpt beside the summary.

=============================  ==============================================================
Printed                        Source
=============================  ==============================================================
Cells, area, macros            synth_stat.txt, with cells and macros counted again from the
                               netlist, which must agree
Setup WNS and TNS (WC)         worst_slack and total_negative_slack at the slow corner
Hold WNS (BC)                  worst_slack -min at the fast corner
Ten worst setup paths          slack, unit of the startpoint and of the endpoint
Setup by unit                  worst slack, endpoints and failing endpoints of each unit,
                               and the worst path of the ten worst units
Registers, clocked             all_registers against the registers that a clock reaches
Unconstrained endpoints        check_setup -unconstrained_endpoints
Gadget instances               the elaborated RTL against the netlist, per gadget type
=============================  ==============================================================

The target fails when setup slack at the slow corner is negative, when a register has no
clock, when the Yosys check of the netlist (synth_check.txt) reports a problem, or when a
gadget count differs. Hold slack before placement is printed but does not fail the target,
because the clocks are still ideal and no hold buffer has been inserted. make pnr judges
hold.

The gadget check compares two views of the same block. The RTL view is the elaboration
that the flow writes before synthesis (read_slang with --keep-hierarchy, every instance
kept). The netlist view is 1_2_yosys.v. In both, a module is counted once for every place
it is instantiated. For dhk_hpc2_and, dhk_ref_arith, dhk_mul_arith, dhk_keyslot_ref_bool
and dhk_share_gate, the counts must be equal, and every instance must carry keep_hierarchy
in the RTL. Every kept module must also appear in the netlist under its own name as often
as in the RTL. The unmask modules dhk_unmask_arith and dhk_unmask_bool are flattened on
purpose, so for them the check looks for each of their share gates in the netlist.

The report was shown to fail on copies of a synthesis result: a gadget instance renamed in
the netlist (39 gadgets in the RTL against 38, the missing module named), a stray line in
the timing summary, a missing corner, a negative setup figure, unclocked registers and a
problem count in synth_check.txt.

Layout checks
-------------

make pnr runs the stock flow to its final stage and then syn/pnr_check.tcl on the final
database with the parasitics extracted from it (6_final.spef). Clocks are propagated, so
the figures include the built clock tree. The check prints each figure below and writes
it with the worst paths to dhk_pnr_check.rpt. A missing database, parasitics file,
metrics file or DRC report fails the target.

==============================  ==============================================  ====================
Figure                          Source                                          Fails when
==============================  ==============================================  ====================
Unrouted nets                   signal nets with two or more pins and no wire   any
Router DRC violations           detailedroute__route__drc_errors in the route   not zero in both, or
                                metrics, and the entries of 5_route_drc.rpt     either missing
Setup WNS and TNS               worst_slack and total_negative_slack -max at    negative at either
                                WC and BC                                       corner
Hold WNS and TNS                the same with -min                              negative at either
                                                                                corner
Port delays                     a -min and a -max input or output delay for     any missing
                                every port bit except the clock, read from the
                                SDC that the flow wrote (6_final.sdc)
Unconstrained endpoints         check_setup for inputs without an input delay,  any
                                unclocked registers and endpoints without a
                                required time
==============================  ==============================================  ====================

The port delays are read from the SDC because STA does not list an output that has no
output delay.

The check was shown to fail on copies of a layout result: a DRC count of 3 in the metrics
with the DRC report deleted, a clock of 2,000 ps in the final SDC, a missing metrics file,
and a final SDC without the -min delay of one output and the -max delay of one input bit.

Gate-level reset
----------------

make gate-reset DESIGN=<block> simulates the synthesized netlist (1_2_yosys.v, from make
synth or make pnr) in Icarus Verilog with the functional models of the ASAP7 cells, read
from the platform folder of the flow. GATE_NETLIST can name another netlist of the same
block, such as the routed 6_final.v. syn/gate_reset.py reads the ports of the top module
from the netlist and writes a testbench for it, so the same script serves every block.

Every register starts at X. i_rst_n is held low for four clock edges and every other
input is held at zero throughout, so only the reset can make an output known. Every bit of
every output is sampled in the last reset cycle and in each of the eight cycles after
i_rst_n rises.

Control outputs, valids included, must be known in every sampled cycle. A data output may
be unknown only while the valid that qualifies it is known low. syn/gate_reset_pairs.txt
lists the data outputs of each block with their valids, taken from the port tables of the
unit notes and, for dhk_top, of the interface specification. A valid of V bits splits its
data into V equal lanes, lane i under bit i (the residue lanes of dhk_rng, the slots of
dhk_keyslot). Every output that the table does not name as data counts as control. A line
that names an output the block lacks fails the check. The script lists the unknown bits
of each output with the cycles in which they were seen, and reports the data bits held
unknown under a low valid on separate lines.

The RAM macros are simulated with our models from rtl/macros. They drive all ones on the
read port outside a read, so an unknown read port after reset is not modelled.

With i_rst_n held high from the start (GATE_RESET_CYCLES=0) the check fails dhk_seq on 29
of its 31 outputs, dhk_dma on 16 of its 36 and dhk_mkeccak on all ten. A netlist copy with a valid driven X fails
on that valid and on every bit of its data (o_word_valid and o_word of dhk_dma, o_job_valid
and the 121 bits of o_job of dhk_host).

Gate-level top test
-------------------

make gate-top runs the top-level test top_gate on the synthesized dhk_top (1_2_yosys.v,
brought up to date by the synthesis step of the flow first). GATE_TOP_NETLIST can name
another netlist of dhk_top, and then the flow is not run. The netlist goes through two
steps before it runs.

* syn/gate_top.tcl reads the platform's ASAP7 RVT Liberty files (the slow-corner set that
  synthesis maps to) with their cell functions. It then reads the netlist, drops
  keep_hierarchy and flattens dhk_top into generic gates and flops. Each flop cell becomes
  a positive-edge flop without reset. The clock gates (ICGx1) are described in Liberty by
  a state table that read_liberty cannot turn into logic, so they stay cells, and so do
  the macros. The script fails when any other cell is left.
* Verilator builds the flat netlist with the platform's Verilog model of the clock gate
  (verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v, a latch UDP and an AND, read in place
  from the flow) and our macro models in rtl/macros. The generated C++ is compiled one
  file at a time (--output-groups 0) and without optimization (OPT_FAST=-O0).

Every cell function therefore comes from a platform file. The specify blocks of the clock
gate model are ignored, so the netlist runs without delays. Every flop, latch and memory
bit starts at a random value (--x-initial unique with +verilator+rand+reset+2 and the seed
of top_gate in dv/tests/cases/seeds.txt), so only the reset brings the engine up.

The netlist is flattened because Verilator does not get through it in reasonable time as
instances of the platform's Verilog cell models. The C++ is compiled file by file because
Verilator otherwise groups the files into as many units as there are build jobs, of over
70 MB each, and at -O0 because -O1 takes about three times as long to compile for a run
that is shorter by about half a minute.

The harness is the one in dv/top. A netlist keeps the ports of dhk_top but not the names
of its internal signals, so the gate build links only dv/top/main.cpp and
dv/top/tests/top_gate.cpp. That test reaches the engine through the ports alone, using
top_bench.h, top_software.h and top_jobs.h, and the tests that read internal signals
through top_probe.h and top_internal.h are not linked. top_gate is also a test of the RTL
simulator, so make test keeps it in step with the harness. We chose Verilator because the
harness is C++.

top_gate powers up and configures the engine, imports an ML-KEM-512 dk made by the
reference model into slot 0 and runs one DECAPS of a ciphertext that the model
encapsulated to that key. Each job status written to memory must read OK, and the K
written to memory must equal the K of the model. A netlist copy in which the cell that
drives o_axi_wdata[5] is inverted fails 3 of the 694 checks (both statuses read back
unknown, and K differs from the model).

Netlist check
-------------

make netlist-check DESIGN=<block> runs syn/netlist_check.tcl in Yosys on the netlist of
make synth, or on the netlist that CHECK_NETLIST names. If there is none, it synthesizes
the block with Yosys alone (no ABC, gadgets kept) and checks that. Yosys splits all ports
and nets to single bits, finds the shares, random bits, gadgets and unmask points, and
writes them as name lists beside a JSON copy of the netlist. syn/netlist_cones.py then
traces checks A, B and C on that copy. Each cone is one breadth-first pass over the cells,
and it stops at every gadget instance and at the share gates of the unmask points. The
tracing runs outside Yosys because a select expression (%co* or %ci*) walks the whole
module once a level, which is far too slow for check C on dhk_top.

Shares are defined from the ports of the top module. A port of type bit_sh_t,
coef_sh_t, lane_sh_t, word32_sh_t, word64_sh_t or key_sh_t carries share i in slice i of
each element, and a port named <name>_share<i> carries share i. A gadget output carries
share i in slice i. The unmask points are the dhk_share_gate instances inside
dhk_unmask_arith and dhk_unmask_bool, found from the elaborated RTL. Random inputs are
the ports i_rand and i_res. In a block that contains dhk_rng (dhk_top) they are the
outputs of its consumer registers instead, that is the nets on o_rand_*, o_res and
o_res_cbd of u_rng, read from the instance in the top source. Each of those bits must be
driven by a register inside u_rng, or the check fails.

* Check A. The forward cone of every random input bit passes only through combinational
  cells and ends on exactly one input pin of one gadget. A register, RAM, share gate or
  output port in the cone fails the check, and so does a second pin of the same gadget.
* Check B. The input cone of each output share, traced through registers and RAMs,
  holds no input bit and no gadget output of another share.
* Check C. The forward cones of the three shares (input ports and gadget outputs) are
  disjoint outside the gadgets and unmask points, so no ordinary cell, register or RAM
  has two shares in its fan-in, even where the result reaches no shared output.
* Check D. The netlist holds as many instances of each gadget type and of
  dhk_share_gate as the elaborated RTL.

A consumer register of dhk_rng holds its value through its own enable mux, so the cone of
its bit returns to that register. Check A allows this one register and no other, and it
does not trace through a register.

A check that has nothing to check fails rather than pass on an empty set:

* check A when the block has no random bit,
* check B when it has no output share, or no source of another share for an output share,
* check C when fewer than two shares have a source,
* check D when the RTL holds no gadget and no share gate.

The check also fails when a kept module is neither a known gadget nor a share gate, when a
shared type has no known width, and when the tracer stops, cannot find a listed wire or
cell in the JSON copy, or gives no error count for a check. The log ends with the verdict
of each check (NETLIST CHECK RESULT) before the overall result.

What the check proves is structural. No path of any length, through any number of
registers and RAMs, joins two shares outside a gadget or an unmask point, and every
random bit feeds exactly one gadget pin. A RAM or multi-bit cell counts as a whole, so
the check errs on the side of reporting a path. It does not prove the following:

* that a gadget is secure or correct inside, which rests on the HPC2 composition
  argument and the unit tests,
* anything about glitches or transitions within one share (the transition rule of the
  masking scheme is a matter of schedule, not structure),
* that an unmask point is enabled only in the operation that owns it,
* that two gadgets never receive the same random bit in different cycles through
  dhk_rng, since the check sees one unit at a time,
* that public outputs such as o_busy carry no secret, beyond the fact that no such
  output combines two shares,
* anything about shares that a unit builds from public data outside a gadget, because
  only ports and gadget outputs are share sources.

Each check fails on a netlist copy with a fault aimed at it. In copies of dhk_keyslot, a
random bit wired to two pins of the z refresh gadget fails check A, an output share 0 bit
driven from share 1 of the secret refresh fails check B, and a gate that takes both shares
fails checks B and C. In dhk_poly, a share-1 register wired into a share-0 bank RAM fails
checks B and C through the RAM. The copies of dhk_top are given with the results.

Results
-------

Synthesis results
~~~~~~~~~~~~~~~~~

make synth DESIGN=<block>, on the sources of the sign-off commit for each block. Setup
slack is at the slow corner (WC) and hold slack at the fast corner (BC), both before
placement, with ideal clocks and no wire load. The parts of dhk_poly, dhk_mkeccak and dhk_rng ran with the
FILELIST of their unit.

==================  =======  ==========  ===========  ==========  ================================
Block               Cells    Area (um2)  Setup WNS    Hold WNS    Worst setup path
                                         (ps)         BC (ps)
==================  =======  ==========  ===========  ==========  ================================
dhk_top             394,933  69,629      55.0         1.5         i_axi_bvalid into the write
                                                                  burst address of dhk_dma
dhk_poly            53,470   12,078      526.5        4.2         i_cmd into the tag register of
                                                                  u_ctrl
dhk_poly_engine     17,250   3,943       392.5        -17.8       i_ctl into butterfly pre stage
dhk_mkeccak         86,765   12,231      16.9         20.2        request register to o_rand_req
dhk_mkeccak_share   20,515   2,646       757.5        20.6        i_absorb_word into the state
                                                                  register
dhk_keyslot         32,937   14,175      247.2        -0.6        i_stop to o_busy (feedthrough)
dhk_dma             18,933   3,740       198.2        1.5         i_axi_bvalid into the write
                                                                  burst address
dhk_rng             94,908   11,262      128.1        20.2        i_alloc into the residue
                                                                  buffer
dhk_trivium         10,103   1,328       209.3        32.1        state into o_stream (port)
dhk_rng_consumer    5,415    747         686.2        20.5        i_load into the keyslot register
dhk_rng_residue     14,037   1,643       186.3        20.2        i_chunks into the residue buffer
dhk_rng_cbd         29,918   3,589       378.8        20.5        i_draw into the CBD buffer
dhk_host            8,731    1,195       218.8        17.3        i_desc_req_ready into the fetch
                                                                  count
dhk_seq             4,739    594         44.3         14.2        i_mk_rand_req to o_rand_alloc
                                                                  (feedthrough)
dhk_xof             26,226   4,141       441.0        1.8         limit register to o_limit
dhk_cbd             21,880   2,984       387.3        20.2        i_lane into the lane buffer
dhk_pams            18,375   2,997       575.9        20.2        i_code into the interval bound
                                                                  products of the lane
dhk_decode          11,535   2,047       556.4        20.2        valid pipeline of the lane to
                                                                  o_busy (port)
==================  =======  ==========  ===========  ==========  ================================

Every row passes the synthesis report. The worst path of dhk_rng runs from the allocation
bits that leave registers of dhk_seq through the chunk steering into the residue buffer,
in the 1,600 ps that the budget gives it. Bit 7 of the allocation is the request of
dhk_mkeccak passed through dhk_seq, which arrives at 700 ps and leaves 1,800 ps. o_es_ready
takes the abort from a register of dhk_rng, so the abort request of dhk_host ends at
registers of dhk_rng and never reaches the entropy port in its own cycle.

The thinnest figures are those of dhk_mkeccak (16.9 ps, its request register into the
port, which the budget gives 120 ps) and dhk_seq (44.3 ps, the feedthrough of that request
into bit 7 of the allocation in 80 ps). Each is a budget split of a chain whose logic fits
the cycle with margin, not a deep path.

The whole engine holds 49,149 registers, every one reached by the clock, and 46 macros
(26 fakeregfile_64x64, 18 fakeram7_256x32, one fakeram7_2048x39 and one
fakeram_256x128). Its setup TNS is zero, its hold WNS at the slow corner is 24.6 ps, and
its setup WNS at the fast corner is 510.5 ps. The gadget check passed with 281
dhk_hpc2_and, one dhk_ref_arith, six dhk_mul_arith, one dhk_keyslot_ref_bool and 12
dhk_share_gate instances in both views, and all nine share gates of the three unmask
points in the netlist. make synth DESIGN=dhk_top took 21 minutes with ORFS_CORES=2 and a
peak of 2.4 GB.

The ports of dhk_top get the same budgets as those of a unit, so the worst paths of the
whole engine start at its own inputs. The thinnest is i_axi_bvalid into the address
register of the write burst (+55.0 ps), which the AXI fabric drives with 1,000 ps of its
own logic in front of the port.

Worst setup slack of each unit inside dhk_top at the slow corner:

===============  ===========  =========  ==========================================================
Unit             Slack (ps)   Endpoints  Worst path
===============  ===========  =========  ==========================================================
u_dma            55.0         2,149      i_axi_bvalid into the write burst address
u_host           205.0        1,368      AXI-Lite write address into the owed abort flag
port             302.3        1,040      write order of dhk_dma to o_axi_wdata
u_rng            503.0        6,040      i_es_error into the second seed register
u_keyslot        631.4        6,509      i_kb_ready into the key register
u_poly           802.6        6,072      unmask enable into the unmasked coefficient
u_cbd            841.2        2,738      B2A output into the high sum register
u_pams           1,004.8      3,689      interval bound into the scaled product
u_decode         1,051.5      3,197      delayed lane input into the high product
===============  ===========  =========  ==========================================================

u_xof (1,242.4 ps over 3,332 endpoints), u_seq (1,265.7 ps over 504) and u_mkeccak
(1,471.7 ps over 12,277) follow. Every other endpoint (the clock-gate enables and the glue
modules of dhk_top) has more than 1,200 ps of slack. The least is the enable of the
dhk_dma clock gate with 1,294.7 ps.

No endpoint of dhk_top is unconstrained. i_rst_n is timed into the test enables of the
ten clock gates and into the 797 output bits that it masks. Its worst setup slack at the
slow corner is 304.7 ps, into the key-bus shares (o_kb_share2 and the others), where the
buffer tree that synthesis built takes 342 ps through seven BUFx2 levels before the mask
gate. Its worst hold slack at the fast corner is 12.2 ps, into o_axi_bready. Both
figures cover the test enables, which are not the worst endpoint at either corner.

The worst hold slack at the fast corner of dhk_top is on the address pins of the
fakeregfile macros in the XOF output buffer, which need 50 ps of hold. The negative hold
slack of dhk_poly_engine is on the read address of its bank RAMs, which comes straight
from an input port in that build. In dhk_poly the address comes from a register of the
controller. The -0.6 ps of dhk_keyslot is on the write-data pins of its public RAM macro
(fakeram7_2048x39), which need 50 ps of hold. Hold is repaired in layout.

Notes on the unit rows:

* dhk_keyslot has its worst path in the feedthrough from i_stop to o_busy, which the stop
  chain of dhk_seq shares with it. The dry flag i_res_dry, timed from 860 ps, keeps
  +253.9 ps. The gadget check found one dhk_ref_arith, one dhk_keyslot_ref_bool and six
  dhk_share_gate in both views.
* dhk_seq holds 503 registers. Its worst path is the feedthrough from i_mk_rand_req to
  bit 7 of o_rand_alloc, which the chain from dhk_mkeccak into the residue buffer of
  dhk_rng gives 80 ps.
* dhk_mkeccak holds 12,285 registers, every one reached by the clock. Its gadget check
  found 200 dhk_hpc2_and and three dhk_share_gate in both views, and the three share gates
  of the rho unmask point in the netlist.
* Every unit synthesis ran on one core, with a peak of at most 0.8 GB.

Netlist check results
~~~~~~~~~~~~~~~~~~~~~

make netlist-check DESIGN=<block>.

================  ================  ============  =======  ============  ==========================
Block             Netlist           Random bits   Gadgets  Unmask gates  Result
================  ================  ============  =======  ============  ==========================
dhk_poly          make synth        0             0        3             fail, A has nothing to check
dhk_keyslot       make synth        100           2        3             pass
dhk_cbd           make synth        228           10       0             pass
dhk_mkeccak       make synth        600           200      3             pass
dhk_decode        make synth        114           38       0             pass
dhk_pams          make synth        117           39       0             pass
dhk_top           make synth        1,159         289      9             pass
dhk_rng           make synth        0             0        0             fail, nothing to check
dhk_xof           make synth        0             0        0             fail, nothing to check
dhk_seq           make synth        0             0        0             fail, nothing to check
dhk_host          make synth        0             0        0             fail, nothing to check
dhk_dma           make synth        0             0        0             fail, nothing to check
================  ================  ============  =======  ============  ==========================

Every row ran on a netlist synthesized from the sign-off RTL, with the cell count of the
block's row in the synthesis table.

On dhk_top all four checks pass. Its 1,159 random bits are the consumer registers of
u_rng, and each is driven by one register inside u_rng and reaches one pin of one gadget.
Checks B and C traced 768 output share bits and the outputs of the 289 gadgets, with
125,818 to 126,574 cells in the input cone of each output share and 59,541 to 59,750
cells in the forward cone of each share. Share 2 has 361 source bits against 397 for
shares 0 and 1, because the first multiply of each of the three B2A converters in dhk_cbd
has a two-share output. The elaborated RTL and the netlist both hold 281 dhk_hpc2_and, one
dhk_ref_arith, six dhk_mul_arith, one dhk_keyslot_ref_bool and 12 dhk_share_gate
instances. The check took 74 s with a peak of 3.6 GB, and on the units between 3 s
(dhk_decode) and 18 s (dhk_mkeccak) with a peak of at most 0.9 GB.

In the units, dhk_pams passed with 117 random bits on i_rand, 768 output share bits on
o_key and 563 source bits in each share (i_coef, i_key_prime, i_key_bar and the 39 gadget
outputs). dhk_keyslot passed with 100 random bits, 900 output share bits and 344 source bits in
each share. dhk_mkeccak passed with 1,728 output share bits and 456 source bits in
each share, dhk_decode with 771 output share bits and 50 source bits in each share, and
dhk_cbd with 36 output share bits and 141, 141 and 105 source bits in its three shares
(the first multiply of each B2A converter has a two-share output). dhk_poly
has no random input, so check A has nothing to check and fails. Checks B, C and D pass on
it, with 36 output share bits and 24 source bits in each share.

dhk_rng, dhk_xof, dhk_seq, dhk_host and dhk_dma fail, as they should, because none has a
shared input port, a random input or a gadget, so checks A to D all have an empty set.
dhk_rng makes the random bits rather than consuming them, and its consumer registers are
checked as random sources in dhk_top instead. Its seed outputs carry three shares each
(1,536 output share bits), all taken from i_es_data one group after another, so their
separation is a matter of schedule, which a structural check cannot show.

Each check fails on a copy of a dhk_top netlist with one fault, written by
syn/netlist_faults.py and checked with make netlist-check CHECK_NETLIST=<copy>:

=====  =================================================  ==============================================
Check  Fault in the copy                                  Result
=====  =================================================  ==============================================
A      share-0 a operand of u_cbd.u_and_high wired to     A fails: rand_cbd[9] drives two pins of
       the net on its first random pin                    u_cbd.u_and_high (i_a[0] and i_rand[0]),
                                                          B, C and D pass
B      o_kb_share0[0] driven by o_kb_share1[0], its own   B fails: output share 0 depends on 271 share-1
       driver left open                                   source bits (u_keyslot.u_z.gadget_out[32] and
                                                          others), A, C and D pass
C      new XOR cell of the share-0 and share-1 outputs    C fails: shares 0 and 1 meet at the new cell
       of u_cbd.u_and_high                                and its output net, A, B and D pass
D      u_cbd.u_and_high removed                           D fails: 281 dhk_hpc2_and in the RTL against
                                                          280, A fails on the three random bits of the
                                                          removed gadget, B and C pass
=====  =================================================  ==============================================

Layout results
~~~~~~~~~~~~~~

make pnr DESIGN=<block>. The figures come from syn/pnr_check.tcl on the final database
with extracted parasitics, timed under the constraints of the sign-off commit. Every row
also has a minimum and a maximum delay on every port bit, no unconstrained endpoint and
zero setup and hold TNS at both corners. dhk_mkeccak_share ran with FILELIST=dhk_mkeccak,
dhk_poly_engine with FILELIST=dhk_poly and dhk_rng_consumer with FILELIST=dhk_rng.
Run times are wall times, with the cores used.

.. list-table::
   :header-rows: 1
   :widths: 17 10 8 8 14 13 8 6 16

   * - block
     - instances
     - util.
     - die (um)
     - setup WNS WC, BC (ps)
     - hold WNS WC, BC (ps)
     - unrouted nets
     - DRC
     - run time, peak memory
   * - dhk_host
     - 9,364
     - 42.1 %
     - 56.6
     - 105.2, 329.9
     - 58.9, 34.0
     - 0
     - 0
     - 12 min on 4 cores, 4.1 GB
   * - dhk_mkeccak_share
     - 20,689
     - 40.5 %
     - 83.3
     - 474.8, 787.1
     - 86.7, 30.5
     - 0
     - 0
     - 55 min on 3 cores, 8.0 GB
   * - dhk_pams
     - 20,901
     - 43.3 %
     - 88.6
     - 386.2, 656.7
     - 36.3, 24.1
     - 0
     - 0
     - 26 min on 4 cores, 7.9 GB
   * - dhk_decode
     - 13,202
     - 43.3 %
     - 73.5
     - 399.8, 724.5
     - 37.4, 25.3
     - 0
     - 0
     - 24 min on 3 cores, 5.2 GB
   * - dhk_cbd
     - 22,273
     - 40.9 %
     - 88.4
     - 163.8, 559.7
     - 42.1, 27.9
     - 0
     - 0
     - 23 min on 4 cores, 7.7 GB
   * - dhk_xof
     - 26,333
     - 40.5 %
     - 103.9
     - 292.6, 480.9
     - 40.4, 6.8
     - 0
     - 0
     - 60 min on 3 cores, 9.4 GB
   * - dhk_dma
     - 20,154
     - 41.2 %
     - 99.1
     - 104.5, 296.0
     - 47.1, 30.4
     - 0
     - 0
     - 45 min on 4 cores, 7.6 GB
   * - dhk_poly_engine
     - 18,338
     - 40.7 %
     - 101.8
     - 150.3, 845.8
     - 44.7, 24.5
     - 0
     - 0
     - 44 min on 4 cores, 7.3 GB
   * - dhk_rng_consumer
     - 7,030
     - 47.0 %
     - 45.2
     - 280.2, 634.6
     - 80.4, 34.8
     - 0
     - 0
     - 10 min on 4 cores, 3.3 GB
   * - dhk_seq
     - 4,991
     - 41.3 %
     - 40.5
     - 15.1, 50.4
     - 43.1, 26.0
     - 0
     - 0
     - 16 min on 3 cores, 4.8 GB
   * - dhk_keyslot
     - 38,050
     - 41.3 %
     - 191.3
     - 63.1, 275.7
     - 53.0, 20.6
     - 0
     - 0
     - 71 min on 3 cores, 17.2 GB
   * - dhk_rng_cbd (fails setup at WC)
     - 30,340
     - 25.5 %
     - 121.8
     - -33.3, 398.1
     - 49.1, 35.3
     - 0
     - 0
     - 117 min on 3 cores, 13.4 GB
   * - dhk_trivium
     - 11,600
     - 43.0 %
     - 59.6
     - 23.2, 366.1
     - 50.0, 34.7
     - 0
     - 0
     - 23 min on 3 cores, 4.7 GB
   * - dhk_rng_residue
     - 13,709
     - 39.9 %
     - 66.1
     - 5.2, 373.1
     - 44.8, 34.3
     - 0
     - 0
     - 27 min on 3 cores, 5.0 GB

Instances are counted without fill cells, and every die is square. Every row ran on the
RTL of the sign-off commit for the modules inside its block. The parts of dhk_rng read
the file list of dhk_rng, and dhk_rng.sv, which changed after the layout of
dhk_rng_consumer, lies outside every part. Every routed block was timed with the sign-off constraints
read onto its final database (written back out in the form the flow writes, which the
port check reads). The table entries of three blocks changed after their layouts. dhk_xof
got an entry of 1,950 ps on o_limit, under which its setup WNS at BC is 480.9 ps instead
of 609.2 ps. Bits 0 to 6 of o_rand_alloc of dhk_seq went from 1,950 ps to 2,100 ps,
which leaves every figure of its row as it was. o_stream of dhk_trivium went from
1,350 ps to 1,300 ps, under which its setup WNS at WC is 23.2 ps instead of -26.8 ps. The rows give the figures under the
sign-off constraints.

The hold repair of the flow works to a margin of 20 ps (HOLD_SLACK_MARGIN in
syn/config.mk). dhk_xof keeps the least hold slack at the fast corner, +6.8 ps, on the path
from the write-address register wr_addr_r into waddr_in of a fakeregfile_64x64 macro,
which needs 50 ps of hold. The parasitics of the detailed route take part of the margin
that the repair after global routing left on that path.

The thinnest setup figures are on budget splits. dhk_rng_residue keeps +5.2 ps from
i_chunks into its buffer in the 1,050 ps that the keystream path leaves it, and dhk_seq
+15.1 ps on the feedthrough of the dhk_mkeccak request into bit 7 of o_rand_alloc, in
80 ps. dhk_keyslot needs 17.2 GB in detailed routing, so on a machine of 23 GB only a
small layout can run beside it.

dhk_trivium was laid out while the entry of o_stream was 1,350 ps, and its row gives the
routed database timed under the sign-off entry of 1,300 ps. A second layout under
1,300 ps misses setup at the slow corner by 30.4 ps (TNS -166.7 ps) on the keystream
outputs, where the first took 1,172 ps from the clock pin to the port and the second
about 1,230 ps. The block therefore closes on this budget only with a margin of a few
tens of picoseconds from one layout to the next.

dhk_rng_cbd misses setup at the slow corner by 33.3 ps (TNS -2,130.8 ps) on the path from
i_draw into the CBD buffer, which the budgets give 1,350 ps. At 40 % utilization its
detailed routing left 31,581 violations after the first pass and did not finish. At 25 %
and a placement density of 0.45 global routing still needed extra iterations to remove
overflow, detailed routing reached zero violations in its sixth pass, and the wires
spread over the larger die add the delay that the draw path misses by. Every entry of the
108-entry buffer can be written from every ranked chunk, and the wiring of that
crossbar, not the cell area, fills the routing layers.

Worst setup path at WC of each layout:

=================  ==========================================================================
Block              Worst setup path at WC
=================  ==========================================================================
dhk_host           i_axil_awaddr into the owed abort flag (abort_owed_r)
dhk_mkeccak_share  i_linear into the state register
dhk_pams           i_code into the interval bound products of the lane (u_lane.prod_hi_r)
dhk_decode         valid pipeline of the lane to o_busy
dhk_cbd            i_lane_valid into the lane buffer
dhk_xof            i_cmd into the ek block register
dhk_dma            i_axi_bvalid into the write burst address
dhk_poly_engine    i_ctl into the pre-stage register of a butterfly (u_bf1.pre_a_r)
dhk_rng_consumer   i_load into the dhk_mkeccak register
dhk_seq            i_mk_rand_req to bit 7 of o_rand_alloc (feedthrough)
dhk_keyslot        i_res_dry into the refresh gadget of the secret part (u_secret.u_refresh)
dhk_rng_residue    i_chunks into the residue buffer
dhk_rng_cbd        i_draw into the CBD buffer
dhk_trivium        state into o_stream through the unrolled rounds
=================  ==========================================================================

dhk_host (763 ports) and dhk_rng_consumer (1,682 port bits) are limited by their pins
rather than their cells.

Gate-level reset results
~~~~~~~~~~~~~~~~~~~~~~~~

make gate-reset DESIGN=<block>, on a netlist synthesized from the sign-off RTL, with the
cell count of the block's row in the synthesis table.
Known bits are known in all nine sampled cycles. Held bits are data bits that were unknown
while their valid was low.

================  ================================  ==========================
Block             Output bits known                 Result
================  ================================  ==========================
dhk_seq           207 of 207 (33 outputs)           pass
dhk_host          256 of 399 (23 outputs), 143      pass
                  held
dhk_dma           228 of 613 (37 outputs), 385      pass
                  held
dhk_rng           2,705 of 2,705 (17 outputs)       pass
dhk_xof           6 of 274 (8 outputs), 268 held    pass
dhk_mkeccak       263 of 1,991 (11 outputs), 1,728  pass
                  held
dhk_cbd           4 of 40 (5 outputs), 36 held      pass
dhk_poly          52 of 52 (6 outputs)              pass
dhk_decode        775 of 775 (6 outputs)            pass
dhk_pams          771 of 771 (4 outputs)            pass
dhk_keyslot       1,245 of 1,245 (25 outputs)       pass
dhk_top           961 of 1,090 (37 outputs), 129    pass
                  held
================  ================================  ==========================

make gate-reset with GATE_NETLIST naming the routed 6_final.v gives the same result on
dhk_dma (228 of 613 known, 385 held) and dhk_xof (6 of 274 known, 268 held). In every
block, every valid is known from the last reset cycle on, and so is every other output
outside the pair table. The unit runs took between 1 s (dhk_seq) and 13 s (dhk_rng)
with a peak of at most 1.0 GB, and the dhk_top run 49 s with a peak of 4.1 GB.

* The held bits of dhk_host are o_job (121 bits) and the tag, slot and opcode fields of
  o_comp_req_data (22 bits), which are read from the job queue entries (queue_job_r). The
  entries have no reset, but o_job_valid and o_comp_req_valid are low.
* The held bits of dhk_dma are o_desc (256 bits) under o_desc_valid, and o_axi_wdata and
  o_axi_wlast (129 bits) under o_axi_wvalid.
* The held bits of dhk_mkeccak are o_key_low and o_key_high (768 bits each), which are
  read straight from the Keccak state, and o_lane (192 bits). The state has no reset. Its
  consumers in dhk_top take both keys in the o_done cycle only (dhk_top_key_take and
  dhk_top_key_select), so the pair table names o_done as their valid, and o_done is known
  low from the last reset cycle on.
* The held bits of dhk_xof are o_coef (12 bits) under o_coef_valid and o_hash (256 bits)
  under o_hash_valid.
* The held bits of dhk_cbd are o_coef (36 bits) under o_coef_valid.
* The held bits of dhk_top are o_axi_wdata (128 bits) and o_axi_wlast, both unknown in all
  nine cycles while o_axi_wvalid was low.

Gate-level top test results
~~~~~~~~~~~~~~~~~~~~~~~~~~~

make gate-top on the netlist of the dhk_top row of the synthesis table:

=======================  ========================================================================
Figure                   Result
=======================  ========================================================================
Generic cells            947,405, flops included, besides the ten clock gates and the 46 macros
Flatten (Yosys)          94 s, 5.0 GB
Build (Verilator, C++)   315 s, 5.0 GB (41 s elaboration, 171 s conversion)
Run of top_gate          2.6 s, 27 MB
Checks                   694, all passed
K against the model      equal
Cycles                   13,786, of which 9,953 from the DECAPS doorbell to the interrupt
=======================  ========================================================================

Not run
-------

* A finished layout of dhk_rng_cbd.
* make gate-reset of the routed netlist of a block other than dhk_dma and dhk_xof.
* make gate-top on the routed netlist, and any top-level test other than top_gate on a
  netlist.
* top_gate built alone against the RTL model (main.cpp and top_gate.cpp linked without the
  other tests).
