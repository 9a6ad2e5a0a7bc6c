[tasks]
w4h2 control
w4h3 control
w8h2 control
cover

[options]
control: mode bmc
w4h2: depth 64
w4h3: depth 72
w8h2: depth 80
cover: mode cover
cover: depth 90

[engines]
control: abc bmc3
cover: smtbmc bitwuzla

[script]
w4h2: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
w4h3: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=3 -G MAX_ROWS=3 -G STALLS=0
w8h2: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=8 -G MAX_WIDTH=8 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
cover: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
prep -top rtm_iter_chain_fv
flatten
cutpoint rtm_iter_chain_fv/w:u_first.out_data_reg

[files]
rtl
formal/iter_chain/rtm_iter_chain_fv.sv
