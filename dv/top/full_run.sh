#!/usr/bin/env bash
# usage: dv/top/full_run.sh [--events N] [--jobs N] [--seed N] [--out DIR]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
events=20000
jobs=$(nproc)
seed=1
out=$root/build/full-rtl
shard_events=25

while [ $# -gt 0 ]; do
  case $1 in
    --events) events=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    *) echo "usage: $0 [--events N] [--jobs N] [--seed N] [--out DIR]" >&2; exit 2 ;;
  esac
done
shards=$(( (events + shard_events - 1) / shard_events ))

cd "$root"
export OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1
started=$(date +%s)
mkdir -p "$out"
rm -f "$out"/events_* "$out"/gen_*.log

# testbench and model runner
verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -O2 -j "$jobs" \
  -f dv/top/files.f --top tb_top -Mdir "$out/obj" > "$out/build.log" 2>&1 ||
  { echo "full run: testbench build failed, see $out/build.log"; exit 1; }
gcc -std=c99 -O2 -o "$out/crs_run" "$root"/dv/model/{crs_run.c,crs_model.c,crs_dsp.c,crs_stream.c} -lm

# stimulus; shard s is drawn from (seed, s) alone, so a shorter run is a prefix of the full set
seq 0 $((jobs - 1)) | xargs -P "$jobs" -I{} sh -c \
  "python3 '$root/dv/gen/crs_gen.py' --events $events --shard-events $shard_events --seed $seed \
     --out '$out' --name events --trees 64 --classes 8 --workers $jobs --worker {} > '$out/gen_{}.log' 2>&1"
echo "generated $events events in $shards shards ($(( $(date +%s) - started )) s)"

# every shard from reset under its own window length and bank; 23 and 57 are coprime, so 57 shards reach every W
run_shard() {
  local shard=$1
  local stem
  local w
  local p
  local bank
  stem=$(printf '%s/events_%03d' "$out" "$shard")
  w=$(( 256 + 32 * ((shard * 23) % 57) ))
  p=$(( w / 4 < 128 ? 128 : (w / 4 > 1024 ? 1024 : w / 4) ))
  bank=$(( shard % 2 ))
  echo "w $w p $p bank $bank" > "$stem.config"
  "$out/crs_run" --bank0 "$out/events_bank0.bank" --bank1 "$out/events_bank1.bank" \
    --set "w=$w,p=$p,holdoff=1024,bank=$bank" --dump "$stem.evt" "$stem.adc" > "$stem.run" 2>&1 || true
  "$out/obj/Vtb_top" +verilator+rand+reset+2 "+verilator+seed+$((shard + 1))" "+seed=$((shard + 1))" \
    +test=stream "+adc=$stem.adc" "+bank0=$out/events_bank0.bank" "+bank1=$out/events_bank1.bank" \
    "+w=$w" "+p=$p" +holdoff=1024 "+bank=$bank" "+record_log=$stem.records" +verilator+error+limit+1000 \
    > "$stem.sim" 2>&1 || true
}
export -f run_shard
export out
seq 0 $((shards - 1)) | xargs -P "$jobs" -I{} bash -c 'run_shard {}'

python3 "$root/dv/top/full_summary.py" "$out" "$shards" "$events" "$seed" "$started"
