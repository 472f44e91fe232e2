[tasks]
ls_selftest shadow_cut
ls_t4 shadow_cut
ls_t16 shadow_cut
ls_gate
ls_resync

[options]
mode prove
shadow_cut: depth 2
ls_gate: depth 3
ls_resync: depth 4

[engines]
smtbmc bitwuzla

[script]
ls_selftest: read_slang -D FORMAL -f rtl/cpn_ntt.f lockstep.sv --top formal_lockstep -G SHADOW=0 -G REQ=0 -G LANES=16 -G LOG_TILE=14 -G IN_W=8 -G OUT_W=9
# The sequencer selects its fill chunk bits above a 2^6 tile. Those selects
# are made warnings here because the cut hides the shadow units anyway.
ls_t4: read_slang -D FORMAL -f rtl/cpn_ntt.f lockstep.sv --top formal_lockstep -G LANES=4 -G LOG_TILE=6 -G IN_W=2586 -G OUT_W=2465 -Wno-range-select-reversed -Wno-range-oob
ls_t16: read_slang -D FORMAL -f rtl/cpn_ntt.f lockstep.sv --top formal_lockstep -G LANES=16 -G LOG_TILE=14 -G IN_W=2646 -G OUT_W=3105
ls_gate: read_slang -D FORMAL -f rtl/cpn_ntt.f gate.sv --top formal_ls_gate
ls_resync: read_slang -D FORMAL -f rtl/cpn_ntt.f resync.sv --top formal_ls_resync
shadow_cut: cutpoint w:u_ls.shadow_out
prep

[files]
lockstep.sv
gate.sv
resync.sv
rtl ../rtl
