[tasks]
flop
ram
cover_flop
cover_ram

[options]
flop: mode prove
ram: mode prove
cover_flop: mode cover
cover_ram: mode cover
cover_flop: depth 16
cover_ram: depth 16

[engines]
flop: abc pdr
ram: abc pdr
cover_flop: smtbmc yices
cover_ram: smtbmc yices

[script]
read -formal rtm_fifo.v
read -formal rtm_ram_1r1w.v
read -formal rtm_fifo_fv.sv
flop: chparam -set USE_RAM 0 rtm_fifo_fv
cover_flop: chparam -set USE_RAM 0 rtm_fifo_fv
ram: chparam -set USE_RAM 1 rtm_fifo_fv
cover_ram: chparam -set USE_RAM 1 rtm_fifo_fv
prep -top rtm_fifo_fv

[files]
rtl/common/rtm_fifo.v
rtl/common/rtm_ram_1r1w.v
formal/fifo/rtm_fifo_fv.sv
