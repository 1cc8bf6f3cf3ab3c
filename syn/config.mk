SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# RUN SELECTION
# UNIT is the top module, BUILD is 100g or 4x25g, and SIZE small takes the
# configurations with buffer and state memories at 1/16 size.
UNIT ?= flt_axi
BUILD ?= 100g
SIZE ?= full

# FILE LISTS
UNIT_FILES_flt_rx_parse  = rtl/rx/flt_rx_parse.f
UNIT_FILES_flt_bufmgr    = rtl/buf/flt_bufmgr.f
UNIT_FILES_flt_lookup    = rtl/lookup/flt_lookup.f
UNIT_FILES_flt_conn      = rtl/buf/flt_bufmgr_ext_pkg.sv rtl/tso/flt_tso_pkg.sv rtl/conn/flt_conn.f
UNIT_FILES_flt_ackgen    = rtl/tx/flt_ackgen.f
UNIT_FILES_flt_egress    = rtl/tx/flt_egress.f
UNIT_FILES_flt_axi       = rtl/axi/flt_axi.f
UNIT_FILES_flt_ctrl_regs = rtl/top/flt_ctrl.f
UNIT_FILES_flt_ctrl_cmd  = rtl/tso/flt_tso_pkg.sv rtl/top/flt_ctrl.f
UNIT_FILES_flt_place     = rtl/place/flt_place.f
UNIT_FILES_flt_ooo       = rtl/ooo/flt_ooo.f
UNIT_FILES_flt_frag      = rtl/frag/flt_frag.f
UNIT_FILES_flt_tso       = rtl/tso/flt_tso.f
UNIT_FILES_flt_tso_retx  = rtl/tso/flt_tso.f
UNIT_FILES_flt_rtx       = rtl/rtx/flt_rtx.f
UNIT_FILES_flt_sched     = rtl/rtx/flt_rtx_pkg.sv rtl/tso/flt_tso_pkg.sv rtl/sched/flt_sched.f
UNIT_FILES_flt_toe       = rtl/flt_toe.f

ifeq ($(UNIT_FILES_$(UNIT)),)
  $(error UNIT $(UNIT) has no file list in syn/config.mk)
endif

# INSTANCE PARAMETERS
include $(SYN_DIR)/units.mk

# TOP LEVEL
# The flt_toe run takes the glue and the modules under no unit top. The unit
# tops are emptied there, because each has its own run. The flow's own
# SYNTH_BLACKBOXES is not used, because slang refuses a black box with type
# parameters and OpenROAD wants a LEF view of each box.
ifeq ($(UNIT),flt_toe)
  export UNIT_BOXES = $(filter-out flt_toe flt_tso_retx,$(patsubst UNIT_FILES_%,%,$(filter UNIT_FILES_%,$(.VARIABLES))))
  export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/unit_boxes.tcl
endif

# CONFIGURATION STRUCT
CFG_100g_full   = flt_pkg::CFG_100G
CFG_4x25g_full  = flt_pkg::CFG_4X25G
CFG_100g_small  = flt_pkg::CFG_100G_SMALL
CFG_4x25g_small = flt_pkg::CFG_4X25G_SMALL

ifeq ($(CFG_$(BUILD)_$(SIZE)),)
  $(error BUILD $(BUILD) with SIZE $(SIZE) is not a configuration)
endif

# DESIGN
export PLATFORM         = asap7
export DESIGN_NAME      = $(or $(UNIT_TOP_$(UNIT)),$(UNIT))
export DESIGN_NICKNAME  = $(UNIT)_$(BUILD)_$(SIZE)
# A file list may name another with -f, a unit may add single files ahead of
# its list, and a file named twice is read once
FILE_LIST_EXPAND = expand() { while read -r word path; do \
    if [ "$$word" = -f ]; then expand <"$$path"; elif [ -n "$$word" ]; then echo "$$word"; fi; \
  done; }; for list in $(1); do \
    case "$$list" in *.f) expand <"$$list" ;; *) echo "$$list" ;; esac; \
  done | awk '!seen[$$0]++'
export VERILOG_FILES    = $(addprefix $(REPO_DIR)/,$(shell cd $(REPO_DIR) && \
  $(call FILE_LIST_EXPAND,rtl/common.f $(UNIT_FILES_$(UNIT)))))
export VERILOG_TOP_PARAMS = CFG $(CFG_$(BUILD)_$(SIZE)) $(UNIT_PARAMS_$(UNIT))
export VERILOG_DEFINES  = -D FLT_SYNTH_MACROS
export SDC_FILE         = $(SYN_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Two arrays outside the RAM wrappers pass the flow's memory check only with a
# higher limit for their unit. The request queue of flt_ackgen is a 16 x 392
# register array, which is mapped to flops. The CRC-32C shift matrices of
# flt_place_move_digest are constant, and Yosys turns their 32-way selects into
# 32 x 1024 ROMs, which are mapped back to logic.
ifeq ($(UNIT),flt_ackgen)
  export SYNTH_MEMORY_MAX_BITS = 6272
endif
ifeq ($(UNIT),flt_place)
  export SYNTH_MEMORY_MAX_BITS = 32768
endif

# MEMORY MACROS
# The RAM wrappers choose among these by tile count.
FAKERAMS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
           fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
           fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach ram,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lef/$(ram).lef)
export ADDITIONAL_LIBS  = $(foreach ram,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
export PRE_CTS_TCL          = $(SYN_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/repair.tcl

# PINS
# Unit ports run to several thousand bits, so pins take two layers each way.
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
