#!/usr/bin/env bash
# Map one kept module, or reuse its netlist from an earlier run with the same input and settings
set -eu -o pipefail

out_dir=$1
module=$2
cache_dir=$3
python=${PYTHON:-python3}
script_dir=$(dirname "$0")

key=$("$python" "$script_dir/module_key.py" "$out_dir/keys.txt" "$module" \
  "$script_dir/synth_elab.tcl" "$script_dir/synth_map.tcl" "$script_dir/synth_common.tcl")
mkdir -p "$cache_dir"
if [ -f "$cache_dir/$key.v" ]; then
  cp "$cache_dir/$key.v" "$out_dir/modules/$module.v"
  echo "synth: $module reused from an earlier mapping with the same netlist and settings"
  exit 0
fi

echo "synth: mapping $module"
start=$(date +%s)
if RTM_OUT=$out_dir RTM_MODULE=$module yosys -q -l "$out_dir/modules/$module.log" \
  -c "$script_dir/synth_map.tcl" > /dev/null 2>&1; then
  cp "$out_dir/modules/$module.v" "$cache_dir/$key.v.part"
  mv "$cache_dir/$key.v.part" "$cache_dir/$key.v"
  echo "synth: $module mapped in $(( $(date +%s) - start )) s"
else
  echo "synth: $module mapping FAILED, see $out_dir/modules/$module.log"
  exit 1
fi
