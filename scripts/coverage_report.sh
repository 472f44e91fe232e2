#!/usr/bin/env bash
set -euo pipefail

dir=$1
target=${2:-90}
exclusions=${3:-dv/coverage_exclusions.txt}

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
# The testbench, the RAM model and the bound checkers are left out of the figures
# (dv/tb/coverage.vlt gives them no points). The RTL is rtl/cpn_*.v and the
# functions of rtl/include. Files that hold only continuous assignments have no
# coverage points.
log=$dir/lcov.log
lcov_options=(--rc branch_coverage=1 --ignore-errors unused,unused,empty,empty)
verilator_coverage --write-info "$dir/all.info" "$dir/merged.dat"

# EXCLUSIONS
# Each line of the list names a file, a function in it and a reason. The lines
# from the function's header to its endfunction lose their line and branch data.
ranges=$dir/excluded.txt
: > "$ranges"
while read -r file name reason; do
    case $file in ''|\#*) continue ;; esac
    if [ -z "$reason" ]; then
        echo "coverage: $exclusions: no reason given for $file $name"
        exit 1
    fi
    start=$(grep -n -E "^\s*function\b.*\b$name\s*;" "$file" 2>/dev/null | cut -d: -f1)
    if [ "$(wc -w <<< "$start")" -ne 1 ]; then
        echo "coverage: $exclusions: no single function $name in $file"
        exit 1
    fi
    end=$(awk -v start="$start" 'NR > start && /^[[:space:]]*endfunction/ { print NR; exit }' "$file")
    if [ -z "$end" ]; then
        echo "coverage: $exclusions: function $name in $file has no endfunction"
        exit 1
    fi
    echo "$file $start $end" >> "$ranges"
done < "$exclusions"
awk 'FILENAME == ARGV[1] { first[$1] = first[$1] " " $2; last[$1] = last[$1] " " $3; next }
    /^SF:/ { file = substr($0, 4); sub(/^.*\/rtl\//, "rtl/", file) }
    /^(DA|BRDA):/ {
        split(substr($0, index($0, ":") + 1), field, ",")
        count = split(first[file], from, " ")
        split(last[file], to, " ")
        for (i = 1; i <= count; i++) if (field[1] >= from[i] + 0 && field[1] <= to[i] + 0) next
    }
    { print }' "$ranges" "$dir/all.info" > "$dir/kept.info"
echo "coverage: $(wc -l < "$ranges") functions excluded by $exclusions"

lcov "${lcov_options[@]}" --extract "$dir/kept.info" '*rtl/cpn_*.v' '*rtl/include/*.vh' \
    --output-file "$dir/rtl.info" \
    > "$log" 2>&1 || { cat "$log"; exit 1; }

# FIGURES BY UNIT
units="$(for file in rtl/cpn_*.v; do basename "$file" .v | cut -d_ -f1-2; done | sort -u) include"
mkdir -p "$dir/units"
printf '%-12s %-26s %s\n' unit lines branches
for unit in $units total; do
    info=$dir/rtl.info
    if [ "$unit" != total ]; then
        info=$dir/units/$unit.info
        rm -f "$info"
        patterns=("*rtl/$unit.v" "*rtl/${unit}_*.v")
        [ "$unit" = include ] && patterns=("*rtl/include/*.vh")
        lcov "${lcov_options[@]}" --extract "$dir/rtl.info" "${patterns[@]}" \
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
status=0
for kind in lines branches; do
    figure=$(sed -n "s/^ *$kind\.*: \([0-9.]*\)%.*/\1/p" <<< "$summary")
    if [ -z "$figure" ]; then
        echo "coverage: no $kind figure in the summary"
        status=1
    elif awk -v figure="$figure" -v target="$target" 'BEGIN { exit !(figure < target) }'; then
        echo "coverage: $kind at $figure %, below the target of $target %"
        status=1
    fi
done
echo "coverage: annotated source in $dir/annotated"
exit $status
