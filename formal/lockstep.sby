[tasks]
ls_selftest
ls_t16

[options]
mode prove
ls_selftest: depth 10
ls_t16: depth 6

[engines]
smtbmc yices

[script]
ls_selftest: read_slang -D FORMAL -f rtl/cpn_ntt.f lockstep.sv --top formal_lockstep -G SHADOW=0 -G LANES=16 -G LOG_TILE=14 -G IN_W=8 -G OUT_W=9
ls_t16: read_slang -D FORMAL -f rtl/cpn_ntt.f lockstep.sv --top formal_lockstep -G LANES=16 -G LOG_TILE=14 -G IN_W=2095 -G OUT_W=2014
cutpoint w:u_ls.shadow_out
prep

[files]
lockstep.sv
rtl ../rtl
