#!/usr/bin/env bash
# Lint every shipped build
set -uo pipefail

cd "$(dirname "$0")/.."

builds=(
  "default:-GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1"
  "no_spad:-GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=0 -GPOST_EN=1 -GTRI_EN=1"
  "no_post:-GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=0 -GTRI_EN=1"
  "no_tri:-GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=0"
  "one_chain:-GCHAINS=1 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1"
  "pnr:-GCHAINS=2 -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=128 -GSPAD_EN=1 -GSPAD_KIB=32 -GPOST_EN=1 -GTRI_EN=1"
  "chain_striped:-GCHAINS=2 -GSTAGES=8 -GLINE_W=960 -GCHAIN_W=60 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1"
  "striped:-GCHAINS=1 -GSTAGES=8 -GLINE_W=960 -GCHAIN_W=40 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1"
)
units=(csr seq dma spad pyr warp grad iter prop post)

pass=0
fail=0

# Check tools and unit file lists first
for tool in verilator slang; do
  if ! command -v "$tool" > /dev/null; then
    echo "ERROR: $tool not found on PATH"
    fail=$((fail + 1))
  fi
done
missing=()
for unit in "${units[@]}"; do
  [ -f "rtl/$unit/files.f" ] || missing+=("rtl/$unit/files.f")
done
if [ ${#missing[@]} -gt 0 ]; then
  echo "ERROR: missing unit file lists: ${missing[*]}"
  fail=$((fail + 1))
fi
if [ $fail -gt 0 ]; then
  echo "lint: $pass passed, $fail failed"
  exit 1
fi

# Run both linters on each build
for entry in "${builds[@]}"; do
  name=${entry%%:*}
  read -r -a params <<< "${entry#*:}"

  echo "lint: verilator $name ${params[*]}"
  if verilator --lint-only -Wall --top-module rtm_top -f rtl/rtm.f "${params[@]}"; then
    echo "lint: verilator $name passed"
    pass=$((pass + 1))
  else
    echo "lint: verilator $name FAILED"
    fail=$((fail + 1))
  fi

  echo "lint: slang $name ${params[*]}"
  if slang --quiet --top rtm_top -f rtl/rtm.f "${params[@]}"; then
    echo "lint: slang $name passed"
    pass=$((pass + 1))
  else
    echo "lint: slang $name FAILED"
    fail=$((fail + 1))
  fi
done

echo "lint: $pass passed, $fail failed"
[ $fail -eq 0 ]
