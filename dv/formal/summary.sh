#!/usr/bin/env bash
# Counts the proofs: only an exit status of 0 from sby is a pass.
passed=0
failed=0
for status in "$@"; do
  name=$(basename "$status" .status)
  if [ "$(cat "$status" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
    echo "PROVED $name"
  else
    failed=$((failed + 1))
    echo "NOT PROVED $name (sby exit $(cat "$status" 2>/dev/null), log ${status%.status}.log)"
  fi
done
echo "$passed proved, $failed not proved"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
