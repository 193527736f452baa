#!/usr/bin/env bash
# Fails when a tool that the checks need is not on PATH.
set -u
missing=0
for tool in poppy gatesyn verilator slang sby python3 make cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    missing=1
  fi
done
exit "$missing"
