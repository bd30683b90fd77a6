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
fast corner (FF, 0.77 V, 25 C). Each corner reads its own standard-cell libraries plus
the macro libraries, which exist at one corner only. Layout uses CORE_UTILIZATION = 40,
PLACE_DENSITY = 0.60 and MACRO_PLACE_HALO = 2 2. GDS_ALLOW_EMPTY = fake.* because the
macros have no layout.

Constraints
-----------

One clock of 2,500 ps (400 MHz) is defined on i_clk. ASAP7 libraries are in
picoseconds. All other ports are timed against that clock as follows. The flops of the
neighbouring units hang from the same balanced tree as the block's own, so every port
delay is taken from the clock pin of one register of the block (-reference_pin, the
first register that STA lists). Before CTS that pin sees the ideal edge, and after it
the pin follows the propagated tree at each corner. Timed from the ideal edge after
CTS, every input that reaches a register needed the whole insertion delay in hold
buffers (the dhk_pams layouts below). The top level must keep the skew between blocks
within the hold margin that the blocks leave at their ports.

==================  =========  ==================================================================
Constraint          Value      Reason
==================  =========  ==================================================================
Reference pin       CLK        Clock pin of one register of the block, see above.
Input delay, max    1,000 ps   The sending unit may use 40 % of the cycle, the receiver 40 %,
                               and top-level wiring the rest.
Input delay, min    25 ps      Just under the fastest clock-to-output of a sending flop, 30 ps
                               for DFFHQNx1 at the fast corner.
Output delay, max   1,000 ps   Mirror of the input budget for the receiving unit.
Output delay, min   -15 ps     An output must hold for 15 ps after the edge, which covers the
                               8 ps hold time of a receiving flop with margin for skew.
Driving cell        BUFx2      On every data input except i_rst_n.
Output load         2 fF       A few gate inputs in the next unit.
==================  =========  ==================================================================

There is one timing exception. The synchronous reset fans out to every control flop,
and until placement its buffer tree is only what ABC built against its own load model.
The synthesis timing report of make synth therefore cuts paths from i_rst_n and times
data paths only. It sets DHK_PRE_PLACE, which the SDC tests. The layout flow never sets
it, so repair_design rebuilds the reset tree after global placement and every later
stage times the reset like any other input. i_rst_n gets no driving cell because the
top level feeds it through a buffer tree that layout builds.

Note that a combinational path from an input to an output of a block gets 500 ps under
these budgets. Such feedthroughs are reported below where they are the worst path.

Layout plan
-----------

A block past 40,000 cells is laid out as parts of its own RTL. Each part is synthesized
from the file list of the whole block (FILELIST) and timed against the same SDC, so every
port of a part gets the budgets of a unit port. dhk_poly is laid out by one of its three
share engines (dhk_poly_engine) and dhk_mkeccak by one of its three share domains
(dhk_mkeccak_share), as the layout results below describe.

dhk_rng is laid out by four parts. Every part holds whole registers with the logic in
front of them, and no register or cycle of the unit was moved to make them.

==================  ===========  ============================================  ===========
Part                Instances    Contents                                      Cells
==================  ===========  ============================================  ===========
dhk_trivium         u_trivium_a  State of one instance (288 flops), its six    10,103
                    u_trivium_b  unrolled blocks and the block-count select
dhk_rng_consumer    u_consumer   The five consumer registers (907 flops) and   5,415
                                 their steering from the keystream
dhk_rng_residue     u_residue    Residue sampler, its 82-entry buffer, the     14,037
                                 residue lanes and the dry test
dhk_rng_cbd         u_cbd        CBD chunk stage, ranking, 108-entry buffer,   29,918
                                 output block and the dry test
==================  ===========  ============================================  ===========

The two Trivium instances are the same module with the same ports, so one layout stands
for both. The cells are those of make synth DESIGN=<part> FILELIST=dhk_rng in the results
below. The layouts are run with these commands:

.. code-block:: sh

   make pnr DESIGN=dhk_trivium FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_consumer FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_residue FILELIST=dhk_rng
   make pnr DESIGN=dhk_rng_cbd FILELIST=dhk_rng

Each part is well under 40,000 cells, and the largest (dhk_rng_cbd) is about the size
that routes in an hour. What is left in dhk_rng itself is glue of about 24,000 cells,
taken as the 93,427 cells of the whole unit less the parts (dhk_trivium counted twice).
The parts were synthesized alone, so this figure is an estimate. The glue holds the
command state machine, the entropy port, the reseed register (288 flops), the three
shares of both seeds (1,536 flops), the allocation flags and their sums, the block-count
table and the two chunk buses (stream_chunks and stream_cbd_chunks). The chunk buses stay
in the glue because the top-level tests force them there. The largest logic of the glue
is the shifter of the CBD chunks, which selects 144 bits of the keystream at any offset.

The glue is not laid out on its own. Its paths, and every path from one part through the
glue into another, are timed by make synth DESIGN=dhk_rng, which has the parts flattened
with the real glue between them and i_alloc at its port budget, and again in the
synthesis of dhk_top. In the layout of a part, each port stands for the glue on its side:

* The keystream leaves dhk_trivium from its state through the unrolled rounds. In
  dhk_trivium alone this output path has 509.3 ps of slack against the 1,000 ps output
  budget, so the stream arrives about 990 ps after the edge, close to the input budget
  that dhk_rng_consumer assumes for i_stream.
* The block counts (i_blocks), the load flags (i_load), the draw strobes and the residue
  count (i_pop) come from i_alloc through a few gates of glue. They arrive somewhat later
  than the input budget, because i_alloc itself arrives at the budget. The parts have at
  least 528.8 ps of slack on these inputs, and the whole paths keep 579.4 ps into the
  Trivium state, 675.5 ps into the consumer registers and 313.7 ps into the CBD buffer
  in make synth DESIGN=dhk_rng.
* The residue chunks (i_chunks of dhk_rng_residue) are steered in the glue after the
  keystream arrives, so they too arrive later than the input budget. The whole path has
  112.9 ps, the worst of the unit.
* dhk_rng_residue and dhk_rng_cbd each have one combinational path from port to port, the
  draw into the dry test (i_pop and i_draw to o_underflow), which gets 500 ps. The glue
  registers the flag in underflow_r. dhk_trivium and dhk_rng_consumer have no path from
  port to port.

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

We confirmed that the checks can fail on copies of the dhk_pams results. With one gadget
instance renamed in the netlist, the report gave 39 gadgets in the RTL against 38 in the
netlist, named the missing module and found the cell counts apart. A stray line in the
timing summary, a missing corner, a negative setup figure, unclocked registers and a
problem count in synth_check.txt each failed it as well.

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

We confirmed on a copy of the dhk_host results that the check fails. A DRC count of 3 in
the metrics with the DRC report deleted, a clock of 2,000 ps in the final SDC (setup WNS
-300.3 ps at WC), a missing metrics file, and a final SDC without the -min delay of o_irq
and the -max delay of i_desc[7] each failed it.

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

We confirmed that the check fails when it should. Holding i_rst_n high from the start
(GATE_RESET_CYCLES=0) fails dhk_seq on 29 of its 31 outputs and dhk_dma on 16 of its 36,
on the netlists of the results below. A copy of an earlier dhk_dma netlist with
o_word_valid driven X failed on o_word_valid, on all 64 bits of o_word, which the
low-valid rule no longer covers, and on o_busy. A copy of an earlier dhk_host netlist
with o_job_valid driven X failed on o_job_valid and on all 121 bits of o_job.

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

The harness is the one in dv/top. A netlist keeps the ports of dhk_top but not the names
of its internal signals, so the gate build links only dv/top/main.cpp and
dv/top/tests/top_gate.cpp. That test reaches the engine through the ports alone, using
top_bench.h, top_software.h and top_jobs.h, and the tests that read internal signals
through top_probe.h and top_internal.h are not linked. top_gate is also a test of the RTL
simulator, so make test keeps it in step with the harness.

top_gate powers up and configures the engine, imports an ML-KEM-512 dk made by the
reference model into slot 0 and runs one DECAPS of a ciphertext that the model
encapsulated to that key. Each job status written to memory must read OK, and the K
written to memory must equal the K of the model.

We chose Verilator because the harness is C++. Icarus Verilog would have needed the
harness rewritten in Verilog or bound through VPI, so it was not tried for this test.

The netlist is flattened first because Verilator did not get through it as 399,434
instances of the platform's Verilog cell models. That build was still elaborating after
30 minutes (1,805 s wall, about 10 minutes of CPU, 4.0 GB), and again after 17 minutes
with behavioural models of the two sequential cells in place of the UDP tables. The flat
netlist of the same design has 977,772 generic cells (471,219 AND, 244,769 OR, 212,826 NOT
and 48,902 flops) besides the ten clock gates and 46 macros. Verilator writes about 147 MB
of C++ for it in about ten minutes. The rest of the build is the C++ compile, for which
two settings matter:

* Verilator groups the files into as many units as there are build jobs unless told
  otherwise, which gave two units of over 70 MB each.
* At -O1 the compile of the single files took 2,205 s and top_gate ran in 28 s. At -O0
  the compile took 734 s and top_gate ran in 56 s, so the target compiles at -O0.

Results of make gate-top. Times are wall-clock times on a shared machine with a load of
18 to 35 on its 8 cores, so they can differ by a factor of two between runs.

=======================  ======================  ======================  ======================
Figure                   Commit 69e68cb          Commit 8546086          Earlier netlist
=======================  ======================  ======================  ======================
Cells of the netlist     389,212                 402,207                 399,434
Generic cells            946,641                 981,302                 977,772
Flatten (Yosys)          196 s, 5.0 GB           355 s, 5.1 GB           346 s, 5.0 GB
Build (Verilator, C++)   809 s, 5.0 GB           957 s, 5.2 GB           about 600 s and 734 s
Run of top_gate          6.0 s, 27 MB            13.4 s, 28 MB           55.6 s, 28 MB
Checks                   694, all passed         694, all passed         694, all passed
K against the model      equal                   equal                   equal
Cycles                   13,786, of which 9,953  13,786, of which 9,953  13,786, of which 9,953
                         from the DECAPS         from the DECAPS         from the DECAPS
                         doorbell to the         doorbell to the         doorbell to the
                         interrupt               interrupt               interrupt
=======================  ======================  ======================  ======================

The netlist of commit 69e68cb is the one of the dhk_top row of the synthesis table, and
make gate-top found its synthesis up to date. Its flat form has 450,438 AND, 237,451 OR,
209,781 NOT and 48,915 flop cells besides the ten clock gates and the 46 macros. make
gate-top took 17 minutes from start to verdict with a peak of 5.0 GB: 3 in Yosys, and
807 s in Verilator, of which 69 s went to elaboration, 339 s to conversion and 371 s to
the C++ compile. top_gate then ran in 6 s.

The netlist of commit 8546086 was passed with GATE_TOP_NETLIST. Its flat form has 467,101
AND, 243,578 OR, 221,656 NOT and 48,911 flop cells, and make gate-top took 22 minutes on
it: 6 in Yosys, 9 in Verilator (130 s of elaboration and 356 s of conversion among them)
and 7 in the C++ compile. The netlist of make synth before it had 396,713 cells and
passed top_gate with the same checks and cycle counts. Its sources predate the keyslot
stop, the busy cycle of the K unmask, the key policy of dhk_keyslot, the order of an abort
and a soft reset in dhk_host, the packed residue buffers of dhk_rng, the ring request
change of dhk_dma and the share domains of dhk_mkeccak.

The earlier netlist is older still, from sources before the lane gadgets were gated. Its
build ran in two parts, Verilator in about ten minutes and then the compile at -O0 in
734 s. With the random seed 7 in place of the listed seed, top_gate passed on it as well. An
earlier run of top_gate on the RTL model of those sources (BUILD/top/model linked with
main.cpp and top_gate.cpp alone) gave the same 694 checks and the same cycle counts.
top_gate was not run on the RTL model of the current sources.

We confirmed that the test fails on a wrong netlist. In a copy of the earlier netlist the
AO21x1 cell that drives o_axi_wdata[5] was replaced by an AOI21x1, which inverts that bit
of every word the engine writes. make gate-top GATE_TOP_NETLIST=<copy> built it in
1,308 s (5.2 GB) after a 397 s flatten, and top_gate failed 3 of its 694 checks: the
status of the IMPORT and of the DECAPS read back unknown, and K differed from the model.

Netlist check
-------------

make netlist-check DESIGN=<top> runs syn/netlist_check.tcl in Yosys on the netlist of
make synth, or on the netlist that CHECK_NETLIST names. If there is none, it synthesizes
the block with Yosys alone (no ABC, gadgets kept) and checks that. Yosys splits all ports
and nets to single bits, finds the shares, random bits, gadgets and unmask points, and
writes them as name lists beside a JSON copy of the netlist. syn/netlist_cones.py then
traces checks A, B and C on that copy. Each cone is one breadth-first pass over the cells,
and it stops at every gadget instance and at the share gates of the unmask points. We
moved the tracing out of Yosys because a select expression (%co* or %ci*) walks the whole
module once a level, and check C on dhk_top had not finished after 45 minutes that way.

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

We injected three faults into a copy of the dhk_keyslot netlist and one into dhk_poly to
confirm that each check can fail. A random bit wired to two pins of the z refresh
gadget failed check A on both bits involved. An output share 0 bit driven from share 1
of the secret refresh failed check B, and a gate that took both shares failed checks B
and C. A share-1 register wired into a share-0 bank RAM of dhk_poly failed checks B and
C through the RAM.

Results
-------

Synthesis (make synth DESIGN=<top>). Setup slack is at the slow corner (WC) and hold
slack at the fast corner (BC), both before placement, with ideal clocks and no wire load.
Each figure comes from the sources of its own run. The rows of dhk_top, dhk_keyslot,
dhk_seq and dhk_xof were synthesized on the sources of commit 69e68cb with the current
SDC. The rows of dhk_rng and its four parts ran after the keystream steering of dhk_rng,
on the sources that the text below the table gives. The other unit rows ran on the
sources of commit 8546086, whose SDC timed the ports against a virtual clock that carried
120 ps of latency, as did clk. The sources of those units have changed since in comments
at most. The rows of dhk_poly_engine and dhk_mkeccak_share, the two layout parts, are
older and on the SDC before that. Before placement every clock is ideal, and all three
versions of the SDC, the current one with its register reference pin included, give the
same port and register timing.

==================  =======  ==========  ===========  ==========  ================================
Block               Cells    Area (um2)  Setup WNS    Hold WNS    Worst setup path
                                         (ps)         BC (ps)
==================  =======  ==========  ===========  ==========  ================================
dhk_top             389,212  69,194      538.7        1.6         Trivium state of dhk_rng into
                                                                  its residue buffer
dhk_poly            53,335   12,059      652.4        4.2         i_cmd_valid into the control word
                                                                  u_ctrl.o_ctl
dhk_poly_engine     16,457   3,865       467.7        -17.8       i_ctl into butterfly pre stage
dhk_mkeccak         87,013   12,257      1,128.4      30.2        cmd_r into o_pub_req (port)
dhk_mkeccak_share   20,515   2,647       1,012.5      30.6        i_absorb_lane into the state
                                                                  register
dhk_keyslot         33,077   14,213      91.5         0.1         i_res_dry into the dhk_ref_arith
                                                                  output of the secret refresh
dhk_dma             18,035   3,602       224.6        -0.5        i_comp_req_valid to
                                                                  o_comp_req_ready (feedthrough)
dhk_rng             93,427   11,196      112.9        30.2        i_alloc through the chunk
                                                                  steering into the residue buffer
dhk_trivium         10,103   1,328       509.3        32.1        state into o_stream (port)
dhk_rng_consumer    5,415    747         1,186.2      30.5        i_load into the keyslot register
dhk_rng_residue     14,037   1,643       265.5        30.2        i_pop to o_underflow
                                                                  (feedthrough)
dhk_rng_cbd         29,918   3,589       209.0        30.5        i_draw to o_underflow
                                                                  (feedthrough)
dhk_host            8,938    1,224       422.8        25.8        i_seq_dma_en to o_dma_clk_en
                                                                  (feedthrough)
dhk_seq             4,632    585         18.0         24.2        i_dma_status to o_job_done
                                                                  (feedthrough)
dhk_xof             26,141   4,135       1,081.9      1.8         i_cmd_valid into the rate register
dhk_cbd             21,180   2,942       314.2        30.2        i_res_underflow into the refresh
                                                                  of the second B2A multiply
dhk_pams            18,324   2,990       535.7        30.2        i_code into the interval bound
                                                                  products of the lane
dhk_decode          11,619   2,057       1,253.3      30.2        i_cmd_valid into the message
                                                                  register
==================  =======  ==========  ===========  ==========  ================================

dhk_rng alone passes make synth with +112.9 ps at WC. Before the steering change it
failed with -250.4 ps on 1,711 endpoints (TNS -269,169 ps), all on paths from i_alloc,
which the port budget gives 1,500 ps. They ended in the residue buffer (1,135 endpoints)
and in the Trivium state of both instances (-173.5 and -123.4 ps, 288 endpoints each),
through the adder chain of the offsets and chains of up to 13 buffers that synthesis
built to fan the chunk offset and the block counts out. The residue chunks are now
steered from the consumer flags and the block counts are read from a table of the draw
flags (see the unit notes), so no cycle moved. The worst path still starts at i_alloc
(the dhk_pams flag) and ends in the residue buffer, and the worst Trivium path has
579.4 ps. make synth printed these figures on the current sources and took 26 minutes
on a machine with a load of about 25, with a peak of 0.8 GB.

The three units whose sources changed after commit 8546086 ran again on commit 69e68cb,
one after another beside the dhk_top synthesis and two layouts (make synth with
ORFS_CORES=1). They took 153 s (dhk_keyslot), 111 s (dhk_seq) and 204 s (dhk_xof) with a
peak of at most 0.5 GB, and each printed SYNTH REPORT PASS.

* dhk_keyslot now has 33,077 cells against 33,396. Its worst path starts at the dry flag
  i_res_dry that the dry-draw handling added, and ends in the output register of the
  dhk_ref_arith refresh of the secret pass with +91.5 ps, where the worst path before was
  i_res with +306.2 ps. The port budget lets the flag arrive at 1,000 ps, but in dhk_top
  it comes from the register underflow_r of dhk_rng, and the worst path of u_keyslot
  there starts at the refresh step instead (table below). The gadget check found one
  dhk_ref_arith, one dhk_keyslot_ref_bool and six dhk_share_gate in both views.
* dhk_seq, with the residue draw windows in its microcode, has 4,632 cells against 4,564
  and holds 485 registers. Its worst path is still the feedthrough from i_dma_status to
  o_job_done, now with +18.0 ps of the 500 ps that a path from port to port gets
  (+56.7 ps before).
* dhk_xof, with the XOF limit flag, has 26,141 cells against 26,943. Its worst path is
  unchanged, with +1,081.9 ps against +1,090.5 ps before.

The four parts of dhk_rng were synthesized with FILELIST=dhk_rng. dhk_rng_consumer ran
on the current sources. dhk_trivium, dhk_rng_residue and dhk_rng_cbd ran on the sources
of the module split, and their files have not changed since (the package has gained
declarations that they do not use). No input path of a part fails. The worst input paths
are i_blocks into the Trivium state (+1,042.0 ps), i_pop into the residue buffer
(+627.5 ps), i_draw into the CBD buffer (+528.8 ps) and i_load into the consumer
registers (+1,186.2 ps). Each part sees its inputs at the port budget, and the adder
chain and the buffer chains of the old failing paths lay in the glue in front of the
parts, so those paths did not fail in any part. Before the steering
change, dhk_rng_consumer took 45,716 cells with shifters on its four offsets (then ports
of the module), with +878.4 ps from i_offset_keyslot.

The whole engine meets 400 MHz before placement with no negative setup path, so no
pipeline stage was added for it. It holds 48,961 registers, every one reached by the
clock, and 46 macros (26 fakeregfile_64x64, 18 fakeram7_256x32, one fakeram7_2048x39 and
one fakeram_256x128). Its setup TNS is zero, its hold WNS at the slow corner is 33.8 ps,
and its setup WNS at the fast corner is 1,124.0 ps. make synth printed all of these
figures itself on the sources of commit 69e68cb. It took 38 minutes with ORFS_CORES=2 on
a shared machine with a load of 8 to 25 on 8 cores and two layouts beside it, 35 of them
in Yosys, with a peak of 2.2 GB. The gadget check passed with 281 dhk_hpc2_and, one
dhk_ref_arith, six dhk_mul_arith, one dhk_keyslot_ref_bool and 12 dhk_share_gate
instances in both views, and all nine share gates of the three unmask points in the
netlist.

On commit 8546086 the engine took 402,207 cells, 70,388 um2 and 48,957 registers, with
+339.6 ps on the same Trivium path. The worst path of dhk_rng alone (+112.9 ps) starts
at i_alloc, which the port budget places at 1,000 ps, and inside dhk_top no path of u_rng
has less than 538.7 ps. The run on commit 8546086 took 36 minutes, and an earlier
synthesis of older sources, at a higher load, 118 minutes.

Worst setup slack of each unit inside dhk_top at the slow corner:

===============  ===========  =========  ==========================================================
Unit             Slack (ps)   Endpoints  Worst path
===============  ===========  =========  ==========================================================
u_rng            538.7        6,037      Trivium state into the residue buffer
u_host           702.9        1,366      AXI-Lite write address into the owed abort flag
u_poly           798.9        6,071      unmask enable into the unmasked coefficient
port             805.9        1,038      write order of dhk_dma to o_axi_wdata
u_cbd            822.5        2,732      offset into the total
u_keyslot        829.1        6,507      refresh step into the dhk_ref_arith output
u_dma            860.8        1,988      i_axi_arready into the read burst address
u_pams           1,059.2      3,688      delayed lane input into the high product
u_decode         1,144.3      3,196      delayed lane input into the high product
u_seq            1,201.9      486        busy chain into the keyslot command
u_xof            1,401.3      3,336      sample candidate into the write address
u_mkeccak        1,558.0      12,278     block register into the round constant
===============  ===========  =========  ==========================================================

Every other endpoint (the clock-gate enables, the synchronizer and the glue modules of
dhk_top) has more than 1,250 ps of slack. The least is the enable of the dhk_dma clock
gate with 1,289.3 ps, from the retire pointer of dhk_host.

Two output ports and the scan-enable pins of the ten clock gates are unconstrained.
o_axi_bready and o_axi_rready follow i_rst_n, whose paths the synthesis timing cuts, and
the scan enables are tied off.

The worst hold slack at the fast corner of dhk_top (1.6 ps) and of dhk_xof (1.8 ps) is on
the address pins of the fakeregfile macros in the XOF output buffer, which need 50 ps of
hold. The negative hold slack of dhk_poly_engine is on the read address of its bank RAMs,
which comes straight from an input port in that build. In dhk_poly the address comes from
a register of the controller and holds with 4.2 ps. Hold is repaired in layout.

dhk_mkeccak and dhk_mkeccak_share were synthesized by make synth on the sources with the share split,
dhk_mkeccak_share with FILELIST=dhk_mkeccak. dhk_mkeccak holds 12,284 registers, every
one reached by the clock. Its gadget check found 200 dhk_hpc2_and and three
dhk_share_gate in both views and the three share gates of the rho unmask point in the
netlist. Inside the block the worst path is i_pub_valid into the state of share 0
(1,128.6 ps). Its first synthesis took 37 minutes on a machine with a load of about 30.
The run on commit 8546086 gave the same figures in 5.4 minutes with a peak of 0.7 GB.

Netlist check (make netlist-check DESIGN=<top>):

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

The dhk_top row is the netlist of the make synth run in the synthesis table above, from
the sources of commit 69e68cb (make netlist-check DESIGN=dhk_top). All four checks passed
on it. Its 1,159 random bits are the consumer
registers of u_rng, and each is driven by one register inside u_rng and reaches one pin
of one gadget. Checks B and C traced 768 output share bits and the outputs of the 289
gadgets, with 124,351 to 125,106 cells in the input cone of each output share and 58,545
to 59,105 cells in the forward cone of each share. Share 2 has 361 source bits against
397 for shares 0 and 1, because the first multiply of each of the three B2A converters
in dhk_cbd has a two-share output. The elaborated RTL and the netlist both hold 281
dhk_hpc2_and, one dhk_ref_arith, six dhk_mul_arith, one dhk_keyslot_ref_bool and 12
dhk_share_gate instances. The whole check took 124 s with a peak of 3.5 GB. On the
netlist of commit 8546086 it gave the same verdicts and counts, with 131,941 to 132,688
cells in the input cones, in 302 s.

dhk_pams passed with 117 random bits on i_rand, 768 output share bits on o_key and 563
source bits in each share (i_coef, i_key_prime, i_key_bar and the 39 gadget outputs).

dhk_rng, dhk_xof, dhk_seq, dhk_host and dhk_dma fail, as they should, because no check
has anything to look at:

* dhk_xof works on public data only. It has no shared port, no random input and no
  gadget, so checks A to D all have an empty set.
* dhk_seq and dhk_host carry control and descriptors, and dhk_dma carries public data and
  the unmasked K (i_key). None of the three has a shared port, a random input or a
  gadget, so checks A to D all have an empty set as well.
* dhk_rng makes the random bits rather than consuming them, so check A has no random
  input. Its consumer registers are checked as random sources in dhk_top instead. Its
  outputs o_seed and o_seed_second carry three shares each (1,536 output share bits), but
  the unit has no shared input and no gadget, so check B has no source of another share
  to look for and check C has no source at all. Check D finds no gadget and no share gate
  in either view. The seed shares are all taken from i_es_data, one group after another,
  so their separation is a matter of schedule (each group goes straight into registers of
  its own share), which a structural check cannot show. In the RTL every seed share
  register is written from i_es_data.

dhk_poly has no random input, so check A has nothing to check and fails. Checks B, C and
D passed on it, with 36 output share bits and 24 source bits in each share.

Every unit row was run on the netlist of make synth of the unit's row in the synthesis
table, so the rows of dhk_keyslot, dhk_seq and dhk_xof are from the sources of commit
69e68cb and the others from commit 8546086. On these netlists the check took between 6 s
(dhk_seq) and 80 s (dhk_mkeccak) with a peak of at most 0.9 GB (dhk_rng). dhk_keyslot
passed with 900 output share bits and 344 source bits in each share, as on commit
8546086, and dhk_mkeccak with 1,728 output share bits and 456 source bits in each share.

We confirmed on four copies of an earlier dhk_top netlist that each check still fails,
one fault a copy, written by syn/netlist_faults.py and checked with make netlist-check
CHECK_NETLIST=<copy>:

=====  =================================================  ==============================================
Check  Fault in the copy                                  Result
=====  =================================================  ==============================================
A      share-0 a operand of u_cbd.u_and_high wired to     A fails: rand_cbd[9] drives two pins of
       the net on its first random pin                    u_cbd.u_and_high (i_a[0] and i_rand[0]),
                                                          B, C and D pass
B      o_kb_share0[0] driven by o_kb_share1[0], its own   B fails: output share 0 depends on 271 share-1
       driver left open                                   source bits (u_keyslot.u_z.gadget_out[32] and
                                                          on), A, C and D pass
C      new XOR cell of the share-0 and share-1 outputs    C fails: shares 0 and 1 meet at the new cell
       of u_cbd.u_and_high                                and its output net, A, B and D pass
D      u_cbd.u_and_high removed                           D fails: 281 dhk_hpc2_and in the RTL against
                                                          280, A fails on the three random bits of the
                                                          removed gadget, B and C pass
=====  =================================================  ==============================================

Layout (make pnr DESIGN=<block>). The figures of the finished layout come from
syn/pnr_check.tcl on the final database with extracted parasitics. The stage figures are
the flow's own metrics.

dhk_host passed make pnr with the shared configuration and the SDC of its time, which
timed the ports from the ideal clock edge (the reference pin came later). No flow setting
was changed for it. The block is pin-limited rather than cell-limited, because 763
ports sit on the edge of a die of 56.7 um by 56.7 um. The whole run took 32 minutes on two
cores, 24 of them in detailed routing.

==================================  ===============  ===============
Figure (make pnr DESIGN=dhk_host)   Target           Result
==================================  ===============  ===============
Unrouted nets                       0                0
Router DRC violations               0                0
Setup WNS at WC                     not negative     199.7 ps
Hold WNS at WC                      not negative     47.9 ps
Setup WNS at BC                     not negative     373.8 ps
Hold WNS at BC                      not negative     21.1 ps
Setup and hold TNS, both corners    0                0
Port bits without min or max delay  0                0 of 762
Unconstrained endpoints             0                0
Instances without fill cells                         10,502
Utilization                                          44.7 %
==================================  ===============  ===============

=============  ===========  ===========  ================  ===============
Stage          Instances    Utilization  Setup WNS (ps)    Hold WNS (ps)
=============  ===========  ===========  ================  ===============
Floorplan      8,856        40.3 %       269.6             25.0
Placement      9,170        40.2 %       257.5             42.6
Clock tree     10,502       44.7 %       177.9             0.1
Global route                             139.8             13.4
Final          10,502       44.7 %       199.7             21.1
=============  ===========  ===========  ================  ===============

Clock tree synthesis inserted 1,178 hold buffers. The detailed router started from 2,272
violations and reached zero in its fifth iteration (260, 127, 2, then 0). The worst setup
path at WC runs from the retire pointer to o_dma_clk_en, and the worst hold path at BC
from i_desc into an entry of the job queue. The antenna check after routing reported no
violation.

dhk_seq passed make pnr with the same configuration and the same earlier SDC. Its 486 registers and the
microcode table sit on a die of 39.8 um by 39.8 um. The run used the sources from before
the CBD and lane draw windows got their links, which cleared 22 barrier bits of the
microcode table and added assertions only, so the layout of the current table has not
been run. The run took two hours on three cores
of a heavily loaded machine, most of it in detailed routing.

==================================  ===============  ===============
Figure (make pnr DESIGN=dhk_seq)    Target           Result
==================================  ===============  ===============
Unrouted nets                       0                0
Router DRC violations               0                0
Setup WNS at WC                     not negative     23.1 ps
Hold WNS at WC                      not negative     14.6 ps
Setup WNS at BC                     not negative     281.2 ps
Hold WNS at BC                      not negative     13.1 ps
Setup and hold TNS, both corners    0                0
Port bits without min or max delay  0                0 of 353
Unconstrained endpoints             0                0
Instances without fill cells                         5,186
Utilization                                          43.4 %
==================================  ===============  ===============

=============  ===========  ===========  ================  ===============
Stage          Instances    Utilization  Setup WNS (ps)    Hold WNS (ps)
=============  ===========  ===========  ================  ===============
Floorplan      4,527        40.4 %       0.6               24.4
Placement      4,642        39.9 %       33.5              13.1
Clock tree     5,184        43.3 %       7.6               0.1
Final          5,186        43.4 %       23.1              13.1
=============  ===========  ===========  ================  ===============

Clock tree synthesis inserted 488 hold buffers. The detailed router started from 2,035
violations and reached zero in its fifth iteration (437, 344, 33, then 0). The worst setup
path at WC is a feedthrough from i_dma_status through the stop decision to o_job_done,
which arrives at 1,477 ps against the 1,500 ps that the output budget leaves. The path is
combinational from port to port, so it gets half of the cycle under the port budgets.

dhk_poly has 53,335 cells, past the 40,000 at which layout runs unit by unit, so we lay
out one of its three identical share engines with its eight bank RAMs (make pnr
DESIGN=dhk_poly_engine FILELIST=dhk_poly). Its layout passed on the current sources and is
in the table of the reference-pin SDC below. Its die is about 100 um square. Hold was
negative until global placement (-17.8 ps after floorplan), and clock tree synthesis
inserted 45 hold buffers, against 2,329 in an earlier run on the SDC that timed the ports
from the ideal edge. The detailed router went from 4,145 violations to 404, 261, 4 and 0.
The worst setup path at WC runs from i_ctl into the pre-stage register of a butterfly
(u_bf0.pre_a_r).

dhk_dma reached detailed routing on the sources from before the scrub of its buffer,
with +95.3 ps of setup and +29.5 ps of hold slack after global routing and 294 router
violations left after three iterations when that run was stopped. The scrub changed
dhk_dma, so its next layout runs on the current sources.

dhk_rng was once laid out whole, on sources from before its residue buffers became packed
arrays, although its 103,735 cells are past 40,000. Timing repair in the floorplan stage
ended at -27.0 ps at WC on the paths from i_alloc that the synthesis results describe,
and the run was stopped in global placement. The unit is now laid out by its parts (see
the layout plan), and the keystream steering removed those paths.

dhk_mkeccak has 87,013 cells, also past 40,000, so we lay out one of its three share
domains (make pnr DESIGN=dhk_mkeccak_share FILELIST=dhk_mkeccak). The module holds the
1,600-bit state of one share with its linear layer, chi write-back and PRF lane register,
and its synthesis gave 20,515 cells and 2,647 um2 with 1,066 port bits. Every input
feeds a register inside the module and every output comes from one, so no path runs from
port to port. The round constant is a port (i_iota), which share 1 and 2 tie to zero in
dhk_mkeccak, so the one layout stands for all three. The module holds data registers
only and has no reset port, so the reset lines of the SDC find no i_rst_n, and STA warns
about it (STA-0366, and STA-0471 for the cut path before placement) without any effect
on the constraints. The 200 gadgets, the sequencer, the saved seed and the rho unmask
point of dhk_mkeccak are not in this layout. The layout has not been run yet.

The blocks below passed make pnr with the SDC that takes every port delay from the clock
pin of a register (see the constraints). Only dhk_poly_engine needed hold buffers in
clock tree synthesis (45). Every run ended with no unrouted net, no router DRC violation, no negative
setup or hold TNS at either corner, a minimum and a maximum delay on every port bit and
no unconstrained endpoint. dhk_pams and dhk_decode ran on three cores, and the dhk_rng
parts (FILELIST=dhk_rng) and dhk_poly_engine (FILELIST=dhk_poly) on four, all on a loaded
machine, so the run times are wall times that can differ by a factor of two. The runs of
dhk_poly_engine and dhk_cbd include about 25 minutes in which they were stopped for CI
runs.

================  =========  ======  ================  ==============  =====  ============
Block             Instances  Util.   Setup WNS (ps)    Hold WNS (ps)   Port   Run time,
                                     WC, BC            WC, BC          bits   peak memory
================  =========  ======  ================  ==============  =====  ============
dhk_pams          20,786     43.3 %  333.7, 976.6      34.4, 17.0      2,478  79 min, 7.5 GB
dhk_decode        13,257     43.2 %  776.3, 1,127.4    37.2, 22.5      927    59 min, 5.1 GB
dhk_trivium       10,861     41.3 %  165.4, 891.6      45.3, 32.8      549    78 min, 5.2 GB
dhk_rng_consumer  7,026      47.0 %  667.3, 1,118.3    82.6, 47.1      1,682  33 min, 3.3 GB
dhk_rng_residue   13,566     39.4 %  77.7, 287.0       43.7, 32.9      94     88 min, 5.2 GB
dhk_poly_engine   18,253     40.7 %  181.3, 887.8      40.7, 8.2       200    98 min, 7.1 GB
dhk_cbd           21,831     41.1 %  139.8, 859.9      38.5, 24.1      470    67 min, 7.6 GB
================  =========  ======  ================  ==============  =====  ============

The instances are counted without fill cells. The dies are square: 86.4 um for dhk_pams,
71.7 um for dhk_decode, about 60 um for dhk_trivium, 45 um for dhk_rng_consumer and 66 um
for dhk_rng_residue. The three parts of dhk_rng ran on the sources of commit bf36540, and
their files have changed since in comments only. dhk_poly_engine ran on commit 71ad0fd
and dhk_cbd on commit f7465c0, and no file of either unit has changed since. dhk_cbd is
about 86 um square. Its detailed router went from 4,998 violations to 521, 256, 4 and 0,
and its worst setup path at WC runs from i_res_underflow into the refresh of the second
B2A multiply, as in synthesis.

================  ===========  ===========  ================  ===============
Block, stage      Instances    Utilization  Setup WNS (ps)    Hold WNS (ps)
================  ===========  ===========  ================  ===============
dhk_pams
 floorplan        18,324       40.2 %       535.7             30.2
 placement        20,390       41.6 %       368.7             36.7
 clock tree       20,786       43.3 %       339.7             2.0
 global route                               291.4             12.1
 final            20,786       43.3 %       333.7             17.0
dhk_decode
 floorplan        11,679       40.2 %       1,229.6           30.2
 placement        12,927       41.3 %       827.6             36.7
 clock tree       13,257       43.2 %       811.5             11.0
 global route                               749.6             17.0
 final            13,257       43.2 %       776.3             22.5
dhk_trivium
 floorplan        10,103       40.1 %       509.3             32.1
 placement        10,821       40.9 %       223.0             45.1
 clock tree       10,861       41.3 %       217.9             31.6
 global route                               196.0             34.5
 final            10,861       41.3 %       165.4             32.8
dhk_rng_consumer
 floorplan        5,415        40.3 %       1,186.2           30.5
 placement        6,926        45.4 %       666.3             44.0
 clock tree       7,026        47.0 %       651.9             46.2
 global route                               623.9             48.3
 final            7,026        47.0 %       667.3             47.1
dhk_rng_residue
 floorplan        14,037       40.1 %       265.5             26.1
 placement        13,435       38.4 %       94.3              43.4
 clock tree       13,566       39.4 %       100.6             33.0
 global route                               62.5              35.3
 final            13,566       39.4 %       77.7              32.9
dhk_poly_engine
 floorplan        17,888       40.4 %       442.5             -17.8
 placement        18,026       40.0 %       164.2             -2.2
 clock tree       18,253       40.7 %       173.5             0.2
 global route                               126.4             8.7
 final            18,253       40.7 %       181.3             8.2
dhk_cbd
 floorplan        21,347       40.2 %       314.2             30.2
 placement        21,523       39.7 %       142.4             36.7
 clock tree       21,831       41.1 %       113.7             18.1
 global route                               70.3              22.7
 final            21,831       41.1 %       139.8             24.1
================  ===========  ===========  ================  ===============

The detailed router of dhk_pams went from 4,479 violations to 510, 266, 1 and 0, and that
of dhk_decode from 2,269 to 141, 34 and 0. The worst setup path of dhk_pams at WC runs
from i_code into the interval bound products of the lane (u_lane.prod_lo_r), and that of
dhk_decode from i_rst_n through the reset buffer tree into the message register.

The detailed router of dhk_trivium went from 3,734 violations to 926, 733, 9, 4, 4 and 0,
that of dhk_rng_consumer from 1,347 to 214, 107 and 0, and that of dhk_rng_residue from
5,426 to 1,501, 1,127, 67, 10, 9, 9 and 0. The worst setup path at WC of dhk_trivium runs
from the state into o_stream, that of dhk_rng_consumer from i_load into the dhk_pams
register, and that of dhk_rng_residue is the port-to-port path from i_pop into the dry
test and o_underflow, which has half of the cycle under the port budgets. dhk_rng_consumer
is limited by its pins, with 1,682 port bits on 1,820 pin slots of its edge.

dhk_pams passed on its third attempt. The first two failed in clock tree synthesis on
hold, on paths straight from input ports into registers: the first stage of the lane
(u_lane.x_d1_r) and the fresh-bit registers of the lane gadgets (rand_r).

* Attempt 1 timed the ports from the ideal clock edge, so each such input needed the
  whole insertion delay of the tree in hold buffers. Repair found 1,343 endpoints (WNS
  -218.5 ps), inserted 4,158 hold buffers, reached the buffer limit of the resizer
  (RSZ-0060) at WNS -141.1 ps and stopped the flow.
* Attempt 2 timed the ports against a virtual clock with a fixed latency of 120 ps. The
  insertion delay at WC is well above that figure, so repair found 1,375 endpoints (WNS
  -206.0 ps), inserted 4,160 buffers and stopped at WNS -128.6 ps on the same limit. A
  fixed latency cannot follow the tree at both corners.
* Attempt 3 took the port delays from a register clock pin, which follows the tree at
  each corner, and passed.

Gate-level reset (make gate-reset DESIGN=<block>). Known bits are known in all nine
sampled cycles. Held bits are data bits that were unknown while their valid was low.

================  ============  ================================  ==========================
Block             Netlist       Output bits known                 Result
================  ============  ================================  ==========================
dhk_seq           1_2_yosys.v   205 of 205 (31 outputs)           pass
dhk_host          1_2_yosys.v   255 of 398 (22 outputs), 143      pass
                                held
dhk_dma           1_2_yosys.v   151 of 612 (36 outputs), 461      pass
                                held
dhk_rng           1_2_yosys.v   2,704 of 2,704 (16 outputs)       pass
dhk_xof           1_2_yosys.v   5 of 273 (7 outputs), 268 held    pass
dhk_mkeccak       1_2_yosys.v   262 of 1,990 (10 outputs), 1,728  pass
                                held
dhk_cbd           1_2_yosys.v   3 of 39 (4 outputs), 36 held      pass
dhk_poly          1_2_yosys.v   51 of 51 (5 outputs)              pass
dhk_decode        1_2_yosys.v   773 of 773 (4 outputs)            pass
dhk_pams          1_2_yosys.v   769 of 769 (2 outputs)            pass
dhk_keyslot       1_2_yosys.v   1,244 of 1,244 (24 outputs)       pass
dhk_top           1_2_yosys.v   961 of 1,090 (37 outputs), 129    pass
                                held
================  ============  ================================  ==========================

Every unit row ran on the netlist of make synth in the same build as the unit's row in the
synthesis table, so make gate-reset found the netlist up to date and did not synthesize
again. The rows of dhk_keyslot, dhk_seq and dhk_xof are from the sources of commit
69e68cb and gave the same figures as on commit 8546086, from which the other unit rows
are. These runs took between 4 s (dhk_seq) and 45 s (dhk_mkeccak) with a peak of at most
1.0 GB (dhk_rng). In every block, every valid is known from the last reset cycle on, and
so is every other output outside the pair table.

The held bits of dhk_host are o_job (121 bits) and the tag, slot and opcode fields of
o_comp_req_data (22 bits), which are read from the job queue entries (queue_job_r). The
entries have no reset, but o_job_valid and o_comp_req_valid are low, so the pair rule
passes the block without a change to the RTL. The routed dhk_host netlist (6_final.v)
was not run again under the pair rule.

The held bits of dhk_mkeccak are o_key_low and o_key_high (768 bits each), which are
read straight from the Keccak state, and o_lane (192 bits). The state has no reset. Its
consumers in dhk_top take both keys in the o_done cycle only (dhk_top_key_take and
dhk_top_key_select), so the pair table names o_done as their valid, and o_done is known
low from the last reset cycle on. With i_rst_n held high from the start
(GATE_RESET_CYCLES=0) the same netlist fails on all ten outputs, o_key_low and o_key_high
among them, because o_done is unknown too.

The dhk_top row ran on the netlist of the synthesis table, from the sources of commit
69e68cb (make gate-reset DESIGN=dhk_top). Every valid and every control output of dhk_top
is known from the last reset cycle on. The held bits are o_axi_wdata (128 bits) and
o_axi_wlast, both unknown in all nine cycles while o_axi_wvalid was low. The target took
77 s with a peak of 4.1 GB. The netlist of commit 8546086 gave the same figures.

Not run
-------

* A finished layout on the current sources of dhk_rng_cbd, dhk_dma, dhk_mkeccak_share,
  dhk_xof and dhk_keyslot. dhk_mkeccak_share and dhk_rng_cbd were in layout when these
  notes were written. dhk_host and dhk_seq were laid out only on older sources
  and the earlier SDC, and both have changed since.
* make synth of dhk_poly_engine and dhk_mkeccak_share on commit 8546086 or later.
* make gate-reset of the routed netlist of any block.
* make gate-top on the routed netlist, and any top-level test other than top_gate on a
  netlist.
