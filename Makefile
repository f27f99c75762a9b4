# Pilcomayo-VPU build, lint, test and model targets.

BUILD_DIR ?= $(CURDIR)/build
export BUILD_DIR

# PARALLEL RUNS
# Lists and mutants take their slots from make's jobserver, up to JOBS each.
ifeq ($(CI),true)
JOBS ?= $(shell nproc)
endif
JOBS ?= 2
export JOBS

# Every top-level list runs on a harness with coverage counters, so make
# coverage needs no second build. COVERAGE=0 builds the harnesses without them.
COVERAGE ?= 1
export COVERAGE

# Verilated C++ is compiled through ccache when it is installed, so that
# mutated copies reuse the object files their mutation leaves unchanged.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD_DIR)/ccache
endif

FLIST_A := rtl/pv_vpu_a.f
FLIST_E := rtl/pv_vpu_e.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Longest first, so that the unit runs that take several builds in a row start early
UNIT_TESTS := seq mul alu perm fpu vrf commit lsu issue tcm range ldbuf
TOP_UNIT_LISTS := imdct mem_indexed mem_segment mem_fof mem_masked fp mem_mask perm mul
TOP_E_LISTS := e_directed e_short e_soak e_fp e_units e_mem_fof e_mem_mask e_mem_masked e_mem_segment e_mem_indexed

.PHONY: all setup lint lint-a lint-e elab elab-a elab-e test test-unit test-spike test-imdct test-top test-directed \
	test-long proof-int proof-traps spike-long model mutants clean $(addprefix test-,$(UNIT_TESTS)) \
	synth synth-e synth-netlist synth-timing synth-unit coverage coverage-a coverage-e regress
.PHONY: lint-header harness harness-e test-soak test-units test-top-e test-spike-e \
	$(addprefix test-top-,$(TOP_UNIT_LISTS) $(TOP_E_LISTS))

all: lint test elab

# TOOLS FOR THE PROGRAM FLOW
setup:
	dv/spike/setup.sh

# LINT
lint: lint-a lint-e lint-header

lint-a:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(FLIST_A) --top-module pv_vpu_a
	$(SLANG) --quiet -f $(FLIST_A) --top pv_vpu_a

lint-e:
	$(VERILATOR) --lint-only -Wall +define+PV_BUILD_E rtl/lint.vlt -f $(FLIST_E) --top-module pv_vpu_e
	$(SLANG) --quiet -D PV_BUILD_E -f $(FLIST_E) --top pv_vpu_e

# The register header is only read by software, so it is compiled here.
lint-header:
	cc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c include/pv_vpu_regs.h

# ELABORATION
elab: elab-a elab-e

elab-a:
	mkdir -p $(BUILD_DIR)/elab
	TOP=pv_vpu_a FLIST=$(FLIST_A) DEFINES="" REPORT=$(BUILD_DIR)/elab/check_a.log \
		$(YOSYS) -q -c syn/elab.tcl

elab-e:
	mkdir -p $(BUILD_DIR)/elab
	TOP=pv_vpu_e FLIST=$(FLIST_E) DEFINES="-D PV_BUILD_E" REPORT=$(BUILD_DIR)/elab/check_e.log \
		$(YOSYS) -q -c syn/elab.tcl

# TESTS
# The two harnesses come first, and the PV-A lists, longest first, follow
# them. Make dispatches the goals in order and comes back to a target whose
# prerequisite is still being built only after it has started every other
# goal, so the PV-A lists in make test do not wait for the harness target.
# run_top.sh holds them at its build lock until the harness exists, and they
# start ahead of the unit tests, the mutants and the proofs, which fill the
# job slots left over.
test: harness harness-e test-directed test-units test-soak test-top test-top-e test-unit \
	test-spike test-imdct

test-unit: $(addprefix test-,$(UNIT_TESTS))

# The testbenches compile their hot code at -O1 in place of Verilator's -Os,
# which builds no faster and ran the load-store tests four times slower. An
# OPT_FAST given to make, as the mutants give it, is passed on instead.
UNIT_OPT_FAST := $(or $(OPT_FAST),-O1)

$(addprefix test-,$(UNIT_TESTS)): test-%:
	MAKEFLAGS="$$MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST)" dv/unit/$*/run.sh

# The short list and the lists of the instruction groups, model against Spike
SPIKE_LISTS := short fp mul perm memforms

test-spike:
	dv/spike/run.sh $(foreach list,$(SPIKE_LISTS),dv/spike/$(list).list)

# Each harness is built once per build folder and shared by every list.
harness:
	dv/run_top.sh build

harness-e:
	PV_BUILD=e dv/run_top.sh build

test-long proof-int: harness

test-top:
	dv/run_top.sh short

# Random and directed programs of the units, RTL against the model. Each list
# is a target of its own, so that the lists run side by side.
test-units: $(addprefix test-top-,$(TOP_UNIT_LISTS))

$(addprefix test-top-,$(TOP_UNIT_LISTS)): test-top-%:
	dv/run_top.sh dv/tests/cases/top_$*.list

test-directed:
	dv/run_top.sh dv/tests/cases/top_directed.list

# PV-E: the model against Spike at Zve32f and VLEN 256, and the RTL against
# the model. Spike results go to a folder of their own, because the PV-A flow
# names its generated programs the same way.
test-top-e: test-spike-e $(addprefix test-top-,$(TOP_E_LISTS))

test-spike-e:
	PV_BUILD=e BUILD_DIR=$(BUILD_DIR)/spike_e dv/spike/run.sh dv/tests/cases/top_e_spike.list \
		dv/spike/memforms_e.list

$(addprefix test-top-,$(TOP_E_LISTS)): test-top-%: harness-e
	PV_BUILD=e dv/run_top.sh dv/tests/cases/top_$*.list

# IMDCT programs held to the RMS limit on Spike and on the reference model
test-imdct:
	dv/imdct/run.sh

test-long:
	dv/run_top.sh long

# Random programs with one register-file bit flipped every 2,000 cycles
test-soak:
	dv/run_top.sh dv/tests/cases/top_soak.list

# Random integer programs: the model against Spike, then the RTL against the model
proof-int:
	dv/spike/run.sh dv/spike/int.list
	dv/run_top.sh dv/tests/cases/top_int.list

# Random indexed, segment, fault-only-first and mask accesses with faults,
# bus errors and interrupts at random elements, RTL against the model, and
# the formal proofs, among them chaining order and store release
proof-traps: harness formal
	dv/run_top.sh dv/tests/cases/top_memforms.list

spike-long:
	dv/spike/run.sh dv/spike/long.list

# COVERAGE
# Line and branch figures of each build and the cover points of the bound
# checkers, over every top-level list of make test.
COVERAGE_REPORT = python3 dv/coverage/report.py --repo . --exclusions dv/coverage/exclusions.tsv \
	--known dv/coverage/known.tsv
COVERAGE_A := $(addprefix $(BUILD_DIR)/top/,top_short top_directed top_soak $(addprefix top_,$(TOP_UNIT_LISTS)))
COVERAGE_E := $(addprefix $(BUILD_DIR)/top_e/,$(addprefix top_,$(TOP_E_LISTS)))

coverage: coverage-a coverage-e

coverage-a: test-top test-directed test-soak test-units
	$(COVERAGE_REPORT) --build a --missed $(BUILD_DIR)/coverage_a.missed $(COVERAGE_A)

coverage-e: $(addprefix test-top-,$(TOP_E_LISTS))
	$(COVERAGE_REPORT) --build e --missed $(BUILD_DIR)/coverage_e.missed $(COVERAGE_E)

# RELEASE REGRESSION
# make test with the list lines marked regress, which CI leaves out because
# other lines cover the same ground.
regress:
	$(MAKE) REGRESS=1 test

# SYNTHESIS
# The stock flow's synthesis of one build at the slow corner, then timing and
# cell counts per unit from its netlist. SYNTH_BUILD selects PV-A (a) or PV-E
# (e), and make synth-e is make synth with SYNTH_BUILD=e.
SYNTH_BUILD ?= a
SYNTH_TOP = pv_vpu_$(SYNTH_BUILD)
SYNTH_CONFIG_a := config.mk
SYNTH_CONFIG_e := config_e.mk
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/$(SYNTH_CONFIG_$(SYNTH_BUILD)) WORK_HOME=$(SYNTH_DIR) NUM_CORES=3

synth: synth-timing
	python3 syn/read_reports.py $(SYNTH_DIR) $(SYNTH_TOP)

synth-e:
	$(MAKE) --no-print-directory synth SYNTH_BUILD=e

synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYNTH_CONFIG_$(SYNTH_BUILD))" || { echo "SYNTH_BUILD is a or e"; exit 1; }
	$(SYNTH_FLOW) synth

# The flow's run target does not pass on a script failure, so stale reports
# are removed first and the report reader finds them missing.
synth-timing: synth-netlist
	rm -f $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base/pv_*.rpt
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=pv_timing

# One module with flat ports through the same flow, alone, with every port
# taken as registered (syn/unit.sdc). The lanes and other large blocks stay
# whole as in make synth, because a whole FPU flattened into one ABC run did
# not finish. Outside CI.
SYNTH_UNIT_DIR = $(BUILD_DIR)/synth_unit/$(UNIT)
SYNTH_UNIT_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_UNIT_DIR) NUM_CORES=2 \
	DESIGN_NAME=$(UNIT) SDC_FILE=$(CURDIR)/syn/unit.sdc

synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" || { echo "UNIT is not set (a module with flat ports)"; exit 1; }
	$(SYNTH_UNIT_FLOW) synth
	rm -f $(SYNTH_UNIT_DIR)/reports/asap7/$(UNIT)/base/pv_*.rpt
	$(SYNTH_UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=pv_timing
	python3 syn/read_reports.py $(SYNTH_UNIT_DIR) $(UNIT)

# MUTANTS
mutants:
	dv/mutants/run.sh

# FORMAL
# SymbiYosys proofs at the VLEN 128 formal build
.PHONY: formal
formal:
	dv/formal/run.sh

# MODEL CHECKING (outside CI)
model:
	dv/murphi/run.sh

clean:
	rm -rf $(BUILD_DIR)
