[tasks]
m24 iter prove_tasks
m11 iter prove_tasks
iter_cover iter cover_tasks
m21_1 m21 grad grad_mutant prove_tasks
m21_2 m21 grad grad_mutant prove_tasks
m21_3 m21 grad grad_mutant prove_tasks
m21_4 m21 grad grad_mutant prove_tasks
m21_5 m21 grad grad_mutant prove_tasks
m21_6 m21 grad grad_mutant prove_tasks
m21_7 m21 grad grad_mutant prove_tasks
m21_8 m21 grad grad_mutant prove_tasks
m21_9 m21 grad grad_mutant prove_tasks
m21_10 m21 grad grad_mutant prove_tasks
grad_cover grad grad_mutant
grad_bug grad

[options]
prove_tasks: mode prove
prove_tasks: depth 1
cover_tasks: mode cover
cover_tasks: depth 64
grad_cover: mode cover
grad_cover: depth 50
grad_bug: mode bmc
grad_bug: depth 3
grad_bug: expect fail

[engines]
smtbmc bitwuzla

[script]
iter: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_chain_mutant.v rtm_iter_equiv_fv.sv --top rtm_iter_equiv_fv
iter: prep -top rtm_iter_equiv_fv

# Prove the gradient unit case by case
m21_1: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=1
m21_2: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=2
m21_3: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=3
m21_4: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=4
m21_5: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=5
m21_6: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=6
m21_7: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=7
m21_8: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=8
m21_9: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=9
m21_10: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv -G CASE=10
grad_cover: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv

# Plant the test bug in a copy of the unit and check the copy differs
grad_bug: exec -expect-return 0 -- sed -f in_open.sed rtl/grad/rtm_grad.v > rtm_grad_mutant.v
grad_bug: exec -expect-stdout ^8$ -- diff rtl/grad/rtm_grad.v rtm_grad_mutant.v | wc -l
grad_bug: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/grad/files.f rtm_grad_mutant.v rtm_grad_equiv_fv.sv --top rtm_grad_equiv_fv
grad: prep -top rtm_grad_equiv_fv

memory_map

[files]
rtl
iter: formal/equiv/rtm_iter_equiv_fv.sv
iter: rtm_iter_chain_mutant.v {mutant}
grad: formal/equiv/rtm_grad_equiv_fv.sv
grad_mutant: rtm_grad_mutant.v {mutant}

[file in_open.sed]
s/^module rtm_grad #(/module rtm_grad_mutant #(/
s/^      in_open_reg <= 1'b0;/      in_open_reg <= 1'b1;/
