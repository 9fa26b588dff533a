[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_rsp_sink_formal.sv --top kd_rsp_sink_formal
prep -top kd_rsp_sink_formal
cutpoint w:u_dut.ram_rdata
opt_clean

[files]
rtl ../rtl
formal/kd_rsp_sink_formal.sv kd_rsp_sink_formal.sv
