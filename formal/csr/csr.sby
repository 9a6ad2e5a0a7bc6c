[tasks]
queues prove_tasks
fields prove_tasks
queues_ctx1 prove_tasks
fields_ctx1 prove_tasks
cover

[options]
prove_tasks: mode prove
prove_tasks: depth 4
cover: mode cover
cover: depth 40

[engines]
prove_tasks: smtbmc yices
cover: smtbmc yices

[script]
queues: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/csr/files.f rtm_csr_fv.sv --top rtm_csr_fv
cover: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/csr/files.f rtm_csr_fv.sv --top rtm_csr_fv
fields: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/csr/files.f rtm_csr_fv.sv --top rtm_csr_fv -G DESC_LSB=567 -G DESC_BITS=16 -G CMPL_WORD=6
queues_ctx1: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/csr/files.f rtm_csr_fv.sv --top rtm_csr_fv -G PAGE=1 -G CMPL_WORD=7
fields_ctx1: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/csr/files.f rtm_csr_fv.sv --top rtm_csr_fv -G PAGE=1 -G DESC_LSB=567 -G DESC_BITS=16 -G CMPL_WORD=8
prep -top rtm_csr_fv

[files]
rtl
formal/csr/rtm_csr_fv.sv
