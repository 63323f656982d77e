`verilator_config
// Only rtl/ is measured, and instrumenting the testbench would double its compile time
coverage_off -file "dv/tb/*"
coverage_off -file "dv/chk/*"
coverage_off -file "dv/unit/*"
