# Layout of the block or of one unit on ASAP7. PNR_TOP names the module and PNR_NETLIST the
# synthesized netlist that holds it.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)/lrp_top.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Register files are placed by script on the track grid, with a channel free of cells on each pin
# edge (MACRO_ROWS_HALO_X) and a gap between rows of macros (MACRO_ROWS_HALO_Y).
export MACRO_PLACEMENT_TCL = $(PNR_SYN_DIR)/macro_place.tcl
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2
export PRE_DETAIL_ROUTE_TCL = $(PNR_SYN_DIR)/macro_pin_access.tcl

# Each write data bit of the spatial filter drives the same pin of every macro in its column, and
# the placement script gives each of those pins a buffer of its own.
MACRO_PIN_BUFFERS_lrp_spatial = wdata_in
export MACRO_PIN_BUFFERS ?= $(MACRO_PIN_BUFFERS_$(PNR_TOP))

# The histogram unit's MY macros kept router faults at their pin edges where those followed an
# even strap. Its pairs are placed 32.4 um apart, so that every MY pin edge follows an odd one.
# The output unit and the spatial filter take the same placement. The output unit's layout closed
# with it where the default pitch had left faults at the pin edges, and the spatial filter's
# first call of detailed route had left them at the MY edges after an even strap.
# lrp_shot takes it too. At 27 um its router left a short on M5 at whichever MY pin edge followed
# an even strap, and its two pairs at 32.4 um need the core of 40% utilization.
MACRO_SLOT_PITCH_lrp_shot = 32.4
MACRO_MY_STRAP_PARITY_lrp_shot = 1
MACRO_SLOT_PITCH_lrp_hist = 32.4
MACRO_MY_STRAP_PARITY_lrp_hist = 1
MACRO_SLOT_PITCH_lrp_out = 32.4
MACRO_MY_STRAP_PARITY_lrp_out = 1
MACRO_SLOT_PITCH_lrp_spatial = 32.4
MACRO_MY_STRAP_PARITY_lrp_spatial = 1
export MACRO_SLOT_PAIRS ?= $(MACRO_SLOT_PAIRS_$(PNR_TOP))
export MACRO_SLOT_PITCH ?= $(MACRO_SLOT_PITCH_$(PNR_TOP))
export MACRO_MY_STRAP_PARITY ?= $(MACRO_MY_STRAP_PARITY_$(PNR_TOP))

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The units carry the configuration snapshot on wide ports, so their die is sized by the pins that
# its edge must hold rather than by cell area. lrp_adapt has 8,464 port bits but under 1,000 um2
# of cells. At the default of 45% its edge would have tracks for about half of them, so it is set
# at 4%. The reduced histogram unit keeps its check bytes in flops, 32,768 of its 44,519 register
# bits. It is set at 45%, which gives a core wide enough for its 32 register files in two rows of
# eight pairs 32.4 um apart and too narrow for nine. The spatial filter with a ring of seven slots
# holds its 28 register files in two rows of seven pairs 32.4 um apart, with room to move them by
# a strap.
UTILIZATION_lrp_adapt = 4
UTILIZATION_lrp_bgest = 50
UTILIZATION_lrp_hist = 45
UTILIZATION_lrp_ingress = 30
UTILIZATION_lrp_mf = 45
UTILIZATION_lrp_out = 35
UTILIZATION_lrp_peak = 18
UTILIZATION_lrp_range = 16
UTILIZATION_lrp_regs = 28
UTILIZATION_lrp_shot = 40
UTILIZATION_lrp_spatial = 24
UTILIZATION_lrp_zoom = 25
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(PNR_TOP)),45)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Resets reach every register through one net that is buffered only at placement, so recovery
# and removal checks are left out until then and only data pins are timed. The written SDC keeps
# the setting, so the clock tree step turns the checks on again, and its hold repair and every
# later step time the reset pins.
export PRE_FLOORPLAN_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_SYN_DIR)/data_pins_only.tcl
export PRE_CTS_TCL = $(PNR_SYN_DIR)/reset_pins_timed.tcl

export HOLD_SLACK_MARGIN ?= 20

# The router stops after 20 passes by default. Units without macros end clean within ten.
# The spatial filter needs passes beyond 20 to clear its last faults, so it takes the most, 64.
DETAILED_ROUTE_END_ITERATION_lrp_spatial = 64
export DETAILED_ROUTE_END_ITERATION = $(or $(DETAILED_ROUTE_END_ITERATION_$(PNR_TOP)),20)

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/corner_report.tcl
