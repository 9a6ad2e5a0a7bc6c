#!/usr/bin/env bash
# Elaboration checks of the default build
set -uo pipefail

cd "$(dirname "$0")/.."

build=${BUILD:-build}/elab
units=(csr seq dma spad pyr warp grad iter prop post)
pass=0
fail=0

# Check tool and unit file lists first
if ! command -v yosys > /dev/null; then
  echo "ERROR: yosys not found on PATH"
  echo "elab: 0 passed, 1 failed"
  exit 1
fi
missing=()
for unit in "${units[@]}"; do
  [ -f "rtl/$unit/files.f" ] || missing+=("rtl/$unit/files.f")
done
if [ ${#missing[@]} -gt 0 ]; then
  echo "ERROR: missing unit file lists: ${missing[*]}"
  echo "elab: 0 passed, 1 failed"
  exit 1
fi

mkdir -p "$build"

# Elaborate and keep the design for the checks
echo "elab: reading the default build with read_slang"
if ! TMPDIR=/tmp yosys -q -l "$build/read.log" -p "
    read_slang --top rtm_top -f rtl/rtm.f
    hierarchy -check -top rtm_top
    proc
    opt_clean
    write_rtlil $build/rtm_top.il
  " > /dev/null; then
  echo "elab: yosys failed to read or elaborate the design, see $build/read.log"
  tail -n 20 "$build/read.log"
  echo "elab: $pass passed, 1 failed"
  exit 1
fi
echo "elab: elaboration passed"
pass=$((pass + 1))

run_check() {
  local name=$1
  local script=$2
  echo "elab: check $name"
  if TMPDIR=/tmp yosys -q -l "$build/$name.log" -p "read_rtlil $build/rtm_top.il; $script" > /dev/null; then
    echo "elab: $name passed"
    pass=$((pass + 1))
  else
    echo "elab: $name FAILED, see $build/$name.log"
    grep -i -E "warning|error|assert|found" "$build/$name.log" | head -n 30
    fail=$((fail + 1))
  fi
}

# Latches left by proc
run_check latches "select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr t:\$_DLATCH_* t:\$_SR_*"

# Undriven and multiply driven nets, per module
run_check drivers "check -assert"

# Combinational loops across the flattened hierarchy
run_check loops "flatten; scc -select; select -assert-none %"

# Drivers and loops again across module boundaries
run_check flat_drivers "flatten; check -assert"

echo "elab: $pass passed, $fail failed"
[ $fail -eq 0 ]
