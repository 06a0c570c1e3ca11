#!/usr/bin/env bash
# Equivalence of the filter marks with a reference copy
# Usage: scripts/prove_marks.sh <reference mcb_filter_marks.v> [TAGS WAYS SET_W]
set -euo pipefail
cd "$(dirname "$0")/.."
reference=$1
tags=${2:-8}
ways=${3:-4}
set_w=${4:-3}
out=build/prove_marks
mkdir -p "$out"
parameters="-G TAGS=$tags -G WAYS=$ways -G SET_W=$set_w"

# Match the two by register name, then prove every matched point by induction
echo "prove_marks: TAGS $tags WAYS $ways SET_W $set_w against $reference"
yosys -q -l "$out/prove.log" -p "
  read_slang $reference $parameters --top mcb_filter_marks
  rename mcb_filter_marks gold
  read_slang rtl/filter/mcb_filter_marks.v $parameters --top mcb_filter_marks
  rename mcb_filter_marks gate
  proc
  opt_clean
  async2sync
  equiv_make gold gate equiv
  hierarchy -top equiv
  equiv_simple -seq 5
  equiv_induct -seq 5
  equiv_status -assert
"
echo "prove_marks: equivalent"
