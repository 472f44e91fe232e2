// LANE IDLE TRACE
// A bound cpn_idle_mon writes one cause a cycle while the trace is on.
typedef enum byte unsigned {
  IDLE_COMPUTE,
  IDLE_FILL,
  IDLE_TABLE,
  IDLE_RAW,
  IDLE_MULTIPLY,
  IDLE_STREAM,
  IDLE_HALF,
  IDLE_START,
  IDLE_LAST_DRAIN,
  IDLE_END,
  IDLE_OTHER,
  IDLE_CAUSES
} idle_cause_e;

bit idle_trace_on;
longint unsigned idle_trace_first;  // cycle of idle_trace[0]
idle_cause_e idle_trace[$];

function automatic string idle_cause_name(idle_cause_e cause);
  case (cause)
    IDLE_COMPUTE: return "compute issued";
    IDLE_FILL: return "waiting for fill chunks";
    IDLE_TABLE: return "waiting for twiddle entries";
    IDLE_RAW: return "read-after-write guard";
    IDLE_MULTIPLY: return "lanes taken by fill or drain multiplies";
    IDLE_STREAM: return "read slot held for a fill or drain";
    IDLE_HALF: return "waiting for a free half";
    IDLE_START: return "descriptor fetch and job start";
    IDLE_LAST_DRAIN: return "last tile draining";
    IDLE_END: return "record write and job end";
    default: return "other";
  endcase
endfunction

function automatic void idle_trace_start();
  idle_trace.delete();
  idle_trace_first = cycle;
  idle_trace_on = 1;
endfunction

// Lane cycles a cause may take in the batch of eight 2^14 tiles, from the
// cycle budget of the verification plan. Their sum stays within the limit.
function automatic longint unsigned idle_batch_budget(idle_cause_e cause);
  case (cause)
    IDLE_COMPUTE: return 57_344;
    IDLE_FILL: return 1_900;
    IDLE_TABLE: return 300;
    IDLE_RAW: return 300;
    IDLE_MULTIPLY: return 0;
    IDLE_STREAM: return 600;
    IDLE_HALF: return 0;
    IDLE_START: return 250;
    IDLE_LAST_DRAIN: return 1_900;
    IDLE_END: return 50;
    default: return 100;
  endcase
endfunction

// Cycles of each cause in [first, last), printed one line a cause, with the
// batch budget beside them when budgets is set.
function automatic void idle_trace_report(longint unsigned first, longint unsigned last, bit budgets = 0);
  longint unsigned counts[IDLE_CAUSES];
  longint unsigned index;
  idle_trace_on = 0;
  foreach (counts[cause]) counts[cause] = 0;
  if (first < idle_trace_first || last > idle_trace_first + idle_trace.size()) begin
    fail($sformatf("idle trace holds cycles %0d to %0d, not the job's %0d to %0d", idle_trace_first,
                   idle_trace_first + idle_trace.size(), first, last));
    return;
  end
  for (longint unsigned c = first; c < last; c++) begin
    index = c - idle_trace_first;
    counts[idle_trace[index]]++;
  end
  for (int cause = 0; cause < IDLE_CAUSES; cause++) begin
    string name = idle_cause_name(idle_cause_e'(cause));
    while (name.len() < 40) name = {name, " "};
    if (budgets) $display("PERF   %s %8d   budget %8d", name, counts[cause], idle_batch_budget(idle_cause_e'(cause)));
    else $display("PERF   %s %8d", name, counts[cause]);
  end
endfunction
