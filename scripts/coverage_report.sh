#!/usr/bin/env bash
set -euo pipefail

dir=$1
target=${2:-90}

# MERGE
shopt -s nullglob
runs=("$dir"/data/*.dat)
if [ ${#runs[@]} -eq 0 ]; then
    echo "coverage: no coverage data in $dir/data"
    exit 1
fi
verilator_coverage --write "$dir/merged.dat" "${runs[@]}"

# ANNOTATED SOURCE
rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" \
    > "$dir/annotate.log"

# RTL ONLY
# The testbench, the RAM model and the bound checkers are left out of the figures.
# Files that hold only continuous assignments have no coverage points.
log=$dir/lcov.log
lcov_options=(--rc branch_coverage=1 --ignore-errors unused,unused,empty,empty)
verilator_coverage --write-info "$dir/all.info" "$dir/merged.dat"
lcov "${lcov_options[@]}" --extract "$dir/all.info" '*rtl/cpn_*.v' --output-file "$dir/rtl.info" \
    > "$log" 2>&1 || { cat "$log"; exit 1; }

# FIGURES BY UNIT
units=$(for file in rtl/cpn_*.v; do basename "$file" .v | cut -d_ -f1-2; done | sort -u)
mkdir -p "$dir/units"
printf '%-12s %-26s %s\n' unit lines branches
for unit in $units total; do
    info=$dir/rtl.info
    if [ "$unit" != total ]; then
        info=$dir/units/$unit.info
        rm -f "$info"
        lcov "${lcov_options[@]}" --extract "$dir/rtl.info" "*rtl/$unit.v" "*rtl/${unit}_*.v" \
            --output-file "$info" >> "$log" 2>&1 || { cat "$log"; exit 1; }
        if ! grep -q '^SF:' "$info" 2>/dev/null; then
            printf '%-12s %s\n' "$unit" "no coverage points"
            continue
        fi
    fi
    summary=$(lcov --rc branch_coverage=1 --summary "$info" 2>&1)
    for kind in lines branches; do
        figure=$(sed -n "s/^ *$kind\.*: \([0-9.]*%\) (\([0-9]*\) of \([0-9]*\).*/\1 (\2 of \3)/p" <<< "$summary")
        if [ -z "$figure" ] && grep -q "^ *$kind\.*: no data found" <<< "$summary"; then
            figure="no points"
        fi
        if [ -z "$figure" ]; then
            echo "coverage: lcov gave no $kind figure for $unit"
            echo "$summary"
            exit 1
        fi
        declare "$kind=$figure"
    done
    printf '%-12s %-26s %s\n' "$unit" "$lines" "$branches"
done

# TARGET
for kind in lines branches; do
    figure=$(sed -n "s/^ *$kind\.*: \([0-9.]*\)%.*/\1/p" <<< "$summary")
    if awk -v figure="$figure" -v target="$target" 'BEGIN { exit !(figure < target) }'; then
        echo "coverage: $kind at $figure %, below the target of $target %"
    fi
done
echo "coverage: annotated source in $dir/annotated"
