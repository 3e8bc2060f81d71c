SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)
SRAM_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist

# crs_top or one of its units, by its module name
UNIT ?= crs_top

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES := $(addprefix $(PROJECT_DIR)/,$(shell python3 $(SYN_DIR)/unit_files.py $(PROJECT_DIR) $(UNIT)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE = $(SYN_DIR)/crs.sdc

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100
export USE_FILL = 1

# the macro settings apply only where the netlist instantiates the macro
SRAM_COUNT := $(if $(SYNTH_NETLIST_FILES),$(shell cat $(SYNTH_NETLIST_FILES) | grep -c '^ *$(SRAM_MACRO) '),1)

ifneq ($(SRAM_COUNT),0)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(SRAM_MACRO).lef
# the platform's copies of the macro Liberty give A_DOUT a max_capacitance of 6.4e-14 pF, so the
# kit's own files are read
PDK_ROOT ?= /opt/pdk
SRAM_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(PLATFORM_DIR)/gds/$(SRAM_MACRO).gds

# macros of 784 x 627 um set the die, so the utilization is low
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 40 40
export PDN_TCL = $(SYN_DIR)/pdn.tcl
else
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.65
endif

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_figures.tcl
