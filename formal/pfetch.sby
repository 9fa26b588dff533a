[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_pfetch_formal.sv --top kd_pfetch_formal
prep -top kd_pfetch_formal
cutpoint w:u_dut.pb_rdata
opt_clean

[files]
rtl ../rtl
formal/kd_pfetch_formal.sv kd_pfetch_formal.sv
