#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
root=$(pwd)
set_name=${1:-ci}
out=$root/build/formal
limit=${FORMAL_TIMEOUT:-1800}
# tasks at a time: by default the cores this process may use (nproc follows the affinity)
jobs=${FORMAL_JOBS:-$(nproc)}

# folder each sby file is run from, the file, its task
ci_runs=(
  ". formal/ingress/delay_line.sby delay4"
  ". formal/ingress/delay_line.sby delay5"
  ". formal/ingress/delay_line.sby delay6"
  ". formal/ingress/delay_line.sby delay9"
  ". formal/ingress/delay_line.sby banks7"
  ". formal/ingress/delay_line.sby banks9"
  ". formal/ingress/delay_line.sby out4"
  ". formal/ingress/delay_line.sby out6"
  ". formal/ingress/delay_line.sby out_banks9"
  ". formal/ingress/ingress.sby lanes8_ci"
  ". formal/ingress/ingress.sby cover8"
  ". formal/eq_ingress/eq_ingress.sby lanes8_ci"
  ". formal/eq_ingress/eq_ingress.sby cover8"
  ". formal/eq_tags/eq_tags.sby bmc_ci"
  ". formal/eq_headroom/eq_headroom.sby corr"
  ". formal/eq_headroom/eq_headroom.sby energy"
  ". formal/eq_headroom/eq_headroom.sby lag"
  ". formal/eq_headroom/eq_headroom.sby c0"
  ". formal/eq_headroom/eq_headroom.sby term"
  ". formal/eq_fir/eq_fir.sby banks4"
  ". formal/eq_fir/eq_fir.sby cover4"
  ". formal/eq_sched/eq_sched.sby sched64_ci"
  ". formal/eq_sched/eq_sched.sby cover64"
  ". formal/nco/nco_continuity.sby lanes8"
  ". formal/nco/nco_continuity.sby cover8"
  "formal/xcorr xcorr.sby lag_prod"
  "formal/xcorr xcorr.sby lag_small"
  "formal/xcorr xcorr.sby energy_prod"
  "formal/xcorr xcorr.sby energy_small"
  "formal/xcorr xcorr.sby csa"
  ". formal/tr_ingress/tr_ingress.sby grants8_ci"
  ". formal/tr_ingress/tr_ingress.sby line8_ci"
  ". formal/tr_ingress/tr_ingress.sby identity"
  ". formal/tr_ingress/tr_ingress.sby count8"
  ". formal/tr_ingress/tr_ingress.sby cover8"
  ". formal/tr_burst/tr_burst.sby bmc8_ci"
  ". formal/tr_burst/tr_burst.sby beats8"
  ". formal/tr_burst/tr_burst.sby cover8"
  ". formal/tr_drift/tr_drift.sby limit8"
  ". formal/tr_headroom/tr_headroom.sby window8"
)

# too slow for every CI run
full_runs=(
  "${ci_runs[@]/lanes8_ci/lanes8}"
  ". formal/nco/nco_continuity.sby lanes16"
  ". formal/nco/nco_continuity.sby bmc8"
  "formal/latency latency.sby l64"
  "formal/latency latency.sby l32"
  "formal/latency latency.sby cover64"
  ". formal/eq_tags/eq_tags.sby bmc"
  ". formal/eq_fir/eq_fir.sby banks4_pdr"
  ". formal/eq_fir/eq_fir.sby zero4"
  ". formal/eq_sched/eq_sched.sby sched64"
  ". formal/eq_sched/eq_sched.sby wrap64"
  ". formal/eq_sched/eq_sched.sby short16"
  ". formal/eq_sched/eq_sched.sby cover16"
  ". formal/eq_tags/eq_tags.sby short16"
  ". formal/eq_tags/eq_tags.sby cover16"
  ". formal/tr_ingress/tr_ingress.sby grants8"
  ". formal/tr_burst/tr_burst.sby bmc8"
  ". formal/tr_drift/tr_drift.sby limit64"
  ". formal/tr_headroom/tr_headroom.sby window64"
  ". formal/tr_headroom/tr_headroom.sby energy8"
  ". formal/tr_headroom/tr_headroom.sby corr8_lemmas"
)
case $set_name in
  ci) runs=("${ci_runs[@]}") ;;
  full) runs=("${full_runs[@]}") ;;
  *) echo "usage: formal/run.sh [ci|full]"; exit 2 ;;
esac

run_one() {
  local folder=$1 file=$2 task=$3
  local name
  name=$(basename "$file" .sby)/$task
  local work=$out/$name
  rm -rf "$work" "$work.log" "$work.result"
  mkdir -p "$(dirname "$work")"
  local start=$SECONDS
  (cd "$folder" && timeout "$limit" sby -f -d "$work" "$file" "$task") > "$work.log" 2>&1
  local code=$?
  local seconds=$((SECONDS - start))

  # sby leaves PASS, FAIL, ERROR or UNKNOWN in the status file
  local result
  if [ "$code" -eq 124 ]; then
    result="TIMEOUT"
  elif [ -f "$work/status" ]; then
    result=$(awk '{ print $1; exit }' "$work/status")
    [ "$result" = PASS ] && [ "$code" -ne 0 ] && result="ERROR"
  else
    result="ERROR"
  fi
  [ -n "$result" ] || result="ERROR"
  echo "$result $name ${seconds} s" > "$work.result"
  echo "$result $name ${seconds} s"
}

mkdir -p "$out"
for run in "${runs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one $run &
done
wait

status=0
echo "formal ($set_name):"
for run in "${runs[@]}"; do
  set -- $run
  name=$(basename "$2" .sby)/$3
  line=$(cat "$out/$name.result" 2>/dev/null || echo "ERROR $name no result")
  echo "  $line"
  case $line in
    PASS*) ;;
    *) status=1 ;;
  esac
done
exit $status
