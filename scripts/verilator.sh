#!/usr/bin/env bash
# ============================================================================
# verilator.sh : verilator with its -Mdir folder created first
# ============================================================================
prev=
for arg in "$@"; do
  [[ "$prev" == "-Mdir" ]] && mkdir -p "$arg"
  prev=$arg
done
exec verilator "$@"
