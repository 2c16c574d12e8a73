#!/usr/bin/env bash
# Sign-off tools that the CI steps call
# Prints one line per tool and exits 1 when any is missing.
missing=0
for tool in gatesyn poppy; do
  if command -v "$tool" >/dev/null; then
    echo "tools: $tool present"
  else
    echo "tools: $tool is not on PATH"
    missing=1
  fi
done
exit $missing
