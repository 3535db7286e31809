+incdir+.
mdl_ras_pkg.sv
mdl_ras_watchdog.sv
mdl_ras_scrub.sv
mdl_ras_repair.sv
mdl_ras_records.sv
mdl_ras.sv
