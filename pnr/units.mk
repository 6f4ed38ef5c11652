# units of both blocks for make pnr

# Bursa-CR, from the 16-lane build where a unit is listed in PNR_L16_UNITS
# (Makefile)
PNR_CR_UNITS = $(PNR_UNITS)

# Bursa-EQ, each sub-module before the unit that holds it
PNR_EQ_UNITS := bcr_eq_regs bcr_eq_foe bcr_eq_cov bcr_eq_gj_row bcr_eq_gj bcr_eq_taps \
	bcr_eq_solve bcr_eq_fir_lane bcr_eq_fir bcr_eq_ingress
PNR_EQ_L16_UNITS :=

# Sub-modules laid out on their own are left out of the unit that holds them,
# and their pins become ports of that unit. Every instance of one is alike, so
# it is laid out once.
PNR_BOXES_bcr_eq_solve := bcr_eq_gj bcr_eq_taps
PNR_BOXES_bcr_eq_gj := bcr_eq_gj_row
PNR_BOXES_bcr_eq_fir := bcr_eq_fir_lane

# parameters of a sub-module as its parent sets them
PNR_PARAMS_bcr_eq_gj_row := COPIES=8

# The rest of a unit drives an output port that a sub-module fed through this
# buffer, since the rest has no wire of its own there.
PNR_FEED_BUFFER := BUFx2_ASAP7_75t_R A Y
