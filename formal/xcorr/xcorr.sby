[tasks]
lag_prod acc lag prod
lag_small acc lag small
energy_prod acc energy prod
energy_small acc energy small
csa comb prod

[options]
mode prove
acc: depth 4
comb: depth 1

[engines]
smtbmc bitwuzla

[script]
lag_prod: read_slang bcr_pkg.sv bcr_xcorr_pkg.sv bcr_xcorr_acc.sv fv_acc.sv --top fv_acc
lag_small: read_slang -D BCR_LANES=8 -D BCR_N_MAX=256 bcr_pkg.sv bcr_xcorr_pkg.sv bcr_xcorr_acc.sv fv_acc.sv --top fv_acc
energy_prod: read_slang bcr_pkg.sv bcr_xcorr_pkg.sv bcr_xcorr_acc.sv fv_acc.sv --top fv_acc -G ENERGY=1
energy_small: read_slang -D BCR_LANES=8 -D BCR_N_MAX=256 bcr_pkg.sv bcr_xcorr_pkg.sv bcr_xcorr_acc.sv fv_acc.sv --top fv_acc -G ENERGY=1
csa: read_slang bcr_pkg.sv bcr_xcorr_pkg.sv bcr_xcorr_csa.sv fv_csa.sv --top fv_csa
acc: prep -top fv_acc
csa: prep -top fv_csa

[files]
../../rtl/bcr_pkg.sv
../../rtl/bcr_xcorr_pkg.sv
../../rtl/bcr_xcorr_acc.sv
../../rtl/bcr_xcorr_csa.sv
fv_acc.sv
fv_csa.sv
