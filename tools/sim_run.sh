#!/usr/bin/env bash
# Run one test in the simulator from a random initial register state
set -u
files=$1
top=$2
test=$3
seed=$4
work=$5
mkdir -p "$work"
exec poppy sim --cache "$work/../cache" -f "$files" --top "$top" -initreg "random:$seed" --seed "$seed" \
  +TEST="$test" +SEED="$seed"
