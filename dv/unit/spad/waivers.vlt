`verilator_config
// The monitor keeps its model in blocking assignments at the falling edge, and
// port numbers are plain integers that index arrays of ten.
lint_off -rule BLKSEQ -file "*dv/unit/spad/tb_spad.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/spad/tb_spad.sv"
