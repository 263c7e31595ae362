#!/usr/bin/env bash
# Prove a table row equivalent to the original design
#
# Usage: prove.sh ID   (runs dv/mutants/equiv/ID.eqy on a fresh gold and gate copy)
set -eu
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
BUILD=${BUILD:-$ROOT/build/mutants}
id=$1
work=$BUILD/equiv-$id

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
[ -n "$row" ] || { echo "prove: no row $id"; exit 2; }
IFS=$'\t' read -r _ unit _ file line _ old new _ _ <<< "$row"
echo "prove: $id ($unit) $file:$line"

# Make the gold and the gate copy
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for side in gold gate; do
  mkdir -p "$work/$side/dv"
  cp -r "$ROOT/rtl" "$work/$side/"
  cp -r "$ROOT/dv/ram_models" "$work/$side/dv/"
done
current=$(sed -n "${line}p" "$work/gate/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
[ "$current" = "$old" ] || { echo "prove: line gone"; exit 2; }
OLD="$old" NEW="$new" LINE="$line" python3 - "$work/gate/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
text = lines[index]
lines[index] = text[: len(text) - len(text.lstrip())] + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
diff "$work/gold/$file" "$work/gate/$file" || true

# Run the equivalence check from the copy's folder
cp "$ROOT/dv/mutants/equiv/$id.eqy" "$work/"
cd "$work"
if eqy -f -d run "$id.eqy" > eqy.log 2>&1; then
  echo "prove: $id PASS (equivalent), log $work/eqy.log"
else
  tail -20 eqy.log
  echo "prove: $id FAIL, log $work/eqy.log"
  exit 1
fi
