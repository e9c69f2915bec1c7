#!/usr/bin/env bash
# Synthesis lint of one build: syn_lint.sh TOP "PARAMS" "FILE_LISTS" "BOXES"
set -euo pipefail

top=$1
params=$2
lists=$3
boxes=$4

args=(lint --top "$top" --rules chip --no-latches --empty-blackboxes)
for box in $boxes; do
  args+=(--ours "$box")
done
for param in $params; do
  args+=(-G "$param")
done
for list in $lists; do
  args+=(-f "$list")
done

exec gatesyn "${args[@]}"
