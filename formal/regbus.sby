[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_regbus_formal.sv --top kd_regbus_formal
prep -top kd_regbus_formal

[files]
rtl ../rtl
formal/kd_regbus_formal.sv kd_regbus_formal.sv
