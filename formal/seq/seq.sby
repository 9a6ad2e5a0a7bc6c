[tasks]
windows
windows_nopost
cover

[options]
windows: mode prove
windows: depth 14
windows_nopost: mode prove
windows_nopost: depth 14
cover: mode cover
cover: depth 16

[engines]
windows: smtbmc bitwuzla
windows_nopost: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
windows: read_slang -I rtl rtl/seq/rtm_seq_window.v rtl/seq/rtm_seq_pass.v rtm_seq_plane_check.sv rtm_seq_pass_fv.sv --top rtm_seq_pass_fv
windows_nopost: read_slang -I rtl rtl/seq/rtm_seq_window.v rtl/seq/rtm_seq_pass.v rtm_seq_plane_check.sv rtm_seq_pass_fv.sv --top rtm_seq_pass_fv -G POST_EN=0
cover: read_slang -I rtl rtl/seq/rtm_seq_window.v rtl/seq/rtm_seq_pass.v rtm_seq_plane_check.sv rtm_seq_pass_fv.sv --top rtm_seq_pass_fv
prep -top rtm_seq_pass_fv

[files]
rtl
formal/seq/rtm_seq_plane_check.sv
formal/seq/rtm_seq_pass_fv.sv
