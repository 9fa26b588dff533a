[tasks]
full
small
small_bmc

[options]
full: mode prove
full: depth 1
small: mode prove
small: depth 1
small_bmc: mode bmc
small_bmc: depth 16

[engines]
smtbmc boolector

[script]
full: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_budget_formal.sv --top kd_sched_budget_formal -G JOBS=16
small: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_budget_formal.sv --top kd_sched_budget_formal -G JOBS=4
small_bmc: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_budget_formal.sv --top kd_sched_budget_formal -G JOBS=4
prep -top kd_sched_budget_formal

[files]
rtl ../rtl
formal/kd_sched_budget_formal.sv kd_sched_budget_formal.sv
