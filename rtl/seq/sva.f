rtl/seq/rtm_seq_sva.sv
rtl/seq/rtm_seq_record_sva.sv
rtl/seq/rtm_seq_report_sva.sv
