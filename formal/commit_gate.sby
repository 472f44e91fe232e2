[tasks]
rb
rb_reopen

[options]
mode prove

[engines]
abc pdr

[script]
rb: read_slang -D FORMAL -I rtl/include rtl/cpn_rb.v commit_gate.sv --top formal_commit_gate
rb_reopen: read_slang -D FORMAL -I rtl/include rtl/cpn_rb.v commit_gate.sv --top formal_commit_gate -G REOPEN=1
prep
techmap t:$shiftx
setundef -anyseq

[files]
commit_gate.sv
rtl ../rtl
