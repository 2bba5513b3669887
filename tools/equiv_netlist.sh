#!/bin/bash
# Equivalence of a netlist with its RTL:
#   tools/equiv_netlist.sh FOLDER TOP NETLIST STAGES CLOCKS LIBERTY_FILES -- SOURCES..
# CLOCKS and LIBERTY_FILES are lists in one word each, separated by spaces.
# The RTL reads the macro Liberty files too, so that its macros are boxes with
# the same pins as in the netlist.
set -u

if [ $# -lt 8 ] || [ "$7" != "--" ]; then
  echo "equiv_netlist.sh: FOLDER TOP NETLIST STAGES CLOCKS LIBERTY_FILES -- SOURCES.." >&2
  exit 2
fi
folder=$1 top=$2 netlist=$3 stages=$4 clocks=$5 libraries=$6
shift 7

rm -rf "$folder"
mkdir -p "$folder/work"
cp "$netlist" "$folder/work/net.v" || exit 1
cp -r "$stages" "$folder/work/stages" || exit 1

macro_libs=()
for lib in $libraries; do
  case $(basename "$lib") in
    fake*) macro_libs+=(--lib "$lib") ;;
  esac
done
if ! gatesyn ref --top "$top" "${macro_libs[@]}" --findings "$folder/findings.txt" \
    -o "$folder/work/ref.v" "$@" 2> "$folder/ref.log"; then
  grep -h '^ERROR' "$folder/ref.log"
  exit 1
fi
if grep -v '^\(wire\|module\|file\|memory\|box\|x\) ' "$folder/findings.txt"; then
  echo "equiv_netlist.sh: the reference has findings that the job does not handle"
  exit 1
fi

# Where the RTL gives x (a constant x or a read past an array's end), an x of
# the reference may stand for any value, as in the whole-build check
golden_x=free
if grep -q '^x ' "$folder/findings.txt"; then
  grep -h '^x ' "$folder/findings.txt"
  golden_x=dont_care
fi

quoted() {
  local list="" word
  for word in $1; do
    list="$list${list:+, }'$word'"
  done
  echo "[$list]"
}
clock_count=$(echo $clocks | wc -w)
{
  echo "input_paths:"
  echo "  - ['work/ref.v', 'work/ref.v.boxes']"
  echo "  - ['work/net.v', 'work/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quoted "$libraries")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: $(quoted "$clocks")"
  if [ "$clock_count" -gt 1 ]; then
    echo "control_rule: off"
  fi
  echo "hints: ['work/stages']"
  echo "threads: ${SYNTH_THREADS:-2}"
  echo "budget_wall_s: 1800"
} > "$folder/job.yaml"

cd "$folder" && eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
grep -h 'Verdict' eqcheck.log || echo "equiv_netlist.sh: no verdict from the check"
exit $status
