#!/usr/bin/env bash
# Simulator run that records how it ended
#
# Usage: sim_guarded.sh OUTCOME LIMIT SEED FILELIST TOP [files and plusargs]
# LIMIT is the simulated-time limit in the simulator's ticks (0 for none).
# OUTCOME gets one line: "built=yes|no ended=WORD time=T exit=N", where WORD is
# finish, fatal, limit or the simulator's own word for anything else.
set -uo pipefail

outcome=$1
limit=$2
seed=$3
filelist=$4
top=$5
shift 5

status=$(mktemp)
trap 'rm -f "$status"' EXIT

limit_opts=()
if [[ $limit != 0 ]]; then
  limit_opts=(-timeout "$limit")
fi

poppy sim --threads 1 --seed "$seed" -f "$filelist" --top "$top" \
  --status "$status" --status-ended "${limit_opts[@]}" "$@"
rc=$?

# First line: ran N | stopped N | refused; second line: how and when it ended
read -r first _ < <(sed -n 1p "$status")
read -r how when < <(sed -n 2p "$status")
case $first in
  ran | stopped) built=yes ;;
  refused) built=no ;;
  *) built=unknown ;;
esac
case $how in
  timeout) how=limit ;;
  "") how=none ;;
esac
echo "built=$built ended=$how time=${when:-0} exit=$rc" >"$outcome"
exit $rc
