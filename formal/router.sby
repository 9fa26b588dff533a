[tasks]
order
bound
bound_gap3
cover

[options]
order: mode prove
order: depth 3
bound: mode prove
bound: depth 3
bound_gap3: mode prove
bound_gap3: depth 3
cover: mode cover
cover: depth 30

[engines]
order: smtbmc bitwuzla
bound: smtbmc bitwuzla
bound_gap3: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_net_router.f formal/kd_net_router_formal.sv --top kd_net_router_formal
bound: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_net_router.f formal/kd_net_router_formal.sv --top kd_net_router_formal -G BOUND_CHECK=1
bound_gap3: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_net_router.f formal/kd_net_router_formal.sv --top kd_net_router_formal -G BOUND_CHECK=1 -G READY_GAP=3
cover: read_slang -D FORMAL -D SYNTHESIS -f rtl/kd_net_router.f formal/kd_net_router_formal.sv --top kd_net_router_formal -G BOUND_CHECK=1
prep -top kd_net_router_formal

[files]
rtl ../rtl
formal/kd_net_router_formal.sv kd_net_router_formal.sv
