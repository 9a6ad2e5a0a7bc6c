rtl/seq/rtm_seq_mul.v
rtl/seq/rtm_seq_layout.v
rtl/seq/rtm_seq_pass.v
rtl/seq/rtm_seq.v
