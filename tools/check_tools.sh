#!/usr/bin/env bash
# Fail when a tool that the Makefile calls through tools.mk is not installed.
set -u
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    status=1
  fi
done
exit $status
