#!/usr/bin/env bash
# self-tests of the reference model (C) and of the generator and float pipeline (Python)
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/model/test}
mkdir -p "$build"

passed=0
failed=0
tally() {
  local line
  line=$(tail -n 1 "$1")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "FAIL $2 ended without a result line"
    failed=$((failed + 1))
  fi
}

if gcc -std=c99 -O2 -Wall -Wextra -Werror -o "$build/crs_model_test" \
  "$root/dv/model/test/crs_model_test.c" "$root/dv/model/crs_model.c" "$root/dv/model/crs_dsp.c" -lm; then
  "$build/crs_model_test" | tee "$build/model.log"
  tally "$build/model.log" model
else
  echo "FAIL model self-test build"
  failed=$((failed + 1))
fi

python3 "$root/dv/gen/test_crs_gen.py" --build "$build" 2>&1 | tee "$build/gen.log"
tally "$build/gen.log" generator

# the DPI layer as the testbench sees it
if (cd "$root" && verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -f dv/model/test/files.f --top tb_crs_model_dpi -Mdir "$build/dpi" >"$build/dpi.log" 2>&1) &&
  "$build/dpi/Vtb_crs_model_dpi" +seed=1 >"$build/dpi_run.log" 2>&1 &&
  grep -q "^RESULT tb_crs_model_dpi PASS" "$build/dpi_run.log" && ! grep -q "%Error" "$build/dpi_run.log"; then
  echo "PASS dpi ($(grep -o 'checks=[0-9]*' "$build/dpi_run.log"))"
  passed=$((passed + 1))
else
  echo "FAIL dpi, see $build/dpi.log and $build/dpi_run.log"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
