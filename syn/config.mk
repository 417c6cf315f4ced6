export DESIGN_NAME     ?= abj_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = asap7
export SDC_FILE         = $(dir $(DESIGN_CONFIG))abj.sdc

# MACROS
ABJ_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS  = $(foreach macro,$(ABJ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(ABJ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Blocks cut from the top carry the shared memory and job buses as ports, so pins take every
# track on two layers each way, and a block with more pins than that gets a lower utilization.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
export CORE_UTILIZATION = $(or $(ABJ_UTIL_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO = $(or $(ABJ_ASPECT_$(DESIGN_NAME)),1)
export PLACE_DENSITY    = 0.60
ABJ_UTIL_abj_turbo_core = 30

# The dispatch unit has 2,151 port bits and about 100 um^2 of logic. Once its outputs were sized
# for their port load, it filled its core at 40% and hold repair found no room, missing hold by
# 11.7 ps at BC, so it is placed at 20%.
ABJ_UTIL_abj_dispatch   = 20

# The reset synchronizer has two flops. At 40% its core was 1.4 um a side and detailed placement
# found no room for them beside the taps, so it is placed at 1%, which gives a core of about 9 um a
# side with two M6 straps of each supply.
ABJ_UTIL_abj_rst_sync   = 1

# LDPC CORE
# The core's 124 macros stand in columns of up to 110 um along its bottom and top edges, with a
# 14 um channel on the pin side of each column, and its logic fills the region between the bands.
# The bands take about 540 um each, which sets the width and so the utilization.
export ABJ_MACRO_BAND    = $(or $(ABJ_BAND_$(DESIGN_NAME)),0)
export ABJ_MACRO_CHANNEL = $(or $(ABJ_CHANNEL_$(DESIGN_NAME)),10)
ABJ_UTIL_abj_ldpc_core    = 28
ABJ_ASPECT_abj_ldpc_core  = 0.70
ABJ_BAND_abj_ldpc_core    = 110
ABJ_CHANNEL_abj_ldpc_core = 14

# ROUTING
# Global routing of the LDPC core ends its 30 congestion rounds with a few thousand tracks of
# overflow left along the band edges, so it hands its guides on, and the detailed router, which
# must finish with no violation, clears them.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose $(ABJ_GRT_$(DESIGN_NAME))
ABJ_GRT_abj_ldpc_core    = -allow_congestion

# TIMING REPAIR
# The repair after global routing stops at zero hold slack on its own parasitics, and the extraction
# after detailed routing can take some of that back at BC: abj_cb_ctrl missed hold by 0.9 ps at
# two output ports, and abj_ldpc_core, repaired to +10.0 ps, ended at -5.5 ps between two flops of
# one check-node lane on different clock leaves. Their last repair therefore keeps a margin in
# hand, which the core's setup slack of about 190 ps at WC can afford. The encoder took the 5 ps
# of abj_cb_ctrl from its first layout on, before any run of its own had missed.
export HOLD_SLACK_MARGIN = $(ABJ_HOLD_MARGIN_$(DESIGN_NAME))
ABJ_HOLD_MARGIN_abj_cb_ctrl   = 5
ABJ_HOLD_MARGIN_abj_ldpc_core = 25
ABJ_HOLD_MARGIN_abj_ldpc_enc  = 5

# DESIGN REPAIR
# syn/post_global_route.tcl repairs slew, capacitance and fanout after the last hold repair. The
# core keeps 30% of each slew limit in hand there, more than the 85 ps by which the slew at its
# hold-buffer inputs rose from the estimate to the extraction. The other units take the limits as
# they are.
export ABJ_SLEW_MARGIN = $(ABJ_SLEW_MARGIN_$(DESIGN_NAME))
ABJ_SLEW_MARGIN_abj_ldpc_core = 30

# HOOKS
# The repair after the clock tree runs in post_cts.tcl, once the port clock follows the tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_GLOBAL_PLACE_TCL  = $(dir $(DESIGN_CONFIG))feedthrough.tcl
export POST_CTS_TCL           = $(dir $(DESIGN_CONFIG))post_cts.tcl
export POST_GLOBAL_ROUTE_TCL  = $(dir $(DESIGN_CONFIG))post_global_route.tcl
export POST_FINAL_REPORT_TCL  = $(dir $(DESIGN_CONFIG))final_figures.tcl
