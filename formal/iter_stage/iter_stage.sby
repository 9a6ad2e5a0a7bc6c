[tasks]
w4h2 control
w4h3 control
w6h3 control
w5h4 control
centre
cover

[options]
control: mode prove
centre: mode prove
cover: mode cover
cover: depth 60

[engines]
control: abc pdr
centre: abc pdr
cover: smtbmc yices

[script]
read -formal rtm_ram_1r1w.v
read -formal rtm_iter_stage.v
control: read -formal rtm_iter_stage_fv.sv
cover: read -formal rtm_iter_stage_fv.sv
centre: read -formal -DRTM_FV_CENTRE rtm_iter_stage_fv.sv
w4h2: chparam -set MIN_WIDTH 4 -set MAX_WIDTH 4 -set MIN_ROWS 2 -set MAX_ROWS 2 rtm_iter_stage_fv
w4h3: chparam -set MIN_WIDTH 4 -set MAX_WIDTH 4 -set MIN_ROWS 3 -set MAX_ROWS 3 rtm_iter_stage_fv
w6h3: chparam -set MIN_WIDTH 6 -set MAX_WIDTH 6 -set MIN_ROWS 3 -set MAX_ROWS 3 rtm_iter_stage_fv
w5h4: chparam -set MIN_WIDTH 5 -set MAX_WIDTH 5 -set MIN_ROWS 4 -set MAX_ROWS 4 rtm_iter_stage_fv
centre: chparam -set MIN_WIDTH 4 -set MAX_WIDTH 4 -set MIN_ROWS 2 -set MAX_ROWS 2 rtm_iter_stage_fv
prep -top rtm_iter_stage_fv

[files]
rtl/rtm_widths.vh
rtl/rtm_defs.vh
rtl/common/rtm_ram_1r1w.v
rtl/iter/rtm_iter_stage.v
formal/iter_stage/rtm_iter_stage_fv.sv
