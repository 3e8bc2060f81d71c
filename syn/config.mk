SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)
SRAM_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist

export DESIGN_NAME = crs_top
export DESIGN_NICKNAME = crs_top
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's://.*::' -e '/^+/d' $(PROJECT_DIR)/rtl/crs_top.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE = $(SYN_DIR)/crs_top.sdc

export CORNERS = slow fast
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(SRAM_MACRO).lef
# the platform's copies of the macro Liberty give A_DOUT a max_capacitance of 6.4e-14 pF, so the
# kit's own files are read
PDK_ROOT ?= /opt/pdk
SRAM_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_LIB_DIR)/$(SRAM_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(PLATFORM_DIR)/gds/$(SRAM_MACRO).gds

# sixteen macros of 784 x 627 um set the die, so the utilization is low
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 40 40
export PDN_TCL = $(SYN_DIR)/pdn.tcl

export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100
export USE_FILL = 1
