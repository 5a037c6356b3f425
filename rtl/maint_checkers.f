// Bound checkers of the maintenance unit
rtl/checkers/kn_maint_chk.sv
rtl/checkers/kn_maint_binds.sv
