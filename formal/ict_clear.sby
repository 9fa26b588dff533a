[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_ict_clear_formal.sv --top kd_ict_clear_formal
prep -top kd_ict_clear_formal

[files]
rtl ../rtl
formal/kd_ict_clear_formal.sv kd_ict_clear_formal.sv
