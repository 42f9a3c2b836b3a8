#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to mutants.tsv
#
# Usage: dv/mutants/draw.sh [--lines FIRST-LAST]... [--match REGEX] UNIT COUNT [TEST]
#
# Lines come from the unit's committed RTL, shuffled by shuf with the fixed
# random source random.bin (64 KiB made once by
# `openssl enc -aes-128-ctr -nosalt -pbkdf2 -pass pass:copertino-mutants </dev/zero | head -c 65536`).
# TEST defaults to unit:UNIT when the unit has its own testbench.
# --lines and --match aim a draw at one area of a unit: only candidate lines
# inside one of the ranges (of any of the unit's files), and whose text
# matches the extended regular expression, are drawn from.
set -euo pipefail

cd "$(dirname "$0")/../.."
here=dv/mutants
table=$here/mutants.tsv
random_source=$here/random.bin

usage() {
  echo "usage: $0 [--lines FIRST-LAST]... [--match REGEX] UNIT COUNT [TEST]" >&2
  exit 2
}

ranges=
pattern=
while [[ ${1:-} == --* ]]; do
  case $1 in
    --lines)
      [[ ${2:-} =~ ^[0-9]+-[0-9]+$ ]] || usage
      ranges="$ranges $2"
      shift 2
      ;;
    --match)
      [[ -n ${2:-} ]] || usage
      pattern=$2
      shift 2
      ;;
    *) usage ;;
  esac
done
if [[ $# -lt 2 || $# -gt 3 ]]; then
  usage
fi
unit=$1
count=$2
test=${3:-}

# Unit files
case $unit in
  lookup) names=(cpt_lookup cpt_lookup_slots cpt_context_table) ;;
  page_tlb) names=(cpt_page_tlb cpt_page_tlb_inv cpt_page_tlb_inv_match cpt_giga_array) ;;
  page_walker) names=(cpt_page_walker cpt_walk_step cpt_walk_probe cpt_fill_queue) ;;
  range_tlb) names=(cpt_range_tlb cpt_plru_tree) ;;
  ring_node) names=(cpt_ring_node cpt_regs) ;;
  persist_*) names=("persist/cpt_$unit") ;;
  *) names=("cpt_$unit") ;;
esac
package=rtl/cpt_pkg.sv
if [[ $unit == persist_* ]]; then
  package=rtl/persist/cpt_persist_pkg.sv
fi
files=()
for name in "${names[@]}"; do
  file=rtl/$name.sv
  if ! git ls-files --error-unmatch "$file" >/dev/null 2>&1; then
    echo "$file is not committed" >&2
    exit 1
  fi
  files+=("$file")
done

if [[ -z $test ]]; then
  if git ls-files --error-unmatch "dv/unit/$unit/tb.f" >/dev/null 2>&1; then
    test=unit:$unit
  else
    echo "no testbench dv/unit/$unit/tb.f: name a top-level test" >&2
    exit 1
  fi
fi

if [[ ! -f $table ]]; then
  echo "$table is missing (its header is written by hand)" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines: file, line, kind, fault, old text, new text
perl "$here/faults.pl" "$package" "${files[@]}" >"$work/all"

# Area of the draw
RANGES=$ranges PATTERN=$pattern awk -F '\t' '
  BEGIN { n = split(ENVIRON["RANGES"], list, " ") }
  {
    inside = n == 0
    for (i = 1; i <= n; i++) {
      split(list[i], bounds, "-")
      if ($2 + 0 >= bounds[1] + 0 && $2 + 0 <= bounds[2] + 0) inside = 1
    }
    if (inside && (ENVIRON["PATTERN"] == "" || $5 ~ ENVIRON["PATTERN"])) print
  }' "$work/all" >"$work/candidates"

# Lines already in the table are not drawn again, also where they have moved
awk -F '\t' '!/^#/ && $1 != "id" { print $3 "\t" $5 }' "$table" | sort -u >"$work/taken"
awk -F '\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $5) in taken)' \
  "$work/taken" "$work/candidates" >"$work/free"

# Keep the table at half control logic
read -r control data < <(awk -F '\t' '!/^#/ && $1 != "id" { n[$7]++ }
  END { print n["control"] + 0, n["data"] + 0 }' "$table")
want_control=0
want_data=0
for ((i = 0; i < count; i++)); do
  if ((control + want_control <= data + want_data)); then
    want_control=$((want_control + 1))
  else
    want_data=$((want_data + 1))
  fi
done

awk -F '\t' '$3 == "control"' "$work/free" >"$work/control"
awk -F '\t' '$3 == "data"' "$work/free" >"$work/data"
have_control=$(wc -l <"$work/control")
have_data=$(wc -l <"$work/data")
if ((have_control < want_control)); then
  want_data=$((want_data + want_control - have_control))
  want_control=$have_control
fi
if ((have_data < want_data)); then
  want_control=$((want_control + want_data - have_data))
  want_data=$have_data
fi
if ((have_control < want_control)); then
  echo "too few lines: $have_control control, $have_data data" >&2
  exit 1
fi

{
  shuf --random-source="$random_source" -n "$want_control" "$work/control"
  shuf --random-source="$random_source" -n "$want_data" "$work/data"
} >"$work/drawn"

# Append with the next free ids
last=$(awk -F '\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
  END { print max + 0 }' "$table")
awk -F '\t' -v OFS='\t' -v next_id="$last" -v unit="$unit" -v test="$test" \
  '{ next_id++; printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", next_id, unit, $1, $2, $5, $6, $3, test }' \
  "$work/drawn" >>"$table"

tail -n "$count" "$table"
