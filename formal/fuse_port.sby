[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_fuse_port_formal.sv --top kd_fuse_port_formal
prep -top kd_fuse_port_formal

[files]
rtl ../rtl
formal/kd_fuse_port_formal.sv kd_fuse_port_formal.sv
