# Stock OpenROAD flow configuration of one unit of the layout build. The unit's
# netlist comes from syn/synth.tcl, because the flow's own synthesis script
# calls a Yosys command that the installed Yosys does not have.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_NAME)
export DESIGN_NICKNAME = $(PNR_TAG)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM macros have no layout of their own in the platform.
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# syn/pnr_size.py sizes the die for 40 % utilisation or for the unit's pins,
# whichever is larger, because most units have far more pins than logic.
export DIE_AREA = $(PNR_DIE)
export CORE_AREA = $(PNR_CORE)
export PLACE_DENSITY ?= 0.55

# PINS
# PNR_PIN_LAYERS=2 puts pins on M6 and M7 as well, which halves the die side
# of a unit bound by its pins.
ifeq ($(PNR_PIN_LAYERS),2)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
