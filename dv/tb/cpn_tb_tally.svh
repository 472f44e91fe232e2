// FAULT SUMMARY OF ONE TEST
class cpn_fault_tally;
  string name;
  int unsigned injections;  // faults applied: words upset, results forced, bits diverged, error responses
  int unsigned jobs_injected;
  int unsigned flagged;  // injected jobs whose record shows a detected error
  int unsigned corrected;  // record CORRECTED, summed
  int unsigned error_records;
  int unsigned ok_exact;
  int unsigned failed;
  int unsigned ok_wrong;

  function new(string name);
    this.name = name;
  endfunction

  // Every checked job goes through here, injected or not.
  function void note(cpn_job job, int injected, int wrong, int records);
    bit [7:0] status;
    bit [15:0] flags;
    status = job.record[CPN_C_STATUS_LSB+:8];
    flags = job.record[CPN_C_FLAGS_LSB+:16];
    injections += injected;
    error_records += records;
    corrected += job.record[CPN_C_CORRECTED_LSB+:32];
    if (injected > 0) begin
      jobs_injected++;
      if (status != CPN_ST_OK || job.record[CPN_C_RETRIES_LSB+:32] != 0 || (flags & ~16'h1) != 0) flagged++;
    end
    if (status != CPN_ST_OK) failed++;
    else if (wrong == 0 && job.expected.size() > 0) ok_exact++;
    else ok_wrong++;
  endfunction

  function void report();
    $display("FAULTS %s: injections %0d in %0d jobs, flagged %0d, corrected %0d, error records %0d, jobs OK exact %0d, jobs failed %0d, jobs OK with wrong data %0d",
             name, injections, jobs_injected, flagged, corrected, error_records, ok_exact, failed, ok_wrong);
    if (ok_wrong != 0) fail($sformatf("%0d jobs ended OK with wrong data", ok_wrong));
    if (injections == 0) fail("no fault was injected");
  endfunction
endclass
