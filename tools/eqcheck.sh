#!/usr/bin/env bash
# eqcheck of a netlist against the RTL, with the synthesis hints
# Arguments: top, RTL file list, netlist, hints folder, work folder, macros,
# reset inputs (active low, may be empty). Exit 0 only on a proof of equivalence.
set -euo pipefail

if [ $# -ne 7 ]; then
  echo "usage: eqcheck.sh TOP FILE_LIST NETLIST HINTS_DIR WORK_DIR 'MACRO ..' 'RESET ..'" >&2
  exit 5
fi
top=$1
file_list=$2
netlist=$3
hints=$4
work=$5
read -r -a macros <<<"$6"
read -r -a resets <<<"$7"
tools_dir=$(cd "$(dirname "$0")" && pwd)

for path in "$file_list" "$netlist" "$hints/hints.lec"; do
  if [ ! -f "$path" ]; then
    echo "eqcheck.sh: missing $path" >&2
    exit 5
  fi
done
if [ -z "${FLOW_HOME:-}" ]; then
  echo "eqcheck.sh: FLOW_HOME is not set, so the ASAP7 libraries cannot be found" >&2
  exit 5
fi

# Inputs lie one folder below the real work folder, which eqcheck requires
rm -rf "$work"
mkdir -p "$work"/ref "$work"/net "$work"/lib
work=$(realpath "$work")
cp "$netlist" "$work"/net/netlist.v
cp -r "$hints" "$work"/hints

# Functions are the same at every corner, so the slow-corner RVT libraries
# of synthesis serve, and the macros are compared at their pins
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)
for macro in "${macros[@]}"; do
  libs+=("$macro.lib")
done
lib_args=()
lib_names=()
for name in "${libs[@]}"; do
  plain=${name%.gz}
  if [ ! -f "$lib_dir/$name" ]; then
    echo "eqcheck.sh: missing library $lib_dir/$name" >&2
    exit 5
  fi
  if [ "$plain" != "$name" ]; then
    zcat "$lib_dir/$name" >"$work/lib/$plain"
  else
    cp "$lib_dir/$name" "$work/lib/$plain"
  fi
  lib_args+=(--lib "$work/lib/$plain")
  lib_names+=("'lib/$plain'")
done

# Reference from the RTL as synthesis reads it
mapfile -t sources < <(sed -e 's|//.*||' -e 's|#.*||' -e 's/[[:space:]]*$//' "$file_list" | grep -v '^$')
gatesyn ref --top "$top" -D CPT_ASAP7 "${lib_args[@]}" \
  --findings "$work"/ref/findings.txt -o "$work"/ref/ref.v "${sources[@]}" >"$work"/ref.log 2>&1

joined=$(IFS=,; echo "${lib_names[*]}")
sed -e "s/@TOP@/$top/g" -e "s|@LIBS@|${joined//,/, }|" "$tools_dir"/eqcheck.job >"$work"/job.yaml

# A synchronizer whose flops have no reset of their own is a plain control
# only from a reset on, so such a block's run starts with its resets low for
# two edges, the least that the interface specification allows.
if [ ${#resets[@]} -gt 0 ]; then
  levels=()
  for name in "${resets[@]}"; do
    levels+=("$name: 0")
  done
  reset_map=$(IFS=,; echo "${levels[*]}")
  printf 'reset: {%s}\nreset_cycles: 2\n' "${reset_map//,/, }" >>"$work"/job.yaml
fi

cd "$work"
set +e
eqcheck --config job.yaml >eqcheck.log 2>&1
status=$?
set -e
tail -n 5 eqcheck.log
exit $status
