#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 4 ]; then
    echo "usage: $0 TOP FILELIST SDC OUTDIR [-G NAME=VALUE]... [--effort LEVEL] [--lib MACRO.lib]..." >&2
    exit 2
fi
top=$1
filelist=$2
sdc=$3
outdir=$4
shift 4

for input in "$filelist" "$sdc"; do
    if [ ! -f "$input" ]; then
        echo "synthesis: missing $input" >&2
        exit 1
    fi
done
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"

# ASAP7 SLOW CORNER, RVT, NLDM
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
std_libs=(
    "$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
    "$libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
    "$libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
    "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
    "$libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
dont_use=('*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*')

# Standard cells go first because the first library sets the time unit.
args=(--top "$top" --sdc "$sdc" --same-polarity
      --threads "$(nproc)" --stat "$outdir/stat.txt" -o "$outdir/$top.v")
for lib in "${std_libs[@]}"; do
    args+=(--lib "$lib")
done
for pattern in "${dont_use[@]}"; do
    args+=(--dont-use "$pattern")
done

macro_libs=()
while [ $# -gt 0 ]; do
    case $1 in
        -G) args+=(-G "$2"); shift 2 ;;
        --effort) args+=(--effort "$2"); shift 2 ;;
        --lib) macro_libs+=(--lib "$2"); shift 2 ;;
        *) echo "synthesis: unknown option $1" >&2; exit 2 ;;
    esac
done

mkdir -p "$outdir"
log=$outdir/synth.log
status=0
gatesyn "${args[@]}" "${macro_libs[@]}" -f "$filelist" >"$log" 2>&1 || status=$?

# SUMMARY
grep -E '^(ERROR|Error)|\[FLOW-04[02]\]' "$log" || true
cells=$(sed -n 's/.*\[FLOW-040\] \([0-9,]*\) cells.*/\1/p' "$log" | tail -n 1)
spare=$(sed -n 's/.*\[FLOW-040\].* met with \([0-9.,]*\) ps to spare.*/\1/p' "$log" | tail -n 1)
short=$(sed -n 's/.*\[FLOW-040\].* missed by \([0-9.,]*\) ps.*/\1/p' "$log" | tail -n 1)
if [ -n "$spare" ]; then
    slack=$spare
elif [ -n "$short" ]; then
    slack=-$short
else
    slack=unknown
fi
echo "$top: ${cells:-unknown} cells, worst slack $slack ps (slow corner), netlist $outdir/$top.v, log $log"
if [ "$status" -ne 0 ] || [ -z "$cells" ]; then
    echo "synthesis of $top failed, see $log" >&2
    exit 1
fi
