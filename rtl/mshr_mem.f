// kn_mshr and kn_mem, after rtl/common.f
rtl/slice/kn_mshr_pkg.sv
rtl/slice/kn_mshr_cam.sv
rtl/slice/kn_mshr_issue.sv
rtl/slice/kn_mshr_list.sv
rtl/slice/kn_mshr.sv
rtl/slice/kn_mem_stat.sv
rtl/slice/kn_mem_wb.sv
rtl/slice/kn_mem_trk.sv
rtl/slice/kn_mem.sv
