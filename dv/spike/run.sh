#!/usr/bin/env bash
# usage: run.sh [--build DIR]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/spike
if [ "${1:-}" = --build ]; then
  build=$(mkdir -p "$2" && cd "$2" && pwd)
fi
cases=dv/tests/cases/spike
programs="memmove list recurse mixed"
spike_version=0.0.5.dev20
isa=rv64imac
cc=riscv64-unknown-elf-gcc
cflags=(--specs=picolibc.specs -nostartfiles -O2 -march=$isa -mabi=lp64 -mcmodel=medany
  -fno-tree-loop-distribute-patterns -Wall -Werror -T "$cases/link.ld" -Wl,--no-warn-rwx-segments)

# tools
for tool in $cc dtc python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "$tool not found, it comes with the Debian packages gcc-riscv64-unknown-elf," \
      "picolibc-riscv64-unknown-elf and device-tree-compiler" >&2
    exit 1
  fi
done

# the reference simulator, from the PyPI package spike
spike=${SPIKE:-$build/venv/bin/spike}
if ! command -v "$spike" > /dev/null; then
  python3 -m venv "$build/venv"
  "$build/venv/bin/pip" install --quiet "spike==$spike_version"
fi

cd "$root"
mkdir -p "$build"
traces=()
for program in $programs; do
  source=$(ls "$cases/$program".[cS])
  elf=$build/$program.elf
  log=$build/$program.log

  $cc "${cflags[@]}" "$cases/crt.S" "$source" -o "$elf"

  # the commit log goes to stderr, the exit code is main's return value
  status=0
  "$spike" --isa=$isa --log-commits "$elf" 2> "$log" || status=$?
  if [ "$status" -ne 0 ]; then
    echo "$program: the simulator exited with $status (127 is a trap, others count failed checks)" >&2
    exit 1
  fi

  python3 dv/spike/trace.py "$elf" "$log" "$source" "$cases/$program.trace"
  traces+=("$cases/$program.trace")
done

python3 dv/spike/replay.py "${traces[@]}"
