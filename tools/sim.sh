#!/usr/bin/env bash
# Run one simulation with the project's simulator.
# usage: tools/sim.sh -f FILES.f [-f MORE.f] --top TOP [--seed N] [-G NAME=VALUE]... [--random-init MODULE] [--build-dir DIR] [--elab-only] [+PLUSARG]...
set -euo pipefail
args=()
seed=1
while [ $# -gt 0 ]; do
  case "$1" in
    -f) args+=(-f "$2"); shift 2 ;;
    --top) args+=(--top "$2"); shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    -G) args+=(-G "$2"); shift 2 ;;
    --random-init) args+=(--two-state=random:"$seed" --two-state-module "$2"); shift 2 ;;
    --build-dir) args+=(--cache "$2"); shift 2 ;;
    --elab-only) args+=(--lint-only); shift ;;
    *) args+=("$1"); shift ;;
  esac
done
exec poppy sim "${args[@]}" --seed "$seed"
