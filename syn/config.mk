PV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = pv_vpu_a

# Units timed alone also see the flat-port wrappers of units with interface
# ports.
export VERILOG_FILES = $(addprefix $(PV_ROOT)/,$(shell cat $(PV_ROOT)/rtl/pv_vpu_a.f)) \
                       $(if $(filter pv_vpu_a,$(DESIGN_NAME)),,$(wildcard $(PV_ROOT)/syn/wrap/*.sv))

include $(PV_ROOT)/syn/flow.mk
