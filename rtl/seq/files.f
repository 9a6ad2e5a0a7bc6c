rtl/seq/rtm_seq_mul.v
rtl/seq/rtm_seq_cut.v
rtl/seq/rtm_seq_term.v
rtl/seq/rtm_seq_window.v
rtl/seq/rtm_seq_layout.v
rtl/seq/rtm_seq_pass.v
rtl/seq/rtm_seq_saved.v
rtl/seq/rtm_seq_check.v
rtl/seq/rtm_seq_record.v
rtl/seq/rtm_seq_deadline.v
rtl/seq/rtm_seq_stripe.v
rtl/seq/rtm_seq_timer.v
rtl/seq/rtm_seq_report.v
rtl/seq/rtm_seq_ctrl.v
rtl/seq/rtm_seq_job.v
rtl/seq/rtm_seq_ctx.v
rtl/seq/rtm_seq_sched.v
rtl/seq/rtm_seq.v
