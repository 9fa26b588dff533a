[tasks]
full
small

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
full: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_sum_formal.sv --top kd_sched_sum_formal -G JOBS=16
small: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_sum_formal.sv --top kd_sched_sum_formal -G JOBS=4
prep -top kd_sched_sum_formal

[files]
rtl ../rtl
formal/kd_sched_sum_formal.sv kd_sched_sum_formal.sv
