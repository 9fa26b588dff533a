[tasks]
d1
d3

[options]
mode prove

[engines]
abc pdr

[script]
d1: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_fifo_formal.sv --top kd_fifo_formal -G DEPTH=1 -G WIDTH=2
d3: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_fifo_formal.sv --top kd_fifo_formal -G DEPTH=3 -G WIDTH=3
prep -top kd_fifo_formal

[files]
rtl ../rtl
formal/kd_fifo_formal.sv kd_fifo_formal.sv
