# Layout on ASAP7 with the stock flow, of sch_top or of one unit. The runner sets PNR_UNIT, PNR_ROOT and
# the netlist.

export DESIGN_NAME = $(PNR_UNIT)
export PLATFORM = asap7

export SDC_FILE = $(PNR_ROOT)/syn/sch_top.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Slow and fast corners, each with the RAM macros
export CORNER = WC
export CORNERS = WC BC
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. The snoop filter is mostly macros (48 at 256 sets). At 50% a quarter of its die needed more
# tracks than there are, over and between the macros, so it gets a die 5/3 as large. The whole slice
# holds those 48 macros too, and about 40% of its area is macros.
UTILIZATION = sch_top:40 sch_sf:30
export CORE_UTILIZATION = $(or $(patsubst $(PNR_UNIT):%,%,$(filter $(PNR_UNIT):%,$(UTILIZATION))),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair of the whole slice aims 10 ps past zero. Its ingress input registers see the clock about 40 ps
# after the reference register, and with no margin the repair on global-route parasitics left two port paths
# that extraction then put 0.7 ps short.
HOLD_MARGIN = sch_top:10
ifneq ($(filter $(PNR_UNIT):%,$(HOLD_MARGIN)),)
export HOLD_SLACK_MARGIN = $(patsubst $(PNR_UNIT):%,%,$(filter $(PNR_UNIT):%,$(HOLD_MARGIN)))
endif

# The RAM macros have all their pins along one long edge on M4, between the macro's own supply stripes.
# With a halo of 2 or 5 um the router left hundreds of violations at those pins in the data buffer, with
# 10 um (the platform's own value) none.
export MACRO_PLACE_HALO = 10 10

# Macros that pnr/macro_grid.tcl moves after macro placement to set their pins' distance from the M5 tracks,
# as unit, its instance in sch_top, and how far the pins are put from the nearest M5 track outside them (nm).
# Every unit with macros is listed. Ingress left about 1,000 violations at its macro pins without the move
# and none at 24 nm. The data buffer was once left out, and in the third whole-slice run its macros sat one
# halo from the core edge with an M5 track 4 nm from the pin centres, where the router left 1,100 violations.
# Laid out alone at 24 nm it routed clean. The mirror receiver's single-port RAMs routed clean at 32 nm, and
# its register files now take 24 nm like the others.
MACRO_GRID = sch_ingress:u_ingress:24 sch_sf:u_sf:24 sch_trk:u_trk:24 sch_min:u_min:24 sch_dbuf:u_dbuf:24
ifeq ($(PNR_UNIT),sch_top)
export MACRO_PIN_TRACK_OFFSETS = $(foreach e,$(MACRO_GRID),$(wordlist 2,3,$(subst :, ,$(e))))
else
export MACRO_PIN_TRACK_OFFSETS = $(foreach e,$(filter $(PNR_UNIT):%,$(MACRO_GRID)),* $(word 3,$(subst :, ,$(e))))
endif

# The same script then moves every macro by whole M5 pitches until the power grid's M5 strap pairs keep clear
# of its pins, by 1 um outward and 0.5 um over the macro. The straps run over the macros, and a pair lying on
# a pin column leaves the router no via near those pins. The pairs are those of the platform's grid, 0.312 um
# wide every 5.4 um, starting 0.24 um past the core's left edge (pitch, then left and right edge of the pair,
# in um). pnr/strap_check.tcl stops the flow after the grid is built if a strap comes nearer. A moved macro
# may come 2 um nearer than the halo to a macro whose pins face it, and backs may come 2 um apart.
export MACRO_PIN_STRAPS = 5.4 0.24 0.552
export MACRO_PIN_STRAP_CLEARANCE = 1.0 0.5
export MACRO_PIN_GAPS = 2 2
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/syn/pnr/macro_grid.tcl
export POST_PDN_TCL = $(PNR_ROOT)/syn/pnr/strap_check.tcl

# The M4 supply stripes of fakeregfile_128x64 begin 24 nm inside its pins, a third of the spacing that the
# stripes' width asks for. The router put vias from M5 tracks over the macro onto the pins, and in the
# mirror receiver it left violations at the stripes with the pins at 24 nm and at 32 nm from the tracks.
# So M5 is blocked for 0.1 um inside the pins of that macro and the pins are reached from outside it. The
# strap clearance above keeps the straps out of the blockage.
export MACRO_PIN_KEEPOUT = 0.1
export MACRO_PIN_KEEPOUT_MASTERS = fakeregfile_128x64
export PRE_DETAIL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/pin_keepout.tcl

# Wide ports, so pins take every track on two layers each way
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Sign-off figures for the runner
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/signoff.tcl
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/clock_tree.tcl
