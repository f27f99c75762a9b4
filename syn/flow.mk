export PLATFORM = asap7
export SDC_FILE = $(PV_ROOT)/syn/constraint.sdc

# FRONT END
export SYNTH_HDL_FRONTEND = slang
# The segment byte networks unroll past the front end's default limit of 4,000.
# Instance caching gives every set of identical instances (the lanes of a
# unit, the FMA cores, the read decoders) one shared module, so each is
# mapped once and linked into every instance.
export SYNTH_SLANG_ARGS   = --unroll-limit 65536 --disable-instance-caching=false
# Resource sharing is skipped because its SAT search over the grant logic
# ran for over a quarter of an hour, and it only trades muxes for adders.
# Multipliers are mapped to Booth-encoded trees, because the default array
# mapping puts one adder per operand bit in series.
export SYNTH_ARGS         = -noabc -noshare -booth
export ADDER_MAP_FILE     =
export VERILOG_DEFINES    = -D PV_RAM_MACROS

# UNIT BOUNDARIES
export SYNTH_CANONICALIZE_TCL = $(PV_ROOT)/syn/keep_units.tcl
export SYNTH_HIER_SEPARATOR   = /

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
