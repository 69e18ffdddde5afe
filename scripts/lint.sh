#!/usr/bin/env bash
# Lint of the shipped builds
set -uo pipefail

out=${LINT_DIR:-build/lint}
parallel=${LINT_JOBS:-2}
mkdir -p "$out"
failed=0

# Require the tools
for tool in verilator slang; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done
for file in rtl/full.f rtl/reduced.f rtl/slv.f dv/chk/chk.f dv/stubs/asap7_macro_stubs.sv; do
  [ -f "$file" ] || { echo "lint: $file not found"; exit 1; }
done

# Start one check in the background, at most $parallel at once
names=()
running=0
check() {
  local name=$1
  shift
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
  running=$((running + 1))
  names+=("$name")
  rm -f "$out/$name.status"
  (
    start=$SECONDS
    "$@" >"$out/$name.log" 2>&1
    code=$?
    echo "$code $((SECONDS - start))" >"$out/$name.status"
    echo "lint: $name done ($((SECONDS - start)) s)"
  ) &
}

# Lint each build, behavioral RAMs and macro path
for build in full reduced; do
  check "${build}_verilator_rtl" verilator -Wall --lint-only --top-module slv_top -f "rtl/$build.f"
  # Bound checkers sample the asynchronous reset in disable iff, which Verilator reports as
  # SYNCASYNCNET on rst_n; the design itself uses rst_n only as an asynchronous reset.
  check "${build}_verilator" verilator -Wall -Wno-SYNCASYNCNET --lint-only --top-module slv_top \
    -f "rtl/$build.f" -f dv/chk/chk.f
  check "${build}_verilator_macros" verilator -Wall -Wno-SYNCASYNCNET --lint-only --top-module slv_top \
    +define+SLV_ASAP7_MACROS -f "rtl/$build.f" dv/stubs/asap7_macro_stubs.sv -f dv/chk/chk.f
  check "${build}_slang" slang --top slv_top -Werror \
    -f "rtl/$build.f" -f dv/chk/chk.f
  check "${build}_slang_macros" slang --top slv_top -Werror -D SLV_ASAP7_MACROS \
    -f "rtl/$build.f" dv/stubs/asap7_macro_stubs.sv -f dv/chk/chk.f
done
wait

# Report each check in order
for name in "${names[@]}"; do
  read -r code seconds 2>/dev/null <"$out/$name.status" || code=missing
  if [ "$code" = 0 ]; then
    echo "lint: $name clean ($seconds s)"
  else
    echo "lint: $name FAILED (exit $code)"
    grep -E '^%(Warning|Error)|^[^ ]+:[0-9]+:[0-9]+: (warning|error)' "$out/$name.log" | head -40
    failed=1
  fi
done

# Require a reason beside every waiver
# A reason is a // comment on the directive's line, or a comment line just above or below it.
waivers=$(find rtl dv/chk dv/stubs -name '*.sv' -print0 | xargs -0 awk '
  function reasoned(line) { return line ~ /^[ \t]*\/\/[ \t]*[A-Za-z]/ }
  FNR == 1 { previous = ""; pending = "" }
  pending != "" {
    if (!reasoned($0)) print pending ": waiver without a reason"
    pending = ""
  }
  /verilator[ \t]+lint_off|pragma[ \t]+diagnostic[ \t]+ignore/ {
    rest = $0
    sub(/.*(lint_off|ignore)/, "", rest)
    if (rest !~ /\/\/[ \t]*[A-Za-z]/ && !reasoned(previous)) pending = FILENAME ":" FNR
  }
  { previous = $0 }
  END { if (pending != "") print pending ": waiver without a reason" }')
if [ -n "$waivers" ]; then
  echo "$waivers"
  failed=1
else
  echo "lint: every waiver has a reason"
fi

[ $failed -eq 0 ] && echo "lint: passed" || echo "lint: failed"
exit $failed
