#!/usr/bin/env bash
# Elaborate one top with Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
filelist=$1
top=$2
out=$3
log=$out/$top.log

echo "elab: yosys read_slang $filelist top $top"
yosys -q -l "$log" -p "
  read_slang -Irtl/include -Irtl/common -f $filelist --top $top
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null || { echo "elab: $top FAILED, see $log"; tail -n 20 "$log"; exit 1; }
echo "elab: $top clean"
