PV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME   = pv_vpu_e
export VERILOG_FILES = $(addprefix $(PV_ROOT)/,$(shell cat $(PV_ROOT)/rtl/pv_vpu_e.f))

include $(PV_ROOT)/syn/flow.mk

export VERILOG_DEFINES += -D PV_BUILD_E
