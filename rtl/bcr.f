// paths are relative to the repository root

// packages: bcr_pkg.sv first, helper packages right after it
rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_xcorr_pkg.sv
rtl/bcr_solve_pkg.sv

// memory wrappers
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv

// helper modules shared by several units
rtl/bcr_cordic.sv
rtl/bcr_side_pipe.sv
rtl/bcr_apb_front.sv
rtl/bcr_build_checks.sv

// units, each after its own helper modules
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
rtl/bcr_ingress.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_pow4.sv
rtl/bcr_xcorr_mac.sv
rtl/bcr_xcorr.sv
rtl/bcr_solve_dot.sv
rtl/bcr_solve_fifo.sv
rtl/bcr_solve_pass.sv
rtl/bcr_solve_queue.sv
rtl/bcr_solve.sv
rtl/bcr_nco_phase.sv
rtl/bcr_nco_lut.sv
rtl/bcr_nco_rot.sv
rtl/bcr_nco.sv
rtl/bcr_cpe_pow4.sv
rtl/bcr_cpe_wsum.sv
rtl/bcr_cpe_track.sv
rtl/bcr_cpe_delay.sv
rtl/bcr_cpe.sv
rtl/bcr_sync_corr.sv
rtl/bcr_sync.sv
rtl/bcr_egress_slots.sv
rtl/bcr_egress.sv
rtl/bcr_regs.sv

// top
rtl/bcr_top.sv
