REPO      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
# A BUILD_DIR exported by the top-level Makefile is shared, so we take a folder in it.
OUT       ?= $(if $(BUILD_DIR),$(BUILD_DIR)/issue,$(abspath $(REPO)/../build/issue))
SEEDS     ?= 1 2 3
RANDOM    ?= 6000

# Sources are named from the repository root and verilated from there, so
# that the generated C++ of two copies of the tree is the same and the object
# cache serves a mutated copy.
RTL := rtl/pkg/pv_pkg.sv \
       rtl/issue/pv_issue_pkg.sv \
       rtl/if/pv_dispatch_if.sv \
       rtl/if/pv_issue_ctl_if.sv \
       rtl/if/pv_csr_if.sv \
       rtl/issue/pv_issue_decode.sv \
       rtl/issue/pv_issue_legal.sv \
       rtl/issue/pv_issue_csr.sv \
       rtl/issue/pv_issue.sv
TB  := dv/checkers/pv_issue_chk.sv \
       dv/unit/issue/pv_issue_ref_pkg.sv \
       dv/unit/issue/tb_pv_issue.sv
DEPS := $(addprefix $(REPO)/,$(RTL) $(TB))

# The testbench is compiled without lint; the RTL is linted with the design.
VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_pv_issue -CFLAGS -O1

.PHONY: all test test-e build clean

all: test

# One model with the units of this build and one with every unit present.
$(OUT)/present/Vtb_pv_issue: $(DEPS)
	cd $(REPO) && verilator $(VFLAGS) -GALL_UNITS=0 -GRANDOM_COUNT=$(RANDOM) --Mdir $(OUT)/present $(RTL) $(TB) > $(OUT)/build_present.log 2>&1 || (cat $(OUT)/build_present.log; exit 1)

$(OUT)/all/Vtb_pv_issue: $(DEPS)
	cd $(REPO) && verilator $(VFLAGS) -GALL_UNITS=1 -GRANDOM_COUNT=$(RANDOM) --Mdir $(OUT)/all $(RTL) $(TB) > $(OUT)/build_all.log 2>&1 || (cat $(OUT)/build_all.log; exit 1)

# PV-E decode (ELEN 32, FP32 only) with every unit present.
$(OUT)/e_all/Vtb_pv_issue: $(DEPS)
	cd $(REPO) && verilator $(VFLAGS) +define+PV_BUILD_E -GALL_UNITS=1 -GRANDOM_COUNT=$(RANDOM) --Mdir $(OUT)/e_all $(RTL) $(TB) > $(OUT)/build_e_all.log 2>&1 || (cat $(OUT)/build_e_all.log; exit 1)

build: | $(OUT)
	$(MAKE) $(OUT)/present/Vtb_pv_issue $(OUT)/all/Vtb_pv_issue

$(OUT):
	mkdir -p $@

test: build
	@status=0; \
	for variant in present all; do \
	  for seed in $(SEEDS); do \
	    log=$(OUT)/run_$${variant}_$${seed}.log; \
	    $(OUT)/$${variant}/Vtb_pv_issue +seed=$${seed} > $$log 2>&1; \
	    grep -E '^(PASS|FAIL)' $$log || echo "FAIL $$variant seed $$seed: no verdict"; \
	    grep -q '^PASS' $$log && ! grep -q -E 'ERROR|Assertion failed|%Error' $$log || status=1; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS issue unit tests"; else echo "FAIL issue unit tests"; fi; \
	exit $$status

test-e: | $(OUT)
	$(MAKE) $(OUT)/e_all/Vtb_pv_issue
	@log=$(OUT)/run_e_all.log; \
	$(OUT)/e_all/Vtb_pv_issue +seed=1 > $$log 2>&1; \
	grep -E '^(PASS|FAIL)' $$log || echo "FAIL e_all: no verdict"; \
	grep -q '^PASS' $$log && ! grep -q -E 'ERROR|Assertion failed|%Error' $$log

clean:
	rm -rf $(OUT)
