# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
corr
energy
lag
c0

[options]
# k-induction, unbounded
mode prove
depth 5

[engines]
smtbmc yices

[script]
# production widths, T_MAX 512 and 64 lanes; each beat's sum is a free value within its bound
corr: read_slang -D FORMAL -D SYNTHESIS -G KIND=0 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
energy: read_slang -D FORMAL -D SYNTHESIS -G KIND=1 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
lag: read_slang -D FORMAL -D SYNTHESIS -G KIND=2 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
c0: read_slang -D FORMAL -D SYNTHESIS -G KIND=3 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
prep -top bcr_eq_acc_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_xcorr_acc.sv
formal/eq_headroom/acc_sva.sv
formal/eq_headroom/acc_check.sv
