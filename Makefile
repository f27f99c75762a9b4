# Pilcomayo-VPU build, lint, test and model targets.

BUILD_DIR ?= $(CURDIR)/build
export BUILD_DIR

FLIST_A := rtl/pv_vpu_a.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

UNIT_TESTS := issue seq commit vrf alu lsu

.PHONY: all setup lint lint-a elab elab-a test test-unit test-spike test-top test-directed \
	test-long proof-int spike-long model mutants clean $(addprefix test-,$(UNIT_TESTS)) \
	synth synth-netlist synth-timing

all: lint test elab

# TOOLS FOR THE PROGRAM FLOW
setup:
	dv/spike/setup.sh

# LINT
lint: lint-a

lint-a:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(FLIST_A) --top-module pv_vpu_a
	$(SLANG) --quiet -f $(FLIST_A) --top pv_vpu_a

# ELABORATION
elab: elab-a

elab-a:
	mkdir -p $(BUILD_DIR)/elab
	TOP=pv_vpu_a FLIST=$(FLIST_A) DEFINES="" REPORT=$(BUILD_DIR)/elab/check_a.log \
		$(YOSYS) -q -c syn/elab.tcl

# TESTS
test: test-unit test-spike test-top test-directed

test-unit: $(addprefix test-,$(UNIT_TESTS))

$(addprefix test-,$(UNIT_TESTS)): test-%:
	dv/unit/$*/run.sh

test-spike:
	dv/spike/run.sh dv/spike/short.list

test-top:
	dv/run_top.sh short

test-directed:
	dv/run_top.sh dv/tests/cases/top_directed.list

test-long:
	dv/run_top.sh long

# Random integer programs: the model against Spike, then the RTL against the model
proof-int:
	dv/spike/run.sh dv/spike/int.list
	dv/run_top.sh dv/tests/cases/top_int.list

spike-long:
	dv/spike/run.sh dv/spike/long.list

# SYNTHESIS
# The stock flow's synthesis of PV-A at the slow corner, then timing and cell
# counts per unit from its netlist.
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) NUM_CORES=4

synth: synth-timing
	python3 syn/read_reports.py $(SYNTH_DIR)

synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) synth

# The flow's run target does not pass on a script failure, so stale reports
# are removed first and the report reader finds them missing.
synth-timing: synth-netlist
	rm -f $(SYNTH_DIR)/reports/asap7/pv_vpu_a/base/pv_*.rpt
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=pv_timing

# MUTANTS
mutants:
	dv/mutants/run.sh

# MODEL CHECKING (outside CI)
model:
	dv/murphi/run.sh

clean:
	rm -rf $(BUILD_DIR)
