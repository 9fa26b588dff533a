[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_mem_collar.f formal/kd_collar_repair_formal.sv --top kd_collar_repair_formal
prep -top kd_collar_repair_formal

[files]
rtl ../rtl
formal/kd_collar_repair_formal.sv kd_collar_repair_formal.sv
