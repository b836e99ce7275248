`verilator_config

// count only the shipped design and the cover modules
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/perf/*"
coverage_off -file "rtl/lib/sim/*"
coverage_off -file "rtl/*_sva.sv"
