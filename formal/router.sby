[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_net_router.f formal/kd_net_router_formal.sv --top kd_net_router_formal
prep -top kd_net_router_formal

[files]
rtl ../rtl
formal/kd_net_router_formal.sv kd_net_router_formal.sv
