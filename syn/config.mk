export PLATFORM = asap7

ICU_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ICU_RTL_DIR := $(abspath $(ICU_SYN_DIR)/../rtl)

# syn/run.sh sets the unit, the build, the parameters, and for the design mode the variant, the black
# boxes of the top and the unit netlists linked under it
ICU_UNIT ?= icu_top
ICU_BUILD ?= small
ICU_VARIANT ?= $(ICU_BUILD)
ifeq ($(strip $(ICU_TOP_PARAMS)),)
  $(error ICU_TOP_PARAMS is not set, run the flow through syn/run.sh)
endif

export DESIGN_NAME = $(ICU_UNIT)
export DESIGN_NICKNAME = $(ICU_UNIT)
export FLOW_VARIANT = $(ICU_VARIANT)
export VERILOG_TOP_PARAMS = $(ICU_TOP_PARAMS)

# The block reads the build's file list, and a unit finds its submodules in rtl/.
# The RAM wrappers map to macros in place of the behavioural models.
ICU_RAM_MODELS = icu_ram_sp.v icu_ram_1r1w.v
ICU_RAM_MACROS = $(ICU_SYN_DIR)/icu_ram_sp_asap7.v $(ICU_SYN_DIR)/icu_ram_1r1w_asap7.v
ifeq ($(ICU_UNIT),icu_top)
  export VERILOG_FILES = $(addprefix $(ICU_RTL_DIR)/, \
      $(filter-out $(ICU_RAM_MODELS),$(filter %.v,$(shell cat $(ICU_RTL_DIR)/icu_$(ICU_BUILD).f)))) \
      $(ICU_RAM_MACROS)
else
  export VERILOG_FILES = $(ICU_RTL_DIR)/$(ICU_UNIT).v $(ICU_RAM_MACROS)
  export SYNTH_SLANG_ARGS = -y $(ICU_RTL_DIR) --libext .v
endif
export VERILOG_INCLUDE_DIRS = $(ICU_RTL_DIR)
export SDC_FILE = $(ICU_SYN_DIR)/constraint.sdc
# the flow reads a copy of the SDC, which finds the budgets through this
export ICU_PORT_BUDGETS = $(ICU_SYN_DIR)/port_budgets.tcl
export SYNTH_BLACKBOXES = $(ICU_BLACKBOXES)
export SYNTH_NETLIST_FILES = $(ICU_NETLISTS)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ABC maps with the flow's area script. The speed script took 2 h 20 min on the small decoder front end
# alone and did not finish the large one, where the area script takes under half an hour.
export ABC_AREA ?= 1

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# RAM macros of the platform
ICU_MACROS = \
    fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
    fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 \
    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ICU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ICU_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# fakeram_512x8 is narrower than the platform's M5 stripe pitch, so it gets stripes of its own
ifeq ($(ICU_UNIT),icu_tree_writer)
  export PDN_TCL = $(ICU_SYN_DIR)/pdn_asap7.tcl

  # Rows start 2.3 um from the macros, not 2 um. At 2 um the row above one line of fakeram_512x8 began with
  # its VDD rail on the very end of the core's M5 stripes, where no via to M5 fits, and had no supply
  # (PSM-0069).
  export MACRO_ROWS_HALO_Y = 2.3

  # The tool's macro clusters of four clock pins up to 84 um across made the child tables' clock 230 ps
  # later than the registers at BC, and their read and write enables missed hold by 55 ps after route.
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
      -macro_clustering_max_diameter 15
endif

# Hold is repaired to 20 ps (the platform's unit) rather than to zero. With repair to zero, input paths of the
# coefficient store and the job queue that met BC hold after repair missed it by 8.8 and 2.9 ps once detailed
# route had changed the wires, and the write DMA, the encoder lane and the forward column engine missed it by 2.8
# to 17.1 ps after route.
export HOLD_SLACK_MARGIN = 20

# port delays follow the unit's own clock tree from clock tree synthesis on
export PRE_CTS_TCL = $(ICU_SYN_DIR)/cts_ports.tcl

# hold repair of the many short input paths after clock tree synthesis needs more than 20% buffers
ifneq ($(filter $(ICU_UNIT),icu_tree_writer icu_write_dma),)
  export ICU_HOLD_BUFFER_PERCENT = 50
endif

# Both stores are almost all RAM macros, whose inputs come straight from the ports. The macros sit in rows
# around clock channels, so that a short tree reaches their clock pins, and the clock tree drives at most
# two macro clock pins (25 fF each) from a buffer within 15 um. The tool's own macro clusters of four
# pins up to 333 um across gave leaf nets of 1.1 ns and a tree of 2.5 to 3.0 ns on the coefficient store.
ifneq ($(filter $(ICU_UNIT),icu_coef_store icu_recon_store),)
  export CORE_UTILIZATION :=
  export MACRO_PLACEMENT_TCL = $(ICU_SYN_DIR)/macro_rows.tcl
  export ICU_MACRO_BACK_GAP = 1.22
  export ICU_MACRO_ROW_GAP = 2.16
  export ICU_MACRO_CHANNEL = 10.8
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -distance_between_buffers 60 \
      -sink_clustering_size 10 -sink_clustering_max_diameter 30 \
      -macro_clustering_size 2 -macro_clustering_max_diameter 15
endif

# 24 coefficient macros (fakeram7_2048x39) and 64 maximum-plane macros (fakeram_512x8) around one
# channel. Every narrow macro and every pin gap between coefficient macros lies on the 5.4 um pitch of the
# core grid's stripes so that it reaches power, and no cell row crosses the gap between the two kinds.
ifeq ($(ICU_UNIT),icu_coef_store)
  export DIE_AREA = 0 0 304 446
  export CORE_AREA = 2 2 302 444
  export ICU_MACRO_ROWS = up:fakeram7_2048x39:12 up:fakeram_512x8:32 | down:fakeram_512x8:32 down:fakeram7_2048x39:12
  export ICU_MACRO_PIN_GAP = 6.62
  export ICU_MACRO_GAP_STRIPES = 1
  export ICU_MACRO_GAP_ROWS = 0
endif

# 260 register files (fakeregfile_128x64) in eight rows around four channels
ifeq ($(ICU_UNIT),icu_recon_store)
  export DIE_AREA = 0 0 448 332
  export CORE_AREA = 2 2 446 330
  export ICU_MACRO_ROWS = up:fakeregfile_128x64:33 | down:fakeregfile_128x64:33 up:fakeregfile_128x64:33 | \
      down:fakeregfile_128x64:33 up:fakeregfile_128x64:33 | down:fakeregfile_128x64:33 \
      up:fakeregfile_128x64:33 | down:fakeregfile_128x64:29
  export ICU_MACRO_PIN_GAP = 8
endif
