[tasks]
m24 iter prove_tasks
m11 iter prove_tasks
iter_cover iter cover_tasks

[options]
prove_tasks: mode prove
prove_tasks: depth 1
cover_tasks: mode cover
cover_tasks: depth 24

[engines]
prove_tasks: smtbmc bitwuzla
cover_tasks: smtbmc bitwuzla

[script]
iter: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_mutant.v rtm_iter_equiv_fv.sv --top rtm_iter_equiv_fv
prep -top rtm_iter_equiv_fv
memory_map

[files]
rtl
formal/equiv/rtm_iter_equiv_fv.sv
iter: rtm_iter_mutant.v {mutant}
