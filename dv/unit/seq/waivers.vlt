`verilator_config
// The testbench computes addresses and lengths in 64-bit integers from
// 32-bit and 12-bit fields, so widening and narrowing there are intended.
lint_off -rule WIDTHEXPAND -file "*dv/unit/seq/tb_seq.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/seq/tb_seq.sv"
