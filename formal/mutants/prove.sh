#!/usr/bin/env bash
# Equivalence proof of one planted fault
set -euo pipefail

if [[ $# -lt 1 ]]; then
  echo "usage: formal/mutants/prove.sh ID [WORK] [NEW_TEXT]" >&2
  exit 2
fi
id=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(realpath -m "${2:-$root/build/formal/mutants}")/$id
replacement=${3:-}
config=$root/formal/mutants/mutant_$id.eqy
jobs=${JOBS:-$(nproc)}

test -f "$config" || { echo "prove: $config is missing"; exit 1; }

# Find the row in the table
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
test -n "$row" || { echo "prove: no row $id in dv/mutants/mutants.tsv"; exit 1; }
file=$(cut -f2 <<<"$row")
line=$(cut -f3 <<<"$row")
old=$(cut -f7 <<<"$row")
new=$(cut -f8 <<<"$row")
if [[ -n $replacement ]]; then
  echo "prove: control run, line $line becomes: $replacement"
  new=$replacement
fi

# Copy the RTL twice and plant the fault in the gate copy
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/rtl"
cp -r "$root/rtl" "$work/gate/rtl"
cp -r "$root/dv/macros" "$work/gold/macros"
cp -r "$root/dv/macros" "$work/gate/macros"
OLD=$old NEW=$new LINE=$line python3 - "$work/gate/$file" <<'PYTHON'
import os
import sys
path = sys.argv[1]
lines = open(path).read().splitlines(keepends=True)
index = int(os.environ["LINE"]) - 1
text = lines[index]
if text.split("//")[0].strip() != os.environ["OLD"]:
    sys.exit(f"prove: line {index + 1} of {path} no longer holds the old text")
indent = text[:len(text) - len(text.lstrip())]
lines[index] = indent + os.environ["NEW"] + "\n"
open(path, "w").write("".join(lines))
PYTHON
echo "prove: row $id, $file:$line planted in $work/gate"

# Prove gold and gate equal
cd "$work"
if eqy -f -j "$jobs" -d eqy "$config" >eqy.log 2>&1 && grep -q 'DONE (PASS, rc=0)' eqy.log; then
  echo "prove: row $id is equivalent, see $work/eqy.log"
else
  tail -n 5 eqy.log
  echo "prove: row $id is not proved equivalent, see $work/eqy.log"
  exit 1
fi
