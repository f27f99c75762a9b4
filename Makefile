# Pilcomayo-VPU build, lint, test and model targets.

BUILD_DIR ?= $(CURDIR)/build
export BUILD_DIR

FLIST_A := rtl/pv_vpu_a.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

UNIT_TESTS := issue seq commit vrf alu fpu lsu

.PHONY: all setup lint lint-a elab elab-a test test-unit test-spike test-top test-directed \
	test-long proof-int spike-long model mutants clean $(addprefix test-,$(UNIT_TESTS))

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

# MUTANTS
mutants:
	dv/mutants/run.sh

# MODEL CHECKING (outside CI)
model:
	dv/murphi/run.sh

clean:
	rm -rf $(BUILD_DIR)
