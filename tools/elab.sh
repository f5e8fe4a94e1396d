#!/usr/bin/env bash
# Design read of make elab: the lint run, which also fails on any warning that
# a read can pass the end of an array (SV-276), because it only warns of it
set -uo pipefail

log=$(mktemp)
trap 'rm -f "$log"' EXIT

gatesyn lint "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ]; then
  exit "$status"
fi

if grep -q '\[SV-276\]' "$log"; then
  echo "elaboration failed: a read can pass the end of an array" >&2
  exit 1
fi
