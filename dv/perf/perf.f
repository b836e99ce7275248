+incdir+dv/tb
+incdir+dv/perf
dv/tb/aeg_ref_pkg.sv
dv/perf/aeg_perf_pkg.sv
dv/tb/aeg_tb_llc.sv
dv/perf/aeg_perf_llc.sv
dv/perf/aeg_perf_rfa_mon.sv
dv/perf/aeg_perf_stop_mon.sv
dv/tb/aeg_tb_mem.sv
dv/tb/aeg_tb_link.sv
dv/tb/aeg_tb_sock.sv
dv/tb/aeg_tb_port_chk.sv
dv/tb/aeg_tb_hom_chk.sv
dv/tb/aeg_tb_rqt_chk.sv
dv/tb/aeg_tb_bind.sv
dv/perf/aeg_perf_sock.sv
dv/perf/tb_perf.sv
