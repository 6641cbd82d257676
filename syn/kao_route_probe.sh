#!/usr/bin/env bash
# Detailed routing memory probe

set -euo pipefail

threads=${1:?usage: syn/kao_route_probe.sh THREADS [RESULTS_FOLDER]}
root=$(cd "$(dirname "$0")/.." && pwd)
blocks=${PROBE_BLOCKS:-2}
nickname=kao_top_l1_b$blocks
source_results=$(realpath "${2:-$root/build/flow/results/asap7/$nickname/base}")
build_dir=$(realpath -m "${BUILD_DIR:-$root/build}")

probe_minutes=${PROBE_MINUTES:-25}
rss_limit_mb=${PROBE_RSS_LIMIT_MB:-7000}
stop_available_mb=${PROBE_STOP_AVAILABLE_MB:-5000}
start_available_mb=${PROBE_START_AVAILABLE_MB:-8000}
pin_access=${PROBE_PIN_ACCESS:-reuse}

work_home=$build_dir/route_probe/threads$threads${PROBE_TAG:+_$PROBE_TAG}
results=$work_home/results/asap7/$nickname/base
logs=$work_home/logs/asap7/$nickname/base
router_log=$logs/5_2_route_probe.log
probe_log=$work_home/probe.log

# Check the inputs
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "probe: FLOW_HOME does not point at the flow"; exit 1; }
for file in 5_1_grt.odb 5_1_grt.sdc; do
  [ -f "$source_results/$file" ] || { echo "probe: $source_results/$file not found"; exit 1; }
done
case $pin_access in
  reuse) route_args="-droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -no_pin_access" ;;
  run) route_args="-droute_end_iter 64 -verbose 1 -drc_report_iter_step 5" ;;
  *) echo "probe: PROBE_PIN_ACCESS must be reuse or run"; exit 1 ;;
esac

available_mb() {
  awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo
}

# Wait for free memory
while [ "$(available_mb)" -lt "$start_available_mb" ]; do
  echo "probe: $(available_mb) MB available, waiting for $start_available_mb MB"
  sleep 60
done

# Copy the global routing result
rm -rf "$work_home"
mkdir -p "$results" "$logs"
cp "$source_results/5_1_grt.odb" "$source_results/5_1_grt.sdc" "$results/"
echo "probe: $nickname, $threads threads, pin access $pin_access, MALLOC_ARENA_MAX ${MALLOC_ARENA_MAX:-unset}, log in $probe_log" \
  | tee "$probe_log"

# Start the router in its own process group
setsid env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp TERM=xterm KAO_PROBE_THREADS="$threads" \
  DETAILED_ROUTE_ARGS="$route_args" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work_home" \
  KAO_LANES=1 KAO_BLOCKS="$blocks" NUM_CORES="$threads" RUN_SCRIPT="$root/syn/kao_route_probe.tcl" \
  RUN_LOG_NAME_STEM=5_2_route_probe run > "$work_home/make.log" 2>&1 &
make_pid=$!
start=$(date +%s)

# Find the router below make
descendants() {
  local pid
  for pid in $(ps -o pid= --ppid "$1"); do
    echo "$pid"
    descendants "$pid"
  done
}
router_pid=
for _ in $(seq 60); do
  for pid in $(descendants "$make_pid"); do
    [ "$(cat "/proc/$pid/comm" 2>/dev/null)" = openroad.bin ] && router_pid=$pid
  done
  [ -n "$router_pid" ] && break
  sleep 1
done
[ -n "$router_pid" ] || { echo "probe: router did not start, see $work_home/make.log" | tee -a "$probe_log"; exit 1; }
echo "probe: router pid $router_pid" | tee -a "$probe_log"

status_kb() {
  awk -v key="$2:" '$1 == key { print $2 }' "/proc/$1/status" 2>/dev/null || true
}

cpu_seconds() {
  awk -v ticks="$(getconf CLK_TCK)" '{ print int(($14 + $15) / ticks) }' "/proc/$1/stat" 2>/dev/null || true
}

stamp() {
  local seconds=$(($(date +%s) - start))
  printf '%02d:%02d:%02d' $((seconds / 3600)) $((seconds % 3600 / 60)) $((seconds % 60))
}

# Follow the router log and sample its memory
# Limits are checked every 5 s and memory is logged every 15 s, because the
# router can grow by more than 1 GB a minute with several threads.
lines_seen=0
reason=
tick=0
while kill -0 "$router_pid" 2>/dev/null; do
  if [ -f "$router_log" ]; then
    lines_now=$(wc -l < "$router_log")
    if [ "$lines_now" -gt "$lines_seen" ]; then
      sed -n "$((lines_seen + 1)),${lines_now}p" "$router_log" \
        | grep -E 'DRT-0(165|166|181|182|194|195|267)|ORD-0030|Completing|elapsed time|route_probe' \
        | sed "s/^/[$(stamp)] router: /" | tee -a "$probe_log" || true
      lines_seen=$lines_now
    fi
  fi

  rss=$(status_kb "$router_pid" VmRSS)
  swap=$(status_kb "$router_pid" VmSwap)
  [ -n "$rss" ] || break
  available=$(available_mb)
  if [ $((tick % 3)) -eq 0 ]; then
    echo "[$(stamp)] memory: rss $((rss / 1024)) MB, swap $((${swap:-0} / 1024)) MB, available $available MB, cpu $(cpu_seconds "$router_pid") s" \
      | tee -a "$probe_log"
  fi

  # Check the limits
  if [ $((rss / 1024)) -gt "$rss_limit_mb" ]; then
    reason="resident memory $((rss / 1024)) MB above $rss_limit_mb MB"
  elif [ "$available" -lt "$stop_available_mb" ]; then
    reason="machine has $available MB available, below $stop_available_mb MB"
  elif [ $(($(date +%s) - start)) -ge $((probe_minutes * 60)) ]; then
    reason="run time of $probe_minutes minutes reached"
  fi
  if [ -n "$reason" ]; then
    echo "[$(stamp)] probe: stopping router $router_pid, $reason" | tee -a "$probe_log"
    kill -TERM "$router_pid" 2>/dev/null || true
    for _ in $(seq 10); do
      kill -0 "$router_pid" 2>/dev/null || break
      sleep 1
    done
    kill -KILL "$router_pid" 2>/dev/null || true
    break
  fi

  tick=$((tick + 1))
  sleep 5
done
wait "$make_pid" 2>/dev/null || true

# Summarize the first iteration
echo "probe: finished after $(stamp), ${reason:-router exited by itself}" | tee -a "$probe_log"
echo "probe: progress of the first iteration" | tee -a "$probe_log"
awk '
  /Start 0th optimization iteration/ { first = 1 }
  /Start 1st optimization iteration/ { first = 0 }
  first && /Completing/ { step = $2 }
  first && /elapsed time =/ && step != "" {
    sub(/,$/, "", $4)
    printf "probe:   %-4s elapsed %s memory %s MB\n", step, $4, $7
    step = ""
    steps++
  }
  END { if (!steps) print "probe:   no 10 % step reached" }
' "$router_log" | tee -a "$probe_log"
