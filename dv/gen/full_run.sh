#!/usr/bin/env bash
# usage: dv/gen/full_run.sh [--events N] [--jobs N] [--seed N] [--out DIR] [--keep-dumps]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
events=20000
jobs=8
seed=1
out=$root/build/full
keep_dumps=0
shard_events=250

while [ $# -gt 0 ]; do
  case $1 in
    --events) events=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --keep-dumps) keep_dumps=1; shift ;;
    *) echo "usage: $0 [--events N] [--jobs N] [--seed N] [--out DIR] [--keep-dumps]" >&2; exit 2 ;;
  esac
done
shards=$(( (events + shard_events - 1) / shard_events ))

# one thread per process, the shards give the parallelism
export OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1
started=$(date +%s)
mkdir -p "$out"
rm -f "$out"/events_* "$out"/gen_*.log

# model runner and the model's arithmetic for the float comparison
gcc -std=c99 -O2 -o "$out/crs_run" "$root"/dv/model/{crs_run.c,crs_model.c,crs_dsp.c,crs_stream.c} -lm
gcc -std=c99 -O2 -shared -fPIC -o "$out/libcrs_dsp.so" "$root/dv/model/crs_dsp.c" -lm

# stimulus, one generator per worker; shard s has its own seed, so the set does not depend on --jobs
seq 0 $((jobs - 1)) | xargs -P "$jobs" -I{} sh -c \
  "python3 '$root/dv/gen/crs_gen.py' --events $events --shard-events $shard_events --seed $seed \
     --out '$out' --name events --trees 64 --classes 8 --workers $jobs --worker {} > '$out/gen_{}.log' 2>&1"
echo "generated $events events in $shards shards ($(( $(date +%s) - started )) s)"

# each shard runs from reset under its own window length and one of the two banks; 23 and 57 are coprime, so
# 57 shards reach every W
run_shard() {
  local shard=$1
  local stem
  local w
  local p
  stem=$(printf '%s/events_%03d' "$out" "$shard")
  w=$(( 256 + 32 * ((shard * 23) % 57) ))
  p=$(( w / 4 < 128 ? 128 : (w / 4 > 1024 ? 1024 : w / 4) ))
  "$out/crs_run" --energies --bank0 "$out/events_bank0.bank" --bank1 "$out/events_bank1.bank" \
    --set "w=$w,p=$p,holdoff=1024,bank=$((shard % 2))" --dump "$stem.evt" "$stem.adc" > "$stem.run"
  echo "w $w" >> "$stem.run"
  python3 "$root/dv/gen/crs_float.py" "$stem.evt" --bank0 "$out/events_bank0.bank" \
    --bank1 "$out/events_bank1.bank" --energies --wavelet-check --build "$out" \
    --label "$(printf 'shard %03d ' "$shard")" --json "$stem.json" > "$stem.float"
  if [ "$keep_dumps" -eq 0 ]; then
    rm -f "$stem.evt"
  fi
}
export -f run_shard
export out keep_dumps root
seq 0 $((shards - 1)) | xargs -P "$jobs" -I{} bash -c 'set -e; run_shard {}' ||
  echo "a shard failed; the summary names it"

python3 - "$out" "$shards" "$events" "$seed" "$started" <<'EOF'
import json
import sys
import time
from pathlib import Path

out, shards, events, seed, started = Path(sys.argv[1]), int(sys.argv[2]), int(sys.argv[3]), sys.argv[4], int(sys.argv[5])
bands = ("D1", "D2", "D3", "D4", "D5", "A5")
totals = dict.fromkeys(("triggers", "recorded", "dropped", "retriggers", "expired", "frame_errors",
                        "undecided_hits", "payload_bits", "samples"), 0)
compared = agree = agree_release = feature_errors = 0
disagreements = []
worst = [0.0] * len(bands)
worst_log = 0.0
lengths = set()
problems = []

for shard in range(shards):
    stem = out / f"events_{shard:03d}"
    try:
        fields = dict(line.split() for line in (stem.with_suffix(".run")).read_text().splitlines())
        for name in totals:
            totals[name] += int(fields[name])
        lengths.add(int(fields["w"]))
        summary = json.loads(stem.with_suffix(".json").read_text())
    except (OSError, ValueError, KeyError) as error:
        problems.append(f"shard {shard:03d}: {error}")
        continue
    if summary["events"] != int(fields["recorded"]):
        problems.append(f"shard {shard:03d}: {summary['events']} events compared, {fields['recorded']} recorded")
    compared += summary["events"]
    agree += summary["agree"]
    agree_release += summary["agree_release"]
    feature_errors += summary["feature_errors"]
    disagreements += summary["disagreements"]
    worst = [max(a, b) for a, b in zip(worst, summary["worst_97"])]
    worst_log = max(worst_log, summary["worst_log2"])

share = 100.0 * agree / compared if compared else 0.0
share_release = 100.0 * agree_release / compared if compared else 0.0
bits = totals["payload_bits"] / totals["samples"] if totals["samples"] else 0.0
print("Courser-IEC full run of the reference model (dv/model) alone; the RTL was not run on this set")
print(f"events generated      {events} (seed {seed}, {shards} shards, {len(lengths)} window lengths "
      f"from {min(lengths, default=0)} to {max(lengths, default=0)})")
in_flight = totals["triggers"] - totals["recorded"] - totals["dropped"]
print(f"triggers              {totals['triggers']} (records {totals['recorded']}, slot drops {totals['dropped']}, "
      f"{in_flight} open at the end of a stream, retriggers {totals['retriggers']}, "
      f"expired candidates {totals['expired']})")
print(f"class agreement       {agree} of {compared} records, {share:.2f}% (target 99.5%), "
      f"9/7 energy features on both sides")
print(f"                      {agree_release} of {compared}, {share_release:.2f}% with entries 56 to 62 read as 0")
for line in disagreements:
    print(f"  disagreement: {line}")
print(f"time-domain features  {feature_errors} records differ from the float features (expected 0)")
print(f"model doubts          {totals['undecided_hits']} undecided hit tests, {totals['frame_errors']} frame errors")
print("worst 9/7 error, LSB  " + ", ".join(f"{b} {e:.3f}" for b, e in zip(bands, worst)) + " (limit 2)")
print(f"worst log2 ratio      {worst_log:.5f} (limit {1 / 64:.5f})")
print(f"compressed size       {bits:.3f} bits per sample ({totals['payload_bits']} bits for "
      f"{totals['samples']} samples)")
print(f"wall time             {time.time() - started:.0f} s")

failed = list(problems)
if not compared:
    failed.append("no record was compared")
if share < 99.5:
    failed.append(f"class agreement {share:.2f}% below 99.5%")
if totals["undecided_hits"]:
    failed.append(f"{totals['undecided_hits']} hit tests the model could not decide")
if feature_errors:
    failed.append(f"{feature_errors} records with differing time-domain features")
if max(worst) > 2.0:
    failed.append(f"9/7 error {max(worst):.3f} LSB above 2")
if worst_log >= 1 / 64:
    failed.append(f"log2 ratio error {worst_log:.5f} not below 1/64")
for line in failed:
    print(f"FAIL {line}")
print("RESULT full_run " + ("FAIL" if failed else "PASS") + " (reference model only)")
sys.exit(1 if failed else 0)
EOF
