// Maintenance walker, scrubber and way power
rtl/slice/kn_maint.sv
