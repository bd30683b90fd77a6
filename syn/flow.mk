# LAYOUT FLOW
ORFS_DIR     = $(abspath $(BUILD))/orfs
ORFS_RESULTS = $(ORFS_DIR)/results/asap7/$(DESIGN)/base
ORFS_REPORTS = $(ORFS_DIR)/reports/asap7/$(DESIGN)/base
ORFS_CORES  ?= 2
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	DESIGN=$(DESIGN) WORK_HOME=$(ORFS_DIR) NUM_CORES=$(ORFS_CORES)
NEED_DESIGN = @test -n "$(DESIGN)" || { echo "DESIGN must name a block, for example DESIGN=dhk_poly"; exit 1; }

.PHONY: synth pnr netlist-check
synth:
	$(NEED_DESIGN)
	$(ORFS) synth
	DHK_PRE_PLACE=1 $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=dhk_synth_timing
	set -o pipefail; python3 syn/synth_report.py $(DESIGN) $(ORFS_RESULTS) $(ORFS_REPORTS) | tee $(ORFS_REPORTS)/dhk_synth_summary.txt

pnr:
	$(NEED_DESIGN)
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=dhk_pnr_check

# The check reads the netlist of make synth when there is one, else it synthesizes the
# block with Yosys alone.
netlist-check:
	$(NEED_DESIGN)
	@mkdir -p $(BUILD)/netlist
	TMPDIR=/tmp TOP=$(DESIGN) FILELIST=rtl/filelists/$(or $(FILELIST),$(DESIGN)).f \
		NETLIST=$(wildcard $(ORFS_RESULTS)/1_2_yosys.v) \
		yosys -q -l $(BUILD)/netlist/$(DESIGN).log -c syn/netlist_check.tcl

# GATE-LEVEL RESET
# The synthesized netlist from X in Icarus with the platform's cell models. GATE_NETLIST
# can name another netlist of the same block, for example 6_final.v after make pnr.
GATE_NETLIST ?= $(ORFS_RESULTS)/1_2_yosys.v

.PHONY: gate-reset
gate-reset:
	$(NEED_DESIGN)
	$(if $(filter $(ORFS_RESULTS)/1_2_yosys.v,$(GATE_NETLIST)),$(ORFS) synth)
	python3 syn/gate_reset.py $(DESIGN) $(GATE_NETLIST) $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
		$(BUILD)/gate/$(DESIGN)
