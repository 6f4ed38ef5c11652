+incdir+dv/unit
rtl/bcr_pkg.sv
rtl/bcr_xcorr_pkg.sv
dv/models/bcr_regfile_model.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_xcorr_mac.sv
rtl/bcr_pow4.sv
rtl/bcr_xcorr.sv
dv/unit/xcorr/tb.sv
formal/xcorr/csa_sva.sv
formal/xcorr/csa_bind.sv
