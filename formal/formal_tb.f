-f rtl/cpn_ntt_sva.f
formal/bank_access.sv
formal/lockstep.sv
formal/gate.sv
formal/resync.sv
formal/commit_gate.sv
formal/formal_tb.sv
