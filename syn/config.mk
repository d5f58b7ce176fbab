# Layout settings for zt_cluster on ASAP7

export ZT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = zt_cluster
export DESIGN_NICKNAME = zt_cluster

# Reduced build laid out by make pnr (see the README)
export ZT_PNR_SET ?= small

# Synthesized netlist and constraints
export VERILOG_FILES = $(addprefix $(ZT_ROOT)/,$(shell sed -e 's#//.*##' $(ZT_ROOT)/rtl/zt_cluster.f))
export SYNTH_NETLIST_FILES = $(ZT_ROOT)/build/synth-$(ZT_PNR_SET)/zt_cluster.v
export SDC_FILE = $(ZT_ROOT)/syn/zt_cluster.sdc

# Units kept as modules through synthesis and layout, so that each can be proved alone. The
# walker's parts are kept too, because the walker as one module gave the checker no answer. The
# reset synchronizer is kept so that the resets it makes are compared at its pins, because a
# clear that comes from a register inside a module has no partner for the checker's pulse guard.
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = zt_slice zt_dtlb zt_itlb zt_l2tlb zt_ptw zt_fence zt_pref \
                            zt_hub zt_axi_guard zt_perf zt_pwr zt_slice_rst \
                            zt_ptw_step zt_ptw_beat zt_ptw_pte_decode zt_wcache zt_ptw_issue \
                            zt_ptw_atomic zt_ptw_ctx zt_rst_sync
export OPENROAD_HIERARCHICAL = 1

# Macros of the L2 TLB arrays
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# Repair hold to a margin above zero, because the routed parasitics of the fast corner take a
# few picoseconds more than the estimate that the repair after global routing sees
export HOLD_SLACK_MARGIN = 15

# Slow and fast corners, macros included
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Time data pins only until the reset nets are buffered at placement, and keep the drivers of
# bits at unit borders that nothing reads, so that each unit keeps the function of its text
export PRE_FLOORPLAN_TCL = $(ZT_ROOT)/syn/floorplan.tcl
export PRE_MACRO_PLACE_TCL = $(ZT_ROOT)/syn/data_pins_only.tcl

# Slack at each corner and routing figures for syn/check_layout.py
export POST_FINAL_REPORT_TCL = $(ZT_ROOT)/syn/corner_report.tcl

# The fakeram macros have no GDS
export GDS_ALLOW_EMPTY = fake.*
