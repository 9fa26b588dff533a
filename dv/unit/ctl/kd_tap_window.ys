# =============================================================================
# kd_tap_window.ys : kd_tap netlist with window flop models, for ctl-xing
# =============================================================================
# Run from the repository root. MFR_ID is the MFR of tb_kd_tap.

read_slang -D SYNTHESIS -G MFR_ID=291 rtl/pkg/kd_pkg.sv rtl/pkg/kd_ctl_pkg.sv rtl/common/kd_sync.sv rtl/common/kd_rst_sync.sv rtl/tap/kd_tap.sv --top kd_tap
hierarchy -top kd_tap
proc
flatten
opt
techmap
opt -fast
dffunmap
opt_clean

# Every flop becomes a window model
chtype -map $_DFF_P_   kd_win_dff_p
chtype -map $_DFF_N_   kd_win_dff_n
chtype -map $_DFF_PN0_ kd_win_dff_pn0
chtype -map $_DFF_PN1_ kd_win_dff_pn1
chtype -map $_DFF_PP0_ kd_win_dff_pp0
chtype -map $_DFF_PP1_ kd_win_dff_pp1
chtype -map $_DFF_NN0_ kd_win_dff_nn0
chtype -map $_DFF_NN1_ kd_win_dff_nn1
chtype -map $_DFF_NP0_ kd_win_dff_np0
chtype -map $_DFF_NP1_ kd_win_dff_np1
select -assert-none t:$_DFF* t:$_SDFF* t:$_ALDFF* t:$_DLATCH* t:$_SR_* t:$_FF_ t:$dff* t:$adff* t:$dlatch*
select -assert-any t:kd_win_dff_*
