# Mutant against the original design
[gold]
read_verilog -sv -I{include} {gold_files}
chparam {params} {top}
prep -top {top}
memory_map

[gate]
read_verilog -sv -I{include} {gate_files}
chparam {params} {top}
prep -top {top}
memory_map

[strategy sat]
use sat
depth 5
