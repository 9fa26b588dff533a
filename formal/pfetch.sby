[tasks]
prove
cover
small
small_cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
small: mode prove
small: depth 4
small_cover: mode cover
small_cover: depth 45

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_pfetch_formal.sv --top kd_pfetch_formal
cover: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_pfetch_formal.sv --top kd_pfetch_formal
small: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_pfetch_formal.sv --top kd_pfetch_formal -G MAX_OUTSTANDING=4 -G BUFFER_DEPTH=32
small_cover: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_top.f formal/kd_pfetch_formal.sv --top kd_pfetch_formal -G MAX_OUTSTANDING=4 -G BUFFER_DEPTH=32 -G COVER_FULL_DATA=1
prep -top kd_pfetch_formal
cutpoint w:u_dut.pb_rdata
opt_clean

[files]
rtl ../rtl
formal/kd_pfetch_formal.sv kd_pfetch_formal.sv
