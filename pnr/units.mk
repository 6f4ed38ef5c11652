# units of the three blocks for make pnr

# Bursa-CR, from the 16-lane build where a unit is listed in PNR_L16_UNITS
# (Makefile)
PNR_CR_UNITS = $(PNR_UNITS)

# Bursa-EQ, each sub-module before the unit that holds it
PNR_EQ_UNITS := bcr_eq_regs bcr_eq_foe bcr_eq_cov bcr_eq_gj_row bcr_eq_gj bcr_eq_taps \
	bcr_eq_solve bcr_eq_fir_lane bcr_eq_fir bcr_eq_ingress
PNR_EQ_L16_UNITS :=

# Bursa-TR, each sub-module before the unit that holds it
PNR_TR_UNITS := bcr_tr_regs bcr_tr_egress bcr_tr_timing bcr_tr_interp_lane bcr_tr_interp \
	bcr_tr_detect_cand bcr_tr_detect bcr_tr_ingress
PNR_TR_L16_UNITS := bcr_tr_detect

# Sub-modules laid out on their own are left out of the unit that holds them,
# and their pins become ports of that unit. Every instance of one is alike, so
# it is laid out once.
PNR_BOXES_bcr_eq_solve := bcr_eq_gj bcr_eq_taps
PNR_BOXES_bcr_eq_gj := bcr_eq_gj_row
PNR_BOXES_bcr_eq_fir := bcr_eq_fir_lane
PNR_BOXES_bcr_tr_interp := bcr_tr_interp_lane
PNR_BOXES_bcr_tr_detect := bcr_tr_detect_cand

# parameters of a sub-module as its parent sets them
PNR_PARAMS_bcr_eq_gj_row := COPIES=8

# Those of Bursa-TR are the values of the production build (CG_W from the
# peak of the tap table). The detector's candidates take none.
PNR_PARAMS_bcr_tr_interp_lane := CG_W=16 PARTS=4

# The rest of a unit drives an output port that a sub-module fed through this
# buffer, since the rest has no wire of its own there.
PNR_FEED_BUFFER := BUFx2_ASAP7_75t_R A Y
