[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_skid_formal.sv --top kd_skid_formal
prep -top kd_skid_formal

[files]
rtl ../rtl
formal/kd_skid_formal.sv kd_skid_formal.sv
