# layout of one unit, chosen by UNIT, from its synthesized netlist

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(UNIT_SDC)

# corners
export CORNER = WC
export CORNERS = WC BC

# RAM macros, which have Liberty files for one corner only
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
# The router put vias on M4 pins of the delay-line macros wherever an M5
# track crossed them, against the macros' own rails. The macros are moved off
# those tracks after placement and keep the wider halo that their layout was
# measured with.
ifneq ($(filter $(UNIT),bcr_ingress bcr_eq_ingress bcr_tr_ingress),)
export MACRO_PLACE_HALO = 6 6
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl
endif
export GDS_ALLOW_EMPTY = fake.*

# floorplan
# The window store and CPE delay are walls of macros with whole beats on
# their pins, so those units get more room to route around them.
ifneq ($(filter $(UNIT),bcr_pow4 bcr_cpe),)
export CORE_UTILIZATION ?= 25
# The port chains and the hold buffers behind i_rst_n double the area of bcr_regs.
else ifeq ($(UNIT),bcr_regs)
export CORE_UTILIZATION ?= 25
# The rest of bcr_eq_fir and of bcr_eq_gj has a port for every net to its
# filter lanes or elimination rows, so its die is sized for the pins.
else ifeq ($(UNIT),bcr_eq_fir)
export CORE_UTILIZATION ?= 9
else ifeq ($(UNIT),bcr_eq_gj)
export CORE_UTILIZATION ?= 8
# Every slot of bcr_eq_cov takes the whole window of the centre beat, and at
# 40% and a placement density of 0.6 global routing found it congested.
else ifeq ($(UNIT),bcr_eq_cov)
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.50
# The rest of bcr_tr_interp has about 17,000 pins, 8,900 of them to its lanes,
# and bcr_tr_egress 5,500 for about 1,300 um2 of cells, so both dies are
# sized to leave about a quarter of the edge tracks free.
else ifeq ($(UNIT),bcr_tr_interp)
export CORE_UTILIZATION ?= 30
else ifeq ($(UNIT),bcr_tr_egress)
export CORE_UTILIZATION ?= 15
# bcr_tr_ingress has 15,649 pins for about 22,100 um2 of cells and macros.
else ifeq ($(UNIT),bcr_tr_ingress)
export CORE_UTILIZATION ?= 30
# A detector candidate has 7,749 pins, most of them the forms of its 127
# samples and the weights, for about 3,100 um2 of cells.
else ifeq ($(UNIT),bcr_tr_detect_cand)
export CORE_UTILIZATION ?= 14
else
export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# The input registers of bcr_tr_ingress sit by their pins, and hold repair
# found the rows there packed, so its cells are spread further.
ifeq ($(UNIT),bcr_tr_ingress)
export PLACE_DENSITY ?= 0.35
endif
export PLACE_DENSITY ?= 0.60

# The units pass whole beats between them, so pins take every track. The die
# of bcr_ingress has room for its pins at the usual spacing, and pins on every
# track there left spacing faults at the die edge. bcr_tr_ingress takes every
# track, because a die with room for its pins at the usual spacing (10% core
# utilization) had a clock tree of about 600 ps at WC, which its block inputs
# timed from i_clk could not be padded for.
ifneq ($(UNIT),bcr_ingress)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The rest of bcr_eq_fir takes whole beats from the delay line into
# registers, and hold repaired to a margin of zero left 3.3 ps short there
# after routing.
ifeq ($(UNIT),bcr_eq_fir)
export HOLD_SLACK_MARGIN = 10
endif

# The rest of bcr_tr_interp does the same with the delayed beats, and at a
# margin of zero it was left 2.3 ps short at WC into prev1_r after routing.
ifeq ($(UNIT),bcr_tr_interp)
export HOLD_SLACK_MARGIN = 10
endif

# In Bursa-CR every block input is held for the block's clock latency, by a
# chain of buffers at its pin. A chain would also delay a path from the port
# to an output in the same cycle, as from i_rst_n to o_pready in bcr_regs and
# to o_m_tvalid in bcr_egress. The registers behind those ports are padded
# one by one after the clock tree instead. Bursa-EQ and Bursa-TR time their
# block ports from i_clk and take no chains.
ifeq ($(filter bcr_eq_% bcr_tr_%,$(UNIT)),)
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))port_chains.tcl
export BLOCK_INPUTS = i_rst_n i_s_* i_m_tready i_p*
export PORT_CHAIN_CELL = BUFx2_ASAP7_75t_R
export PORT_CHAIN_MARGIN = 20
endif
ifeq ($(UNIT),bcr_regs)
export BLOCK_INPUTS = i_p*
endif
ifeq ($(UNIT),bcr_egress)
export BLOCK_INPUTS = i_m_tready
endif
ifneq ($(filter $(UNIT),bcr_regs bcr_egress),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))input_hold.tcl
export HOLD_BUFFER_PERCENT = 100
export HOLD_REPAIR_PASSES = 5
endif

# hold repair of the block's input stream
ifneq ($(filter $(UNIT),bcr_ingress bcr_eq_ingress bcr_tr_ingress),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))input_hold.tcl
endif

# Hold paths of bcr_eq_ingress lost up to 8.3 ps of slack at BC between the
# repair after global routing and the routed layout, into its register-file
# macros and between the registers of the input stream, whose clock arrivals
# lie up to 108 ps apart. Every path is repaired to 10 ps after the clock
# tree and after global routing, and the paths into the macros to 20 ps after
# global routing.
ifeq ($(UNIT),bcr_eq_ingress)
export HOLD_SLACK_MARGIN = 10
export MACRO_HOLD_MARGIN = 10
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_hold_off.tcl
endif

# The output registers of bcr_eq_cov lie at the die edge, later on the clock
# tree than the stores that load them, and a repair to a margin of zero left
# 2.1 ps short at BC after routing.
ifeq ($(UNIT),bcr_eq_cov)
export HOLD_SLACK_MARGIN = 10
endif

# Global placement left result registers of bcr_eq_cov far from their pins,
# so they are moved beside them before detailed placement.
ifeq ($(UNIT),bcr_eq_cov)
export POST_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))output_registers.tcl
endif

# bcr_tr_ingress writes its delay-line macros from its input beat register as
# well. It repairs hold to a margin of 5 ps, into its macros after the clock
# tree as well.
ifeq ($(UNIT),bcr_tr_ingress)
export MACRO_HOLD_MARGIN = 5
export HOLD_SLACK_MARGIN = 5
endif

# Every input register of bcr_tr_ingress needs about the insertion delay of
# the clock tree in hold buffers, more than one pass of the repair adds.
ifeq ($(UNIT),bcr_tr_ingress)
export HOLD_BUFFER_PERCENT = 100
export HOLD_REPAIR_PASSES = 5
endif

export POST_FINAL_REPORT_TCL = $(UNIT_REPORT_TCL)
