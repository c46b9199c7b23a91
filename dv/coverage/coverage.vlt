`verilator_config

// testbench and reference model
coverage_off -file "dv/top/*"
coverage_off -file "dv/model/*"

// The s-box field arithmetic and basis changes are fixed functions of one byte. Their
// points are unrolled into every s-box copy and were 85 % of the coverage increments.
coverage_off -file "rtl/aes/ang_aes_sbox.sv" -lines 22-86
