#!/bin/sh
# equiv.sh top parameters file_list libs boxes stages netlist work result wall threads
top=$1 parameters=$2 list=$3 libs=$4 boxes=$5 stages=$6 netlist=$7 work=$8 result=$9
shift 9
wall=$1 threads=$2

set -u
rm -rf "$work"
mkdir -p "$work/in" "$(dirname "$result")"
work=$(cd "$work" && pwd -P)
result=$(cd "$(dirname "$result")" && pwd -P)/$(basename "$result")

# the reference, with the same parameters, libraries and boxes as synthesis
set --
for parameter in $parameters; do set -- "$@" -G "$parameter"; done
lib_list=
for lib in $libs; do
  set -- "$@" --lib "$lib"
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$work/in/$name" ;;
    *) cp "$lib" "$work/in/$name" ;;
  esac
  lib_list="$lib_list${lib_list:+, }'in/$name'"
done
for box in $boxes; do set -- "$@" --blackbox "$box"; done
if ! gatesyn ref --top "$top" "$@" --findings "$work/in/findings.txt" -o "$work/in/ref.v" \
    -F "$list" > "$work/ref.log" 2>&1; then
  echo "failed: no reference (ref.log)" > "$result"
  exit 1
fi
test -f "$work/in/ref.v.boxes" || : > "$work/in/ref.v.boxes"

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
JOB

cd "$work"
eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
if [ $status -eq 0 ]; then
  echo "proved" > "$result"
else
  echo "failed: exit $status (eqcheck.log)" > "$result"
fi
exit $status
