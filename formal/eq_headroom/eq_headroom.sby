# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
corr acc
energy acc
lag acc
c0 acc
term

[options]
# k-induction, unbounded
acc: mode prove
acc: depth 5
# the term unit is two registers deep, so every output it can give is reached by cycle 2
term: mode bmc
term: depth 4

[engines]
acc: smtbmc yices
term: smtbmc bitwuzla

[script]
# production widths, T_MAX 512 and 64 lanes; each beat's sum is a free value within its bound
corr: read_slang -D FORMAL -D SYNTHESIS -G KIND=0 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
energy: read_slang -D FORMAL -D SYNTHESIS -G KIND=1 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
lag: read_slang -D FORMAL -D SYNTHESIS -G KIND=2 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
c0: read_slang -D FORMAL -D SYNTHESIS -G KIND=3 --top bcr_eq_acc_check bcr_pkg.sv bcr_eq_pkg.sv bcr_xcorr_acc.sv acc_sva.sv acc_check.sv
term: read_slang -D FORMAL -D SYNTHESIS --top bcr_eq_term_check bcr_pkg.sv bcr_eq_pkg.sv bcr_eq_foe_term.sv term_check.sv
acc: prep -top bcr_eq_acc_check
term: prep -top bcr_eq_term_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_eq_foe_term.sv
formal/eq_headroom/acc_sva.sv
formal/eq_headroom/acc_check.sv
formal/eq_headroom/term_check.sv
