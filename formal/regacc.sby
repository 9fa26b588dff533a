[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_regacc_formal.sv --top kd_regacc_formal
prep -top kd_regacc_formal

[files]
rtl ../rtl
formal/kd_regacc_formal.sv kd_regacc_formal.sv
