+incdir+dv/unit
rtl/bcr_pkg.sv
rtl/bcr_sync_corr.sv
rtl/bcr_sync.sv
dv/unit/sync/tb.sv
