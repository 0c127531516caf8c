# OpenROAD flow settings: one unit of the Bring-up configuration (make pnr, unit by unit).
# UNIT names the unit and UNIT_DIR its build folder, where syn/pnr_units.py list wrote unit.mk:
# the unit's module (UNIT_MODULE) and its parameters as the Bring-up elaboration gives them
# (VERILOG_TOP_PARAMS, sized literals). Every other setting is the whole block's
# (syn/config_bringup.mk) but the constraints, syn/constraints_unit.sdc, which serve every unit.
ifeq ($(strip $(UNIT)),)
$(error config_unit.mk: no UNIT)
endif
ifeq ($(wildcard $(UNIT_DIR)/unit.mk),)
$(error config_unit.mk: no $(UNIT_DIR)/unit.mk (run syn/pnr_units.py list))
endif
include $(UNIT_DIR)/unit.mk
# Written by syn/pnr_units.py run after synthesis: the core utilization of a unit whose pins need
# a longer die perimeter than 40 % gives (absent before synthesis)
-include $(UNIT_DIR)/layout.mk

export DESIGN_NAME     = $(UNIT_MODULE)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM        = asap7
export VERILOG_FILES   = $(shell sed -e '/^+incdir/d' -e 's|^-f .*||' \
                           $(PROJECT_ROOT)/rtl/arp_pmu.f | sed 's|^|$(PROJECT_ROOT)/|')
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/common
export SDC_FILE        = $(PROJECT_ROOT)/syn/constraints_unit.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS      = -noabc
export ADDER_MAP_FILE  =
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# RAM macros: the trace buffer's fakeram7_128x64, as in the whole block (a black box with its
# Liberty timing in synthesis, placed and routed from its LEF); no other unit instantiates it
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = $(or $(UNIT_CORE_UTILIZATION),40)
export PLACE_DENSITY   = 0.55
# As the whole block's layout: hold repair aims 20 ps above zero (a margin for the parasitics of
# detailed routing), and the flow's per-stage metric reports are skipped (the final timing is
# syn/sta_final.tcl's).
export HOLD_SLACK_MARGIN   = 20
export SKIP_REPORT_METRICS = 1
