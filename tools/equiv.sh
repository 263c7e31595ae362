#!/usr/bin/env bash
# Equivalence of the netlist against the RTL
set -euo pipefail

out=build/equiv
netlist=
top=
hints=
units_only=0
threads=${EQUIV_THREADS:-4}
budget=${EQUIV_BUDGET_S:-1800}

while [ $# -gt 0 ]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --hints) hints=$2; shift 2 ;;
    --units) units_only=1; shift ;;
    *)
      echo "usage: tools/equiv.sh [--out DIR] [--units] [--netlist FILE --top TOP [--hints DIR]]"
      exit 1 ;;
  esac
done

source tools/asap7_libs.sh
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
summary=()
failed=0
passed=0
started=$SECONDS

# Write the job for the proof in folder $1 of top $2
write_job() {
  local dir=$1 unit_top=$2 ignored=$3 liberty=
  local file
  for file in "${lib_files[@]}"; do
    liberty+="${liberty:+, }'$file'"
  done
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit_top'"
    echo "verilog_design2_top: '$unit_top'"
    echo "liberty_files: [$liberty]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    if [ -d "$dir/in/st" ]; then
      echo "hints: ['in/st']"
    fi
    if [ -n "$ignored" ]; then
      echo "ignored_cells: [$ignored]"
    fi
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } > "$dir/job.yaml"
}

# Take the file list of the top
file_list=rtl/sag.f
case $top in
  sag_frer*) file_list=rtl/sag_frer.f ;;
esac

# Write the reference of $2 into folder $1, with the source options in $3
write_ref() {
  local dir=$1 unit_top=$2 extra=$3
  gatesyn ref --top "$unit_top" "${libs[@]}" $extra --threads "$threads" \
    --findings "$dir/in/findings.txt" -o "$dir/in/ref.v" -F "$file_list" > "$dir/ref.log" 2>&1
}

# Run the proof in folder $1 and record row $2 with cell count $3
run_proof() {
  local dir=$1 unit=$2 cells=$3 begin=$4 rc=0 verdict reason
  echo "equiv: $unit, proving ($cells cells)"
  (cd "$dir" && timeout $((budget + 600)) eqcheck --config job.yaml > eqcheck.out 2>&1) || rc=$?
  verdict=$(report_field "$dir" verdict)
  reason=$(report_field "$dir" why)
  case $rc in
    0)
      if [ "$verdict" = EQUIVALENT ]; then
        record "$unit" "$cells" pass "$begin" ""
        return 0
      fi
      record "$unit" "$cells" undecided "$begin" "exit 0 but the report says '$verdict'"
      rc=2 ;;
    1) record "$unit" "$cells" "not equivalent" "$begin" "$(report_differences "$dir")" ;;
    2) record "$unit" "$cells" undecided "$begin" "no answer: $reason" ;;
    3) record "$unit" "$cells" refused "$begin" "netlist refused: $reason" ;;
    4) record "$unit" "$cells" refused "$begin" "job, library or reference refused: $reason" ;;
    124) record "$unit" "$cells" undecided "$begin" "stopped after $((budget + 600)) s" ;;
    *) record "$unit" "$cells" "not run" "$begin" "checker exit $rc: $(tail -n 1 "$dir/eqcheck.out")" ;;
  esac
  return "$rc"
}

# Read one field of the checker's report
report_field() {
  python3 - "$1/report.json" "$2" <<'EOF' 2>/dev/null || echo "no report"
import json, sys
print(str(json.load(open(sys.argv[1])).get(sys.argv[2], "")).replace("\n", " ")[:160])
EOF
}

# List the first differences of the checker's report
report_differences() {
  python3 - "$1/report.json" <<'EOF' 2>/dev/null || echo "no report"
import json, sys
report = json.load(open(sys.argv[1]))
points = [str(d.get("golden", d.get("name", "?"))) for d in report["comparison"]["differences"][:3]]
print("differences at " + ", ".join(points) if points else report.get("why", ""))
EOF
}

# Add a row to the summary
record() {
  local unit=$1 cells=$2 result=$3 begin=$4 reason=$5
  summary+=("$(printf '%-22s %9s  %-15s %7d  %s' "$unit" "$cells" "$result" $((SECONDS - begin)) "$reason")")
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "equiv: $unit, $result"
}

# Count the cells of a netlist
count_cells() {
  gatesyn counts "${libs[@]}" --top "$2" "$1" 2>/dev/null | awk '$NF == "cells" { print $1; exit }' | grep . || echo "?"
}

# List the cell types of netlist $1 that no library describes
unknown_cells() {
  python3 - "$1" "${lib_files[@]}" <<'EOF'
import gzip, re, sys
known = set()
for name in sys.argv[2:]:
    opener = gzip.open if name.endswith(".gz") else open
    with opener(name, "rt") as lib:
        known.update(re.findall(r'^\s*cell\s*\(\s*"?(\w+)', lib.read(), re.M))
text = open(sys.argv[1]).read()
modules = set(re.findall(r'^\s*module\s+(\w+)', text, re.M))
words = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}
used = set(re.findall(r'^\s*([A-Za-z_]\w*)\s+(?:\\\S+|[A-Za-z_]\w*)\s*\(', text, re.M))
print("\n".join(sorted(used - known - modules - words)))
EOF
}

# Synthesize unit $1 with the source options in $3, and prove it as row $2
prove_synthesized() {
  local unit=$1 label=$2 extra=$3 begin=$SECONDS dir="$out/$2" cells
  rm -rf "$dir"
  mkdir -p "$dir/in"

  echo "equiv: $label, synthesis with stages"
  if ! gatesyn --top "$unit" "${libs[@]}" $extra --threads "$threads" "${synth_opts[@]}" \
    --stat "$dir/in/cells.txt" --stages "$dir/in/st" -o "$dir/in/net.v" -F rtl/sag.f > "$dir/synth.log" 2>&1; then
    record "$label" "?" "not run" "$begin" "synthesis failed: $(grep -m1 -i error "$dir/synth.log" || tail -n 1 "$dir/synth.log")"
    return 1
  fi
  cells=$(awk '$NF == "cells" { print $1; exit }' "$dir/in/cells.txt")

  if ! write_ref "$dir" "$unit" "$extra"; then
    record "$label" "$cells" "not run" "$begin" "reference failed: $(tail -n 1 "$dir/ref.log")"
    return 1
  fi
  write_job "$dir" "$unit" ""
  run_proof "$dir" "$label" "$cells" "$begin"
}

# List each parameter set of the units in boxes file $1 as row, module and options
unit_sets() {
  python3 - "$1" $units <<'EOF'
import re, sys
sets = {}
for line in open(sys.argv[1]):
    found = re.match(r"//\s*(\w+)__\w+:\s*(\w+)\s*#\((.*)\)\s*$", line)
    if found:
        values = []
        for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", found.group(3)):
            sized = re.fullmatch(r"\d*'s?([hdbo])([0-9a-fA-F_]+)", value)
            if sized:
                value = str(int(sized.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[sized.group(1)]))
            values.append(f"-G{name}={value}")
        sets.setdefault(found.group(2), []).append(" ".join(values))
for unit in sys.argv[2:]:
    for index, values in enumerate(sets.get(unit, [""])):
        label = unit if len(sets.get(unit, [])) < 2 else f"{unit}_{index}"
        print(label, unit, values)
EOF
}

# List the units that sag_top instantiates, by the module names of the file list
list_units() {
  local file name
  while read -r file; do
    name=$(basename "$file" .sv)
    case $name in
      *_pkg | sag_top) continue ;;
    esac
    if grep -Eq "^[[:space:]]*$name([[:space:]]|#|\$)" rtl/sag_top.sv; then
      echo "$name"
    fi
  done < rtl/sag.f
}

# Print the summary and end
finish() {
  echo
  echo "equiv: summary (seconds include synthesis and reference)"
  printf '%-22s %9s  %-15s %7s  %s\n' unit cells result seconds reason
  printf '%s\n' "${summary[@]}"
  echo "equiv: total $((SECONDS - started)) s"
  echo "equiv: $passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
}

# Prove a given netlist
if [ -n "$netlist" ]; then
  if [ -z "$top" ] || [ ! -f "$netlist" ]; then
    echo "equiv: --netlist needs a readable file and --top"
    exit 1
  fi
  begin=$SECONDS
  dir="$out/netlist_$top"
  rm -rf "$dir"
  mkdir -p "$dir/in"
  cp "$netlist" "$dir/in/net.v"
  if [ -n "$hints" ]; then
    cp -r "$hints" "$dir/in/st"
  fi

  # Drop the physical cells that no library describes
  ignored=
  for cell in $(unknown_cells "$dir/in/net.v"); do
    case $cell in
      TAPCELL* | FILLER* | DECAP*)
        ignored+="${ignored:+, }'$cell'"
        echo "equiv: $cell has no function, left out of the proof" ;;
    esac
  done

  echo "equiv: $top, reference"
  if ! write_ref "$dir" "$top" ""; then
    record "$top" "?" "not run" "$begin" "reference failed: $(tail -n 1 "$dir/ref.log")"
    finish
    exit 1
  fi
  write_job "$dir" "$top" "$ignored"
  run_proof "$dir" "$top" "$(count_cells "$dir/in/net.v" "$top")" "$begin" || true
  finish
  exit
fi

# Prove the whole block first
whole_rc=2
if [ "$units_only" -eq 0 ]; then
  whole_rc=0
  prove_synthesized sag_top sag_top "" || whole_rc=$?
  if [ "$whole_rc" -eq 0 ] || [ "$whole_rc" -eq 1 ]; then
    finish
    exit
  fi
  # Keep the whole row, but let the units decide
  failed=$((failed - 1))
  summary[-1]+=" (the units below decide)"
  echo "equiv: the whole block is undecided, going unit by unit"
fi

# Find the units
units=$(list_units)
if [ -z "$units" ]; then
  record units "?" "not run" "$SECONDS" "no unit of rtl/sag.f found in sag_top"
  finish
  exit 1
fi

# Read the parameters that sag_top gives each unit
boxes=--boxes-by-parameters
for unit in $units; do
  boxes+=" --blackbox $unit"
done
mkdir -p "$out/parameters/in"
if ! write_ref "$out/parameters" sag_top "$boxes"; then
  record units "?" "not run" "$SECONDS" "reference of the top failed: $(tail -n 1 "$out/parameters/ref.log")"
  finish
  exit 1
fi

# Prove every unit at those parameters, then the top with the units as black boxes
while read -r label unit values <&3; do
  prove_synthesized "$unit" "$label" "$values" || true
done 3< <(unit_sets "$out/parameters/in/ref.v.boxes")
prove_synthesized sag_top sag_top_glue "$boxes" || true
finish
