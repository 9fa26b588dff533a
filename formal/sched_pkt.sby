[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_sched_pkt_formal.sv --top kd_sched_pkt_formal
prep -top kd_sched_pkt_formal

[files]
rtl ../rtl
formal/kd_sched_pkt_formal.sv kd_sched_pkt_formal.sv
