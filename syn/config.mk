# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow design configuration on ASAP7
# -----------------------------------------------------------------------------

export PLATFORM    = asap7
export DESIGN_NAME ?= gdb_top

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# The .f lists are expanded here, with -f nesting, so the flow sees plain
# files. Simulation models under dv/ never reach synthesis.
GDB_FILE_LIST ?= $(GDB_ROOT)/rtl/gdb_top.f
GDB_DEFINES   ?=

gdb_expand = $(foreach item,$(shell sed -e 's|\$${GDB_ROOT}|$(GDB_ROOT)|g' \
  -e 's|^-f  *|-f=|' -e '/^\/\//d' $(1)),$(if $(filter -f=%,$(item)),$(call \
  gdb_expand,$(patsubst -f=%,%,$(item))),$(item)))
GDB_SOURCES := $(call gdb_expand,$(GDB_FILE_LIST))

export VERILOG_FILES        = $(filter-out +incdir+% %/dv/%,$(GDB_SOURCES))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,%,$(filter +incdir+%,$(GDB_SOURCES)))
export VERILOG_DEFINES      = $(addprefix -D,$(GDB_DEFINES))
export SDC_FILE            ?= $(GDB_ROOT)/syn/gdb_top.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Adders keep the Kogge-Stone carry tree of the generic pass, so the
# full-adder cell map is left empty.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Yosys infers the constant twiddle tables as read-only memories, the largest
# 1,024 x 35 bits at full size, and maps them to logic. Writable arrays over
# 4,096 bits go through the RAM wrappers, which pnr_check.py confirms from
# mem.json.
export SYNTH_MEMORY_MAX_BITS = 65536

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The memory macros have one timing view, so both corners share it.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------
# Every shape the RAM wrappers can pick (gdb_ram_pkg). The fakeram macros have
# no layout, so their GDS cells are allowed to be empty.
GDB_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
             fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(GDB_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(GDB_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# Per-corner slacks, routing and DRC counts for the sign-off check
export POST_FINAL_REPORT_TCL = $(GDB_ROOT)/syn/pnr_report.tcl
