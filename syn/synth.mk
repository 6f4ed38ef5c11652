# Bursa-CR
SYNTH_TOP := bcr_top
SYNTH_FILES := rtl/bcr.f
SYNTH_SDC := syn/bcr_top.sdc
SYNTH_RESET := i_rst_n
SYNTH_OUT := build/synth

# units reported apart, each kept as its own module
SYNTH_UNITS := bcr_ingress bcr_pow4 bcr_xcorr bcr_solve bcr_nco bcr_cpe bcr_sync bcr_egress bcr_regs

# Bursa-EQ, with the corner, libraries and margin below
SYNTH_EQ_TOP := bcr_eq_top
SYNTH_EQ_FILES := rtl/bcr_eq.f
SYNTH_EQ_SDC := syn/bcr_eq_top.sdc
SYNTH_EQ_OUT := build/synth_eq

# bcr_eq_sched, bcr_eq_gj, bcr_eq_taps and bcr_eq_table lie inside bcr_eq_solve
SYNTH_EQ_UNITS := bcr_eq_ingress bcr_eq_foe bcr_eq_cov bcr_eq_solve bcr_eq_sched bcr_eq_gj \
	bcr_eq_taps bcr_eq_table bcr_eq_fir bcr_eq_regs

# The 64 filter lanes are one module built once and placed at every lane. Built
# flat, the block held 17 GB and had not finished after 25 minutes.
SYNTH_EQ_BUILT_ONCE := bcr_eq_fir_lane

# The copies of the pivot, the pivot row and the pivot-column entries in
# bcr_eq_gj exist to cut the fan-out into the row multipliers, so they stay
# apart here, as they are in a layout.
SYNTH_EQ_KEEPS := honour

# Bursa-TR, with the corner, libraries and margin below
SYNTH_TR_TOP := bcr_tr_top
SYNTH_TR_FILES := rtl/bcr_tr.f
SYNTH_TR_SDC := syn/bcr_tr_top.sdc
SYNTH_TR_OUT := build/synth_tr

SYNTH_TR_UNITS := bcr_tr_ingress bcr_tr_detect bcr_tr_timing bcr_tr_interp bcr_tr_egress bcr_tr_regs

# modules whose instances are all alike: the 64 interpolator lanes, and the detector's
# 128 candidates (the correlation trees and the metric squarer of each)
SYNTH_TR_BUILT_ONCE := bcr_tr_interp_lane bcr_tr_detect_cand

# The tap copies of the interpolator (u_coef.copy_r) exist to cut the fan-out into the
# lanes, so they stay apart.
SYNTH_TR_KEEPS := honour

# slow corner, regular threshold cells
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,\
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,\
	fakeregfile_32x46.lib \
	fakeregfile_64x64.lib \
	fakeregfile_128x64.lib \
	fakeram7_256x32.lib)

# the platform's own list
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Synthesis aims this far (ps) inside the clock, because its netlist is timed
# with wires by fan-out and without the sizing that layout adds. At 200 ps the
# derotation and fourth-power paths missed the netlist timing by up to 42 ps.
SYNTH_MARGIN := 320

# Bursa-CR and Bursa-TR are built at the higher effort. At the default effort
# one of the eight CORDIC copies of bcr_cpe and a coefficient path of
# bcr_solve missed the netlist timing by up to 23.1 ps, and in Bursa-TR the
# sum that forms den in the detector's decision by 12.9 ps. Bursa-EQ keeps the
# default.
SYNTH_EFFORT := high
SYNTH_EQ_EFFORT := medium
SYNTH_TR_EFFORT := high
