[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl/include rtl/cpn_rb.v commit_gate.sv --top formal_commit_gate
prep
techmap t:$shiftx
setundef -anyseq

[files]
commit_gate.sv
rtl ../rtl
