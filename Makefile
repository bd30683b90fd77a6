# Builds, lint, elaboration and tests of dahab-kem. Run from the repository root.
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

FILELISTS := $(wildcard rtl/filelists/*.f)
BUILDS := $(basename $(notdir $(FILELISTS)))
RTL_SRC := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
MODEL_TESTS := $(basename $(notdir $(wildcard dv/model/test_*.cpp)))
TOP_TESTS := $(basename $(notdir $(wildcard dv/top/tests/*.cpp)))
MODEL_SRC := $(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))

CXX_COMMON := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/common
CXXFLAGS := -O2 $(CXX_COMMON)
VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style -O3 -f $(CURDIR)/rtl/lint/waivers.f

.PHONY: all ci lint elab test formal mutants coverage soak seq-rom seq-enables seq-stop-bound clean
all: lint elab test

# MICROCODE
# The sequencer table is generated from its program listing and the latencies in the unit
# packages. Lint fails while the committed table differs from a fresh run of the generator.
SEQ_ROM := rtl/seq/dhk_seq_rom_pkg.sv
SEQ_ROM_GEN := rtl/seq/dhk_seq_rom_gen.py
SEQ_ROM_SRC := $(SEQ_ROM_GEN) rtl/pkg/dhk_pkg.sv $(wildcard rtl/*/dhk_*_pkg.sv)

$(BUILD)/seq_rom/dhk_seq_rom_pkg.sv: $(filter-out $(SEQ_ROM),$(SEQ_ROM_SRC))
	@mkdir -p $(dir $@)
	python3 $(SEQ_ROM_GEN) $@
	verible-verilog-format --inplace $@

seq-rom: $(BUILD)/seq_rom/dhk_seq_rom_pkg.sv
	cp $< $(SEQ_ROM)

# Enabled cycles of every unit in one job of every program, the table in doc/architecture.rst
seq-enables:
	@python3 $(SEQ_ROM_GEN) --enables

# Abort-to-record bound of every program and the longest compute stretches, the tables in
# doc/interface.rst and doc/units/dhk_seq.rst
seq-stop-bound:
	@python3 $(SEQ_ROM_GEN) --stop-bound

$(BUILD)/lint/seq_rom.ok: $(BUILD)/seq_rom/dhk_seq_rom_pkg.sv $(SEQ_ROM)
	@mkdir -p $(dir $@)
	@diff -q $(SEQ_ROM) $< > /dev/null || { \
		echo "$(SEQ_ROM) differs from the output of $(SEQ_ROM_GEN), run make seq-rom"; exit 1; }
	@touch $@

# LINT
lint: $(BUILD)/lint/seq_rom.ok $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILDS)))
$(BUILD)/lint/%.ok: rtl/filelists/%.f $(RTL_SRC)
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -f rtl/lint/waivers.f -f $< --top-module $*
	slang --quiet -Werror=default -f $< --top $*
	@touch $@

# ELABORATION
elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILDS)))
$(BUILD)/elab/%.ok: rtl/filelists/%.f $(RTL_SRC) syn/elab.tcl
	@mkdir -p $(dir $@)
	TMPDIR=/tmp TOP=$* FILELIST=$< yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl
	@touch $@

# TESTS
# Every simulator is built once with line, branch and cover-property counts. Each run writes its
# counts next to its log, and the coverage report runs ahead of the closing count, so a shortfall
# fails make test as well.
COV_MIN := 90
COV_WAIVERS := dv/coverage/waivers.vlt $(BUILD)/coverage/assertions.vlt
COV_VFLAGS := $(VFLAGS) --coverage-line --coverage-user $(abspath $(COV_WAIVERS))

# A bind to a module that a unit build lacks is ignored, so every build takes the unit points.
UNIT_COVER_POINTS := $(filter-out dv/coverage/dhk_cover_top.sv,$(wildcard dv/coverage/dhk_cover_*.sv))
TOP_COVER_POINTS := $(UNIT_COVER_POINTS) dv/coverage/dhk_cover_top.sv
# The fresh-draw rule of the gadgets rides along with the top-level binds
TOP_COVER_POINTS += $(wildcard dv/sva/*.sv)

# The top-level simulator and tests take longest, so they start first, the longest tests ahead in
# order of their CPU time. The case matrices of top_faults, top_stops, top_meet, top_kstop,
# top_kbstop, top_kfault and top_esstop run in parts, so that no part outlasts the long tests.
LONG_TESTS := top_share_pairs top_random top_random_b top_reset
SHARDED_TESTS := top_faults top_stops top_meet top_kstop top_kbstop top_kfault top_esstop
TOP_RUNS := $(addprefix top/,$(filter $(TOP_TESTS),$(LONG_TESTS))) \
	$(foreach part,0 1 2 3,top/top_faults+shard=$(part)/4) \
	$(foreach part,0 1 2 3 4 5 6 7,top/top_stops+shard=$(part)/8) \
	$(foreach part,0 1 2,top/top_meet+shard=$(part)/3) \
	$(foreach part,0 1 2 3,top/top_kstop+shard=$(part)/4) \
	$(foreach part,0 1,top/top_kbstop+shard=$(part)/2) \
	$(foreach part,0 1 2,top/top_kfault+shard=$(part)/3) \
	$(foreach part,0 1,top/top_esstop+shard=$(part)/2) \
	$(addprefix top/,$(filter-out $(SHARDED_TESTS) $(LONG_TESTS),$(TOP_TESTS)))
UNIT_RUNS := $(UNIT_TESTS) $(addprefix model/,$(MODEL_TESTS))
TEST_SIMS := $(BUILD)/top/sim $(UNIT_TESTS:%=$(BUILD)/unit/%/sim) $(MODEL_TESTS:%=$(BUILD)/model/%)
COV_TESTS := $(TOP_RUNS) $(UNIT_TESTS)

test: $(TEST_SIMS)
	dv/run_tests.sh --coverage $(COV_MIN) $(BUILD) $(TOP_RUNS) $(UNIT_RUNS)

TB_SRC := $(wildcard dv/common/*.h dv/top/*.h dv/top/*.cpp dv/model/*.h)
TOP_TB_SRC := dv/top/main.cpp $(wildcard dv/top/tests/*.cpp)

# TOP-LEVEL SIMULATOR
# The model of dhk_top is verilated once and compiled as a library, and every top-level test
# links against it, so a change to one test recompiles only that test. The library compiles
# through its own makefile within the job slots of this make. The testbench objects need only the
# model's headers, so they compile alongside it. Every signal is readable by name, because the
# tests recombine shares where they live inside the units. None is writable, which would make
# the model evaluate most of the design again on every input change.
TOP_MODEL := $(BUILD)/top/model
VERILATOR_INCLUDE := $(shell verilator --getenv VERILATOR_ROOT)/include
TOP_CXXFLAGS := $(CXXFLAGS) -DVM_COVERAGE=1 -I$(CURDIR)/dv/top -I$(TOP_MODEL) -I$(VERILATOR_INCLUDE) -I$(VERILATOR_INCLUDE)/vltstd
TOP_OBJS := $(addprefix $(BUILD)/top/obj/,$(addsuffix .o,$(basename $(notdir $(TOP_TB_SRC) $(MODEL_SRC)))))
TOP_OUTPUT_GROUPS := 8  # output groups of the model, for smaller compile units
vpath %.cpp dv/top dv/top/tests dv/model

$(TOP_MODEL)/Vdhk_top.mk: dv/top/public.vlt dv/top/boundary.vlt dv/top/forceable.vlt $(COV_WAIVERS) $(TOP_COVER_POINTS) $(RTL_SRC)
	@mkdir -p $(TOP_MODEL)
	verilator $(filter-out --exe --build,$(COV_VFLAGS)) --output-groups $(TOP_OUTPUT_GROUPS) \
		-f rtl/filelists/dhk_top.f $(TOP_COVER_POINTS) --top-module dhk_top dv/top/public.vlt dv/top/boundary.vlt dv/top/forceable.vlt \
		-Mdir $(TOP_MODEL) > $(TOP_MODEL)/build.log 2>&1 || { tail -40 $(TOP_MODEL)/build.log; exit 1; }

$(TOP_MODEL)/libVdhk_top.a: $(TOP_MODEL)/Vdhk_top.mk
	$(MAKE) -C $(TOP_MODEL) -f Vdhk_top.mk >> $(TOP_MODEL)/build.log 2>&1 || { tail -40 $(TOP_MODEL)/build.log; exit 1; }

$(BUILD)/top/obj/%.o: %.cpp $(TB_SRC) $(TOP_MODEL)/Vdhk_top.mk
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CXXFLAGS) -MMD -c -o $@ $<

$(BUILD)/top/sim: $(TOP_MODEL)/libVdhk_top.a $(TOP_OBJS)
	$(CXX) -o $@ $(TOP_OBJS) $(TOP_MODEL)/libVdhk_top.a $(TOP_MODEL)/libverilated.a -lcrypto -pthread -latomic

# A unit simulator is verilated and then compiled by its own makefile, in two steps, so that a
# mutant build can take the objects of this build whose inputs it has not changed. Every
# generated file is its own compile unit. The -j of VFLAGS would otherwise merge a large unit
# into two files that compile one after the other for many minutes. The model compiles at
# Verilator's own levels, as the top-level one does, with the construction code unoptimized.
# Under -O2 one construction file of mkeccak alone took over three minutes of CPU.
.SECONDEXPANSION:
$(BUILD)/unit/%/verilated.ok: dv/unit/%/files.f $(COV_WAIVERS) $(UNIT_COVER_POINTS) $$(wildcard dv/unit/$$*/*) \
		$(MODEL_SRC) $(TB_SRC) $(RTL_SRC) $(wildcard dv/formal/*.sv dv/formal/*.svh) | $(UNIT_AFTER)
	@mkdir -p $(dir $@)
	verilator $(filter-out --build,$(COV_VFLAGS)) --output-groups 0 -f dv/unit/$*/files.f $(UNIT_COVER_POINTS) \
		$(abspath $(wildcard dv/unit/$*/*.cpp) $(MODEL_SRC)) \
		-CFLAGS "$(CXX_COMMON)" -LDFLAGS -lcrypto -Mdir $(dir $@) -o sim > $(dir $@)build.log 2>&1 \
		|| { tail -40 $(dir $@)build.log; exit 1; }
	@touch $@

# SHARED UNIT OBJECTS
# Every unit simulator links the same Verilator runtime and reference model. They are compiled
# once, by the makefile of an empty model verilated with the same flags, and copied into each unit
# folder after its model is verilated, so that its own make finds them up to date. A mutant copy
# clears UNIT_SHARED_OK and takes these objects from the unit folders instead.
UNIT_SHARED := $(BUILD)/unit/shared
UNIT_SHARED_OK ?= $(UNIT_SHARED)/compiled.ok
UNIT_SHARED_OBJS := verilated verilated_cov verilated_covergroup verilated_threads $(basename $(notdir $(MODEL_SRC)))
UNIT_SHARED_FILES := $(foreach object,$(UNIT_SHARED_OBJS),$(UNIT_SHARED)/$(object).o $(UNIT_SHARED)/$(object).d)

$(UNIT_SHARED)/compiled.ok: $(MODEL_SRC) $(wildcard dv/model/*.h) | $(UNIT_AFTER)
	@mkdir -p $(dir $@)
	echo 'module dhk_shared; endmodule' > $(UNIT_SHARED)/dhk_shared.sv
	verilator $(filter-out --build,$(VFLAGS)) --coverage-line --coverage-user $(UNIT_SHARED)/dhk_shared.sv \
		$(abspath $(MODEL_SRC)) -CFLAGS "$(CXX_COMMON)" -Mdir $(UNIT_SHARED) > $(UNIT_SHARED)/build.log 2>&1 \
		|| { tail -40 $(UNIT_SHARED)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(UNIT_SHARED) -f Vdhk_shared.mk $(addsuffix .o,$(UNIT_SHARED_OBJS)) \
		>> $(UNIT_SHARED)/build.log 2>&1 || { tail -40 $(UNIT_SHARED)/build.log; exit 1; }
	@touch $@

$(BUILD)/unit/%/sim: $(BUILD)/unit/%/verilated.ok $(UNIT_SHARED_OK)
	$(if $(UNIT_SHARED_OK),cp $(UNIT_SHARED_FILES) $(dir $@))
	cd $(dir $@) && $(MAKE) --no-print-directory -f $$(ls V*_classes.mk | sed 's/_classes//') >> build.log 2>&1 \
		|| { tail -40 build.log; exit 1; }

# Tests that build on another unit's bench
$(BUILD)/unit/rng_reject/verilated.ok: dv/unit/rng/rng_bench.h
$(BUILD)/unit/xof_limit/verilated.ok: dv/unit/xof/tb_xof.cpp
$(BUILD)/unit/host_abort_sva/verilated.ok: dv/unit/host_sva/tb_host_sva.cpp

$(BUILD)/model/%: dv/model/%.cpp $(MODEL_SRC) dv/model/dhk_model.h
	@mkdir -p $(dir $@)
	g++ $(CXXFLAGS) -o $@ $< $(MODEL_SRC) -lcrypto

# FORMAL
RUN_FORMAL = dv/run_formal.sh $(BUILD) $(wildcard dv/formal/*.sby dv/formal/*.smt2)

formal:
	$(RUN_FORMAL)

# MUTANTS
# Each row takes the objects of this build that its mutation leaves unchanged.
RUN_MUTANTS = dv/mutants/run_mutants.sh $(BUILD)/mutants $(BUILD)
MUTANT_SIMS := $(BUILD)/top/sim $(UNIT_TESTS:%=$(BUILD)/unit/%/sim)

mutants: $(MUTANT_SIMS)
	$(RUN_MUTANTS)

# COVERAGE
# make test leaves the counts of every run in $(BUILD)/logs, and this target reports from them
# again. Counts are merged by source position, so a statement, a branch arm or a cover property
# counts as covered when any test reaches it in any instance.
coverage:
	dv/coverage/report.sh $(BUILD) $(COV_MIN) $(COV_TESTS)

# Code between `ifndef SYNTHESIS and its `endif holds the assertions and the logic that only they
# read. It is never synthesized, and its failure arms must never run, so it is left out.
$(BUILD)/coverage/assertions.vlt: $(RTL_SRC)
	@mkdir -p $(dir $@)
	@{ echo '`verilator_config'; awk '/^`ifndef SYNTHESIS/ { start = FNR } \
		start && /^`endif/ { printf "coverage_off -file \"%s\" -lines %d-%d\n", FILENAME, start, FNR; start = 0 }' \
		$(filter-out rtl/macros/%,$(filter %.sv,$(RTL_SRC))); } > $@

# SOAK
# Outside CI. Each line of the seed list names a random job-mix test and a seed, and SOAK_JOBS
# runs share the machine.
SOAK_SEEDS := dv/tests/cases/soak_seeds.txt
SOAK_JOBS ?= 3

soak: $(BUILD)/top/sim
	@mkdir -p $(BUILD)/soak
	@awk 'NF == 2' $(SOAK_SEEDS) | xargs -P $(SOAK_JOBS) -L 1 bash -c 'log=$(BUILD)/soak/$$0_$$1.log; \
		$(BUILD)/top/sim +test=$$0 +verilator+seed+$$1 +verilator+rand+reset+2 > $$log 2>&1; status=$$?; \
		[ $$status = 0 ] && [ "$$(tail -n 1 $$log)" = PASS ] && echo "PASS $$0 $$1" || echo "FAIL $$0 $$1 (log $$log)"' \
		| tee $(BUILD)/soak/verdicts.txt
	@awk '{ count[$$1]++ } END { printf "%d passed, %d failed\n", count["PASS"], count["FAIL"]; exit count["FAIL"] > 0 || NR == 0 }' \
		$(BUILD)/soak/verdicts.txt

# CONTINUOUS INTEGRATION
# The stages run side by side in one make, so each simulator is built once. A stage writes its
# output to a log in $(CI) and its exit status beside it, so a failing stage stops no other one
# and its output is kept whole. The logs are printed once every stage has ended, the tests last,
# so the test count still closes the output.
CI := $(BUILD)/ci
CI_STAGES := lint elab formal mutants test
ci_stage = mkdir -p $(CI); { $(1); } > $@ 2>&1; echo $$? > $(@:.log=.status)

# make starts its goals in order, so the stages with the longest chains come first. The unit
# simulators are verilated only once the top-level one is built, because that build and the
# top-level tests after it are the longest chain, and a unit build that holds the job slots
# would hold it back.
CI_ORDER := formal test mutants lint elab

ci:
	@rm -rf $(CI) && mkdir -p $(CI)
	-@$(MAKE) --no-print-directory -k UNIT_AFTER=$(BUILD)/top/sim \
		$(patsubst %,$(CI)/%.log,$(filter $(CI_STAGES),$(CI_ORDER)))
	@cd $(CI) && failed=; for stage in $(CI_STAGES); do \
		[ "$$(cat $$stage.status 2> /dev/null)" = 0 ] || failed="$$failed $$stage"; \
		[ $$stage = test ] || { echo "==> make $$stage"; cat $$stage.log 2> /dev/null; }; \
	done; \
	echo "==> stages failed:$${failed:- none}"; echo "==> make test"; \
	cat test.log 2> /dev/null || echo "make test did not run, because a build it needs failed"; \
	[ -z "$$failed" ]

# The proofs run on half the cores and the mutants on three quarters. A proof is stopped at a
# wall-clock time-out and a simulation is not, so the proofs run at a raised priority where the
# system allows it. Without it, a loaded machine stretched short proofs past their time-outs.
HALF_CORES := $(shell echo $$(( ($$(nproc) + 1) / 2 )))
MOST_CORES := $(shell echo $$(( ($$(nproc) * 3 + 3) / 4 )))

$(CI)/lint.log $(CI)/elab.log:
	@$(call ci_stage,$(MAKE) --no-print-directory $(basename $(@F)))
$(CI)/formal.log:
	@$(call ci_stage,FORMAL_JOBS=$(HALF_CORES) nice -n -5 $(RUN_FORMAL))
# The mutant rows take objects of the simulators of make test. The top-level rows are the
# longest, so the mutants start with the top-level simulator, and each unit row waits for its own.
$(CI)/mutants.log: $(BUILD)/top/sim
	@$(call ci_stage,MUTANT_JOBS=$(MOST_CORES) $(RUN_MUTANTS))
# The top-level tests start once their simulator is built, without waiting for the unit ones
$(CI)/top.runs: $(BUILD)/top/sim
	@mkdir -p $(CI); dv/run_tests.sh --run-only $(BUILD) $(TOP_RUNS); touch $@
$(CI)/unit.runs: $(filter-out $(BUILD)/top/sim,$(TEST_SIMS))
	@mkdir -p $(CI); dv/run_tests.sh --run-only $(BUILD) $(UNIT_RUNS); touch $@
$(CI)/test.log: $(CI)/top.runs $(CI)/unit.runs
	@$(call ci_stage,dv/run_tests.sh --report-only --coverage $(COV_MIN) $(BUILD) $(TOP_RUNS) $(UNIT_RUNS))

clean:
	rm -rf $(BUILD)

include syn/flow.mk
