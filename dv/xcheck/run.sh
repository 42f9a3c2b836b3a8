#!/usr/bin/env bash
# Builds the cross-check cases and program and runs them in Spike

set -o pipefail

build=${BUILD_DIR:-build/xcheck}
spike=${SPIKE:-$build/venv/bin/spike}
limit=${XCHECK_LIMIT:-120}
cross=riscv64-unknown-elf-gcc
here=dv/xcheck

fail() {
    echo "FAIL xcheck: $*"
    exit 1
}

# Tools
for tool in cc "$cross" dtc; do
    command -v "$tool" >/dev/null || fail "missing tool: $tool is not on PATH"
done
[ -x "$spike" ] || fail "missing simulator: $spike"

mkdir -p "$build"

# Generator and cases
cc -O2 -std=c99 -Wall -Werror -I dv/model \
    $here/gen_cases.c dv/model/cpt_model.c dv/model/cpt_model_walk.c \
    -o "$build/gen_cases" >"$build/build.log" 2>&1 \
    || { cat "$build/build.log"; fail "generator build"; }
"$build/gen_cases" "$build/cases.c" || fail "generator run"

# Bare-metal program
$cross -march=rv64gc_h -mabi=lp64d -mcmodel=medany -O2 -Wall -Werror \
    -ffreestanding -fno-builtin -nostdlib -nostartfiles \
    -Wl,--no-warn-rwx-segments -T $here/prog/link.ld -I $here/prog \
    $here/prog/start.S $here/prog/main.c "$build/cases.c" \
    -o "$build/xcheck.elf" >>"$build/build.log" 2>&1 \
    || { cat "$build/build.log"; fail "program build"; }

# Spike offers no hypervisor extension unless the ISA string names it, and
# without Svadu it faults on clear A and D bits as the model does.
log=$build/xcheck.log
timeout "$limit" "$spike" --isa=rv64gch -m0x80000000:0x1000000 "$build/xcheck.elf" >"$log" 2>&1
rc=$?
cat "$log"
[ $rc -eq 124 ] && fail "wall-clock limit of $limit s"
[ $rc -ne 0 ] && fail "simulator exit $rc"
grep -Eq '^[0-9]+ passed, 0 failed$' "$log" || fail "no summary line"
echo "PASS xcheck"
