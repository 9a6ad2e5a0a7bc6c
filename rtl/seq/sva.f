rtl/seq/rtm_seq_sva.sv
