# Layout of the ground top on ASAP7

export DESIGN_NAME = cpn_top_ground
export PLATFORM = asap7

# Sources, and the netlist of make synth that layout starts from
export VERILOG_FILES = $(addprefix $(dir $(DESIGN_CONFIG))../, \
  $(shell cd $(dir $(DESIGN_CONFIG)).. && awk 'function list(name, line) { \
    while ((getline line < name) > 0) { if (line ~ /^-f /) list(substr(line, 4)); \
    else if (line !~ /^[ \t]*(\/\/|\#|$$)/) print line } close(name) } \
    BEGIN { list("rtl/ground.f") }'))
export SYNTH_NETLIST_FILES = $(dir $(DESIGN_CONFIG))../build/synth/ground/netlist.v
export SDC_FILE = $(dir $(DESIGN_CONFIG))cpn_top_ground.sdc

# RAM macros: 1R1W arrays tile fakeregfile_128x64 (two 32-bit words a row,
# by write mask), the one-port OTP image tiles fakeram_256x64
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners; the macros have one library for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
