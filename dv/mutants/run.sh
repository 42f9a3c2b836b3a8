#!/usr/bin/env bash
# Run every mutant of mutants.tsv against its own copy of the design
#
# Needs SIM_GUARDED (the simulator hook from the make include), BUILD_DIR and
# JOBS. A mutant is killed only by a failing test: a checker, the scoreboard,
# or the cycle watchdog, which stops a run at four times the simulated time of
# the unchanged design. A build error or the wall-clock limit is an error.
# A row marked "equivalent" must survive and be proved equal to the unchanged
# module by eqy. UNITS, an extended regular expression, keeps the rows whose
# unit it matches (persist_ for the persist-ordering controller).
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
: "${SIM_GUARDED:?}"
BUILD_DIR=${BUILD_DIR:-build/mutants}
JOBS=${JOBS:-$(nproc)}
UNITS=${UNITS:-}
WALL_LIMIT=${WALL_LIMIT:-600}
export SIM_GUARDED BUILD_DIR WALL_LIMIT

# Copy of the design and testbenches
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv "$1/"
}

# Simulator arguments for a test: SEED FILELIST TOP [files and plusargs]
test_arguments() {
  local test=$1
  if [[ $test == unit:* ]]; then
    local unit=${test#unit:}
    echo "1 dv/unit/$unit/tb.f tb_$unit +seed=1"
  elif [[ $test == persist:* ]]; then
    local name=${test#persist:} line seed plusargs
    line=$(awk -v n="$name" '{ sub(/#.*/, "") } $1 == n { print; exit }' dv/persist/tests.list 2>/dev/null)
    if [[ -z $line ]]; then
      return 1
    fi
    read -r _ seed plusargs <<<"$line"
    echo "$seed dv/persist/tb.f tb_persist +test=$name +seed=$seed $plusargs"
  else
    local line seed plusargs
    line=$(awk -v n="$test" '{ sub(/#.*/, "") } $1 == n { print; exit }' dv/tests.list 2>/dev/null)
    if [[ -z $line ]]; then
      return 1
    fi
    read -r _ seed plusargs <<<"$line"
    echo "$seed dv/tb/tb.f tb_top +test=$test +seed=$seed $plusargs"
  fi
}

# Runs one test in DIR; prints the outcome line of the hook, then "wall=1" on
# the wall-clock limit
run_in() {
  local dir=$1 test=$2 limit=$3 log=$4
  local arguments
  arguments=$(cd "$dir" && test_arguments "$test") || {
    echo "built=no ended=unknown-test time=0 exit=1"
    return
  }
  # shellcheck disable=SC2086
  local rc=0
  (cd "$dir" && timeout "$WALL_LIMIT" "$SIM_GUARDED" outcome "$limit" $arguments) >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 124 ]]; then
    echo "built=yes ended=wall time=0 exit=124"
  elif [[ -f $dir/outcome ]]; then
    cat "$dir/outcome"
  else
    echo "built=unknown ended=none time=0 exit=$rc"
  fi
}

field() {
  sed -n "s/.*\\b$1=\\([^ ]*\\).*/\\1/p" <<<"$2"
}

# One mutant: writes BUILD_DIR/ID/result as "ID<TAB>RESULT<TAB>DETAIL"
run_one() {
  local id=$1
  local row unit file line old new kind test waiver
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line old new kind test waiver <<<"$row"
  local dir=$BUILD_DIR/$id
  local result=$BUILD_DIR/$id.result
  copy_tree "$dir"

  # A line that has moved is found again by its text, nearest first
  local found
  found=$(OLD_TEXT=$old awk -v n="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD_TEXT"] { distance = NR > n ? NR - n : n - NR
      if (best == "" || distance < best_distance) { best = NR; best_distance = distance } }
    END { print best }' "$dir/$file" 2>/dev/null)
  if [[ -z $found ]]; then
    printf '%s\tERROR\tthe old text is gone from %s\n' "$id" "$file" >"$result"
    return
  fi
  line=$found
  NEW_TEXT=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
    "$dir/$file" >"$dir/$file.mutant"
  mv "$dir/$file.mutant" "$dir/$file"

  local baseline limit
  baseline=$(cat "$BUILD_DIR/baseline/$(tr ':' '_' <<<"$test").time" 2>/dev/null || true)
  if [[ -z $baseline ]]; then
    printf '%s\tERROR\ttest %s does not pass on the unchanged design\n' "$id" "$test" >"$result"
    return
  fi
  limit=$((4 * baseline + 1000))

  local outcome built ended code
  outcome=$(run_in "$dir" "$test" "$limit" "$dir/test.log")
  built=$(field built "$outcome")
  ended=$(field ended "$outcome")
  code=$(field exit "$outcome")

  local status detail
  if [[ $ended == wall ]]; then
    status=ERROR detail="wall-clock limit of $WALL_LIMIT s"
  elif [[ $built != yes ]]; then
    status=ERROR detail="does not build ($ended)"
  elif [[ $ended == limit ]]; then
    status=KILLED detail="cycle watchdog"
  elif [[ $code == 0 ]] && grep -q 'TEST PASSED' "$dir/test.log"; then
    status=SURVIVED detail=
  elif [[ $ended == finish || $ended == fatal ]]; then
    status=KILLED
    detail=$(grep -m1 -E 'ERROR|FATAL|Error|Fatal|[Aa]ssert|watchdog|mismatch' "$dir/test.log" | cut -c1-100 || true)
    detail=${detail:-"exit $code, no TEST PASSED"}
  else
    status=ERROR detail="run ended by $ended"
  fi

  if [[ $waiver == equivalent ]]; then
    if [[ $status != SURVIVED ]]; then
      status=ERROR detail="marked equivalent but $status: $detail"
    elif prove_equivalent "$dir" "$file"; then
      status=EQUIVALENT detail="proved by eqy, see $dir/equivalence.log"
    else
      status=ERROR detail="not proved equivalent, see $dir/equivalence.log"
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$status" "$detail" >"$result"
}

# Equivalence of the mutated module and the unchanged one, by eqy over the
# shipped file list with the mutated module as top
prove_equivalent() {
  local dir=$1 file=$2
  local top
  top=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$file" | head -n 1)
  local list=rtl/cpt_top.f
  if [[ $file == rtl/persist/* ]]; then
    list=rtl/cpt_persist_top.f
  fi
  local gold gate
  gold=$(sed "s|^|$PWD/|" "$list" | tr '\n' ' ')
  gate=$(sed "s|^|$PWD/$dir/|" "$list" | tr '\n' ' ')
  cat >"$dir/equivalence.eqy" <<EQY
[gold]
read_slang $gold --top $top
prep -top $top

[gate]
read_slang $gate --top $top
prep -top $top

[strategy sat]
use sat
depth 2
EQY
  (cd "$dir" && TMPDIR=/tmp timeout "$WALL_LIMIT" eqy -f -j "$JOBS" -d equivalence equivalence.eqy) \
    >"$dir/equivalence.log" 2>&1
}

# Clean run of one test: records its simulated end time
run_baseline() {
  local test=$1
  local name
  name=$(tr ':' '_' <<<"$test")
  local dir=$BUILD_DIR/baseline/$name
  copy_tree "$dir"
  local outcome
  outcome=$(run_in "$dir" "$test" 0 "$dir/test.log")
  if [[ $(field built "$outcome") == yes && $(field exit "$outcome") == 0 ]] &&
    grep -q 'TEST PASSED' "$dir/test.log"; then
    field time "$outcome" >"$BUILD_DIR/baseline/$name.time"
  fi
}

case ${1:-} in
  --one)
    run_one "$2"
    exit 0
    ;;
  --baseline)
    run_baseline "$2"
    exit 0
    ;;
esac

# Table checks
if [[ ! -f $table ]]; then
  echo "FAIL mutants: $table is missing"
  exit 1
fi
bad=$(awk -F '\t' '!/^#/ && $1 != "id" && (NF != 9 || $1 !~ /^M[0-9]+$/ || $9 == "") { print NR }' "$table")
if [[ -n $bad ]]; then
  echo "FAIL mutants: unreadable rows at lines $(tr '\n' ' ' <<<"$bad")of $table"
  exit 1
fi
waivers=$(awk -F '\t' '!/^#/ && $1 != "id" && $9 != "-" && $9 != "equivalent"' "$table" | wc -l)
if ((waivers > 2)); then
  echo "FAIL mutants: $waivers waivers, at most two are allowed"
  exit 1
fi
ids=$(awk -F '\t' '!/^#/ && $1 != "id" { print $1 }' "$table")
if [[ -z $ids ]]; then
  echo "FAIL mutants: $table has no rows"
  exit 1
fi
if [[ $(sort <<<"$ids" | uniq -d) ]]; then
  echo "FAIL mutants: repeated ids in $table"
  exit 1
fi

# Rows of the chosen units
selected() {
  UNITS=$UNITS awk -F '\t' '!/^#/ && $1 != "id" && $2 ~ ENVIRON["UNITS"]' "$table"
}
ids=$(selected | cut -f1)
if [[ -z $ids ]]; then
  echo "FAIL mutants: no row of $table has a unit matching '$UNITS'"
  exit 1
fi

rm -rf "$BUILD_DIR"
mkdir -p "$BUILD_DIR/baseline"
selected | cut -f8 | sort -u | xargs -P "$JOBS" -I{} "$0" --baseline {}
xargs -P "$JOBS" -I{} "$0" --one {} <<<"$ids"

# Report
printf '%-4s %-16s %-8s %-44s %-9s %s\n' id unit kind test result detail
selected | awk -F '\t' -v dir="$BUILD_DIR" '
  {
    file = dir "/" $1 ".result"
    status = "ERROR"; detail = "no result"
    if ((getline line < file) > 0) { split(line, r, "\t"); status = r[2]; detail = r[3] }
    close(file)
    if (status == "SURVIVED" && $9 != "-" && $9 != "equivalent") { status = "WAIVED"; detail = $9 }
    printf "%-4s %-16s %-8s %-44s %-9s %s\n", $1, $2, $7, $8, status, detail
    count[status]++
  }
  END {
    printf "%d killed, %d proved equivalent, %d survived, %d waived, %d errors\n", \
      count["KILLED"], count["EQUIVALENT"], count["SURVIVED"], count["WAIVED"], count["ERROR"]
    exit (count["SURVIVED"] + count["ERROR"] > 0)
  }'
