SYNTH_TOP := bcr_top
SYNTH_FILES := rtl/bcr.f
SYNTH_SDC := syn/bcr_top.sdc
SYNTH_RESET := i_rst_n
SYNTH_OUT := build/synth

# units reported apart, each kept as its own module
SYNTH_UNITS := bcr_ingress bcr_pow4 bcr_xcorr bcr_solve bcr_nco bcr_cpe bcr_sync bcr_egress bcr_regs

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
