#!/usr/bin/env bash
# Line and branch coverage of the RTL over the test runs of make test
set -euo pipefail

cd "$(dirname "$0")/../.."
: "${RUNS:?}" "${VERILATOR_BUILD:?}" "${RUN_OPTS:?}"
: "${TESTS_LIST:?}" "${TOP_TB_LIST:?}" "${RING_LIST:?}" "${RING_TB_LIST:?}"
: "${PERSIST_TESTS_LIST:?}" "${PERSIST_TB_LIST:?}"
BUILD_DIR=${BUILD_DIR:-build/coverage}
JOBS=${JOBS:-$(nproc)}
RUN_LIMIT=${RUN_LIMIT:-900}
BUILD_LIMIT=${BUILD_LIMIT:-1800}
MODEL_CFLAGS=${MODEL_CFLAGS:-}
PERSIST_MODEL_CFLAGS=${PERSIST_MODEL_CFLAGS:-}
export BUILD_DIR RUN_LIMIT BUILD_LIMIT VERILATOR_BUILD RUN_OPTS TESTS_LIST TOP_TB_LIST RING_LIST RING_TB_LIST \
  PERSIST_TESTS_LIST PERSIST_TB_LIST MODEL_CFLAGS PERSIST_MODEL_CFLAGS

command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage is not on PATH" >&2; exit 1; }

rm -rf "$BUILD_DIR/builds" "$BUILD_DIR/runs" "$BUILD_DIR/annotated"
mkdir -p "$BUILD_DIR/builds" "$BUILD_DIR/runs"

# Verilator runs its make in the build folder, so the objects it links are
# named by absolute path, and BUILD_DIR may be either form
BUILD_DIR=$(realpath "$BUILD_DIR")

# Verilator build of one testbench: unit.NAME, top, ring16 or persist
build() {
  local name=$1 dir=$BUILD_DIR/builds/$1
  local log=$dir.log status=$dir.status
  local verilator
  eval "verilator=($VERILATOR_BUILD)"
  mkdir -p "$dir"
  if [[ $name == unit.* ]]; then
    local unit=${name#unit.}
    if [[ ! -f dv/unit/$unit/tb.f ]]; then
      echo "missing dv/unit/$unit/tb.f" >"$status"
      return
    fi
    if timeout "$BUILD_LIMIT" "${verilator[@]}" -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" \
      -Mdir "$dir" -o sim >"$log" 2>&1; then
      echo ok >"$status"
    else
      echo "build failed, see $log" >"$status"
    fi
    return
  fi

  # The C model files of a full-chip list are compiled as C, as in make test
  local list top cflags=$MODEL_CFLAGS includes=(-CFLAGS "-I$PWD/dv/model")
  case $name in
    top) list=$TOP_TB_LIST top=tb_top ;;
    ring16) list=$RING_TB_LIST top=tb_ring16 ;;
    *)
      list=$PERSIST_TB_LIST top=tb_persist cflags=$PERSIST_MODEL_CFLAGS
      includes=(-CFLAGS "-I$PWD/dv/persist" -CFLAGS "-I$PWD/dv/persist/model")
      ;;
  esac
  if [[ ! -f $list ]]; then
    echo "missing $list" >"$status"
    return
  fi
  mkdir -p "$dir/model"
  local source
  for source in $(grep -E '\.c[[:space:]]*$' "$list" || true); do
    # shellcheck disable=SC2086
    if ! cc $cflags -c -o "$dir/model/$(basename "$source" .c).o" "$source" >>"$log" 2>&1; then
      echo "model build failed, see $log" >"$status"
      return
    fi
  done
  grep -vE '\.(c|cc|cpp)[[:space:]]*$' "$list" >"$dir/$top.f" || true
  local extra=()
  mapfile -t extra < <(ls "$dir"/model/*.o 2>/dev/null;
    grep -E '\.(cc|cpp)[[:space:]]*$' "$list" | sed "s|^|$PWD/|")
  if timeout "$BUILD_LIMIT" "${verilator[@]}" -f "$dir/$top.f" "${extra[@]}" \
    "${includes[@]}" --top-module "$top" -Mdir "$dir" -o sim >>"$log" 2>&1; then
    echo ok >"$status"
  else
    echo "build failed, see $log" >"$status"
  fi
}

# Tests list of a run word
list_of() {
  case $1 in
    ring16*) echo "$RING_LIST" ;;
    persist*) echo "$PERSIST_TESTS_LIST" ;;
    *) echo "$TESTS_LIST" ;;
  esac
}

# One run: unit.NAME, top.NAME.SEED, ring16.NAME.SEED, persist.NAME.SEED, or
# a word that make test fails outright (an unreadable or missing tests list).
# Writes NAME SEED PASS|FAIL DETAIL to the run's .res file.
run() {
  local word=$1 base=$BUILD_DIR/runs/$1
  local log=$base.log dat=$base.dat result=$base.res
  local name seed build_name list plusargs=()
  case $word in
    unit.*)
      name=unit:${word#unit.}
      seed=1
      build_name=$word
      plusargs=(+seed=1)
      ;;
    top.* | ring16.* | persist.*)
      build_name=${word%%.*}
      local stem=${word#*.}
      name=${stem%.*}
      seed=${stem##*.}
      list=$(list_of "$word")
      read -r -a plusargs < <(awk -v n="$name" -v s="$seed" '{ sub(/#.*/, "") }
        $1 == n && $2 == s { for (i = 3; i <= NF; i++) printf "%s ", $i; exit }' "$list")
      plusargs=(+test="$name" +seed="$seed" "${plusargs[@]}")
      [[ $build_name == top ]] || name=$build_name:$name
      ;;
    *bad.*)
      printf '%s\t-\tFAIL\tline %s is not NAME SEED [PLUSARGS]\n' "$(list_of "$word")" "${word#*bad.}" \
        >"$result"
      return
      ;;
    *)
      printf '%s\t-\tFAIL\tmissing\n' "$(list_of "$word")" >"$result"
      return
      ;;
  esac

  local status
  status=$(cat "$BUILD_DIR/builds/$build_name.status" 2>/dev/null || echo "not built")
  if [[ $status != ok ]]; then
    printf '%s\t%s\tFAIL\t%s\n' "$name" "$seed" "$status" >"$result"
    return
  fi

  local options rc=0 detail=
  options=$(eval "echo \"$RUN_OPTS\"")
  # shellcheck disable=SC2086
  timeout "$RUN_LIMIT" "$BUILD_DIR/builds/$build_name/sim" $options "${plusargs[@]}" +verilator+coverage+file+"$dat" \
    >"$log" 2>&1 || rc=$?
  if [[ $rc -eq 124 ]]; then
    detail="wall-clock limit of $RUN_LIMIT s"
  elif [[ $rc -ne 0 ]]; then
    detail="exit $rc"
  elif ! grep -q 'TEST PASSED' "$log"; then
    detail="no TEST PASSED"
  elif [[ ! -s $dat ]]; then
    detail="no coverage data"
  fi
  printf '%s\t%s\t%s\t%s\n' "$name" "$seed" "$([[ -z $detail ]] && echo PASS || echo FAIL)" \
    "${detail:-$log}" >"$result"
}
export -f build run list_of

# Builds
builds=()
for word in $RUNS; do
  case $word in
    unit.*) builds+=("$word") ;;
    top.* | ring16.* | persist.*) builds+=("${word%%.*}") ;;
  esac
done
mapfile -t builds < <(printf '%s\n' "${builds[@]}" | sort -u)
echo "coverage: ${#builds[@]} builds, $(wc -w <<<"$RUNS") runs"
printf '%s\n' "${builds[@]}" | xargs -P "$JOBS" -I{} bash -c 'build "$1"' _ {}

# Runs
# shellcheck disable=SC2086
printf '%s\n' $RUNS | xargs -P "$JOBS" -I{} bash -c 'run "$1"' _ {}

# Known failures, as make test reads them: NAME REASON
declare -A known=()
if [[ -n ${KNOWN_LIST:-} && -f $KNOWN_LIST ]]; then
  while read -r name reason; do
    if [[ -n $reason ]]; then known[$name]=$reason; fi
  done < <(sed -e 's/#.*//' "$KNOWN_LIST")
fi

failed=0
for word in $RUNS; do
  result=$BUILD_DIR/runs/$word.res
  if [[ ! -f $result ]]; then
    printf 'FAIL  %s: did not run\n' "$word"
    failed=1
    continue
  fi
  IFS=$'\t' read -r name seed outcome detail <"$result"
  label=$name
  [[ $name == unit:* || $seed == - ]] || label="$name seed=$seed"
  if [[ $outcome == PASS ]]; then
    printf 'PASS  %s\n' "$label"
  elif [[ -n ${known[$name]:-} ]]; then
    printf 'KNOWN FAIL  %s: %s (%s)\n' "$label" "$detail" "${known[$name]}"
  else
    printf 'FAIL  %s: %s\n' "$label" "$detail"
    failed=1
  fi
done

# Merge and report, from passing runs only
data=()
for result in "$BUILD_DIR"/runs/*.res; do
  if [[ $(cut -f3 "$result") == PASS ]]; then
    data+=("${result%.res}.dat")
  fi
done
if ((${#data[@]} == 0)); then
  echo "coverage: no run passed, so there is no coverage data" >&2
  exit 1
fi
verilator_coverage --write "$BUILD_DIR/merged.dat" "${data[@]}" >"$BUILD_DIR/merge.log" 2>&1 || {
  cat "$BUILD_DIR/merge.log"
  echo "coverage: merge failed" >&2
  exit 1
}
verilator_coverage --annotate "$BUILD_DIR/annotated" "$BUILD_DIR/merged.dat" >"$BUILD_DIR/annotate.log" 2>&1 || {
  cat "$BUILD_DIR/annotate.log"
  echo "coverage: annotation failed" >&2
  exit 1
}

rc=0
python3 dv/coverage/report.py --data "$BUILD_DIR/merged.dat" --exclusions dv/coverage/exclusions \
  --target "${TARGET:-90}" --uncovered "$BUILD_DIR/uncovered.txt" \
  $(for build in "${builds[@]}"; do
      case $build in
        top) echo "--file-list $BUILD_DIR/builds/top/tb_top.f" ;;
        ring16) echo "--file-list $BUILD_DIR/builds/ring16/tb_ring16.f" ;;
        persist) echo "--file-list $BUILD_DIR/builds/persist/tb_persist.f" ;;
        *) echo "--file-list dv/unit/${build#unit.}/tb.f" ;;
      esac
    done) | tee "$BUILD_DIR/report.txt" || rc=1

if ((failed)); then
  echo "coverage: a build or run failed, so the figures above leave its data out"
  exit 1
fi
exit "$rc"
