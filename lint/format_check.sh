#!/usr/bin/env bash
# Fails on every .sv file under the given folders that differs from Verible's
# default format, and names each one
#
# Usage: lint/format_check.sh FOLDER...
#
# The formatter's --verify exits 0 on a file that it cannot parse and on a
# missing file, and says so only on stderr, so anything on stderr other than
# its "Needs formatting." line counts as a failure too.
set -uo pipefail

formatter=verible-verilog-format

if (($# == 0)); then
  echo "usage: $0 FOLDER..." >&2
  exit 2
fi
for folder in "$@"; do
  if [[ ! -d $folder ]]; then
    echo "no folder $folder"
    exit 1
  fi
done
if ! command -v "$formatter" >/dev/null; then
  echo "$formatter is not on PATH"
  exit 1
fi

mapfile -t files < <(find "$@" -name '*.sv' -type f | sort)
if ((${#files[@]} == 0)); then
  echo "no .sv files under $*"
  exit 1
fi

differ=0
errors=0
for file in "${files[@]}"; do
  message=$("$formatter" --verify "$file" 2>&1 >/dev/null)
  status=$?
  if [[ $status -eq 0 && -z $message ]]; then
    continue
  fi
  if [[ $message == "$file: Needs formatting." ]]; then
    echo "differs from the formatter's output: $file"
    differ=$((differ + 1))
  else
    echo "formatter failed on $file (exit $status): $message"
    errors=$((errors + 1))
  fi
done

echo "format: ${#files[@]} files checked, $differ differ, $errors not checked"
((differ == 0 && errors == 0))
