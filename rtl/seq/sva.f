rtl/seq/rtm_seq_sva.sv
rtl/seq/rtm_seq_saved_sva.sv
rtl/seq/rtm_seq_record_sva.sv
rtl/seq/rtm_seq_report_sva.sv
formal/seq/rtm_seq_plane_check.sv
formal/seq/rtm_seq_window_sva.sv
rtl/seq/rtm_seq_sched_sva.sv
