#!/usr/bin/env bash
# Lint one build with Verilator and slang

set -euo pipefail

waivers=(scripts/lint_waivers.vlt)
if [[ ${1:-} == --checkers ]]; then
  waivers+=(scripts/lint_checkers.vlt)
  shift
fi

if [[ $# -lt 2 ]]; then
  echo "usage: $0 [--checkers] TOP LIST.f [LIST.f ...]" >&2
  echo "Run it from the repository root, the lists hold paths relative to it." >&2
  echo "--checkers adds the waivers of builds with bound checkers." >&2
  exit 2
fi

top=$1
shift

list_args=()
for list in "$@"; do
  if [[ ! -f $list ]]; then
    echo "lint: file list $list not found" >&2
    exit 1
  fi
  list_args+=(-f "$list")
done

for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint: $tool is not on PATH" >&2
    exit 1
  fi
done

# Run Verilator, every warning is fatal. Waivers are lint_off comments in the
# RTL or lines of the .vlt files, each with its reason.
echo "lint: verilator $top ($*)"
verilator --lint-only --quiet-stats -Wall --assert --top-module "$top" \
  "${waivers[@]}" "${list_args[@]}"

# Run slang with the extra analysis warnings, latches included
echo "lint: slang $top ($*)"
slang --top "$top" -Wextra -Werror --error-limit 50 "${list_args[@]}"

echo "lint: $top clean"
