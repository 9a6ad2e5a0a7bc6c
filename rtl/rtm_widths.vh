// Rotuma-OFA packed bus widths
//
// Port declarations cannot see the localparams of rtm_defs.vh, which is
// included inside module bodies, so the widths of the packed buses between
// units are macros here. rtm_defs.vh takes its widths from them and derives
// the field positions, and rtm_width_check refuses a build whose fields do
// not fill each bus exactly.

`ifndef RTM_WIDTHS_VH
`define RTM_WIDTHS_VH

`define RTM_NUM_CTX 2
`define RTM_DESC_W 583
`define RTM_CMPL_W 288
`define RTM_PCFG_W 205
`define RTM_SETUP_W 238

`endif
