#!/usr/bin/env bash
# Equivalence of a netlist and its RTL
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
folder=$5
shift 5
libraries=("$@")

# Compare with a gate-level golden instead of the RTL where EQUIVALENCE_GOLDEN names one
golden=${EQUIVALENCE_GOLDEN:-}

# Keep the modules of EQUIVALENCE_BOXES as boxes on both sides
read -r -a boxes <<<"${EQUIVALENCE_BOXES:-}"

# Lay out the inputs one folder below the job, as eqcheck asks
rm -rf "$folder"
mkdir -p "$folder/in"
if [[ ${#boxes[@]} -gt 0 ]]; then
  echo "equivalence: leaving ${boxes[*]} out of the netlist as boxes"
  awk -v drop="${boxes[*]}" '
    BEGIN { n = split(drop, names, " "); for (i = 1; i <= n; i++) boxed[names[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in boxed) }
    !skip { print }
    /^endmodule/ { skip = 0 }
  ' "$netlist" >"$folder/in/net.v"
else
  cp "$netlist" "$folder/in/net.v"
fi
cp -r "$stages" "$folder/in/stages"

# Write the reference with the macros, and any listed modules, as boxes
echo "equivalence: writing the reference of $top"
library_options=()
for library in "${libraries[@]}"; do
  library_options+=(--lib "$library")
done
box_options=()
for module in "${boxes[@]}"; do
  box_options+=(--blackbox "$module")
done
gatesyn ref --top "$top" "${library_options[@]}" "${box_options[@]}" -o "$folder/in/ref.v" \
  --findings "$folder/in/ref.found" -f "$file_list"

# Let an x of the reference take any value where the RTL leaves one
golden_x=free
coarse=true
first=in/ref.v
if [[ -n $golden ]]; then
  echo "equivalence: golden is the netlist $golden"
  cp "$golden" "$folder/in/golden.v"
  first=in/golden.v
  coarse=false
elif grep -Eq '^(x|undriven|full_case|parallel_case) ' "$folder/in/ref.found"; then
  golden_x=dont_care
  echo "equivalence: the reference of $top holds x, so golden_x is dont_care"
fi

# Write the job
{
  echo "input_paths:"
  echo "  - ['$first', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libraries[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: $coarse"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIVALENCE_WALL_S:-1800}"
  echo "threads: ${EQUIVALENCE_THREADS:-4}"
} >"$folder/job.yaml"

# Prove it; only exit 0 passes
echo "equivalence: proving $top within ${EQUIVALENCE_WALL_S:-1800} s"
cd "$folder"
start=$SECONDS
status=0
eqcheck --config job.yaml || status=$?

# Write the verdict in words for the sign-off report
case $status in
  0) verdict=proved ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  3 | 4) verdict=refused ;;
  *) verdict=failed ;;
esac
printf 'equivalence %s\nequivalence_seconds %d\n' "$verdict" "$((SECONDS - start))" >equivalence.txt
echo "equivalence: $top $verdict, exit $status"
exit $status
