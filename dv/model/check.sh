#!/bin/sh
# usage: dv/model/check.sh BUILD_DIR [RUN...]
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?build directory}
shift
only=" $* "
threads=${MODEL_THREADS:-2}
cc=${CC:-cc}
mkdir -p "$build"

# run name, model, changed constants, "pass" or the error the run must find,
# and options of rumur for the run
runs='
fence_msg_b|fence_msg|NPAGE=1 SVINVAL=false NSLOT=1|pass
fence_msg_a|fence_msg|FENCE_RULE=0 NPAGE=1 SVINVAL=false NSLOT=1|pass
fence_msg_b_pages|fence_msg|NWALK=1 SVINVAL=false NSLOT=1|pass
bank_pipe_b|bank_pipe||pass
bank_pipe_a|bank_pipe|FENCE_RULE=0|pass
bank_pipe_latency|bank_pipe|LATENCY_CHECK=true|pass
bank_pipe_latency_a|bank_pipe|FENCE_RULE=0 LATENCY_CHECK=true|pass
cex_held|fence_msg|HELD_DRAIN=false SVINVAL=false NSLOT=1|translation read before the fence is returned after done
cex_idle_insert|fence_msg|IDLE_INSERT_CANCEL=false SVINVAL=false NSLOT=1|walk-cache insert read before the fence is pending at done
cex_starve_a|fence_msg|FENCE_RULE=0 DISCARD_HOLD=0 SVINVAL=false NSLOT=1|request discarded past its limit
cex_starve_b|fence_msg|DISCARD_HOLD=0 SVINVAL=false NSLOT=1|request discarded past its limit
cex_restart_bound|fence_msg|NPAGE=1 RESTART_LIMIT=RESTART_HOLD+NCORE-1 SVINVAL=false NSLOT=1|walk restarted past its limit
cex_discard_bound|fence_msg|NPAGE=1 DISCARD_LIMIT=DISCARD_HOLD+NCORE-1 SVINVAL=false NSLOT=1|request discarded past its limit
cex_r2_fill|bank_pipe|FILL_WRITE_CHECK=false|superpage entry read before the fence survives done
cex_sp_write|bank_pipe|SP_WRITE_CHECK=false|superpage entry read before the fence survives done
cex_r3_insert|bank_pipe|INSERT_A1_CHECK=false|walk-cache entry read before the fence survives done
cex_r4_response|bank_pipe|RESPONSE_A1_STALE=false|L1 entry read before the fence survives done
cex_hit_a1|bank_pipe|HIT_A1_DRAIN=false|translation read before the fence is returned after done
cex_valid_s3|bank_pipe|VALID_AT_S3=false|lookup of an entry read before the fence answers a live MSHR after done
cex_walk_cache_a1|bank_pipe|WALK_CACHE_A1_MISS=false|live walk holds a PTE read before the fence at done
cex_latency|bank_pipe|LATENCY_CHECK=true LATENCY_LIMIT=6|fence took longer than its latency limit
ad_write|ad_write|NPORT=1 NSLOT=1 SVINVAL=false|pass
ad_write_one|ad_write|NWALK=1 NPORT=1 NSLOT=1 SVINVAL=false|pass
ad_write_withdraw|ad_write|AW_PENDING=2 NPORT=1 NSLOT=1 SVINVAL=false|pass
cex_ad_fence_wait|ad_write|FENCE_WRITE_WAIT=false NPORT=1 NSLOT=1 SVINVAL=false|A/D write of a marked walk lands after done
cex_ad_stale_issue|ad_write|STALE_NO_ISSUE=false NPORT=1 NSLOT=1 SVINVAL=false|A/D write of a marked walk lands after done
cex_ad_aw_valid|ad_write|AW_PENDING=0 NPORT=1 NSLOT=1 SVINVAL=false|A/D write of a marked walk lands after done
cex_ad_unbounded|ad_write|RETRY_RULE=false NPORT=1 NSLOT=1 SVINVAL=false|exclusive pairs of one update past their limit
cex_ad_pair_bound|ad_write|PAIR_LIMIT=1 NPORT=1 NSLOT=1 SVINVAL=false|exclusive pairs of one update past their limit
cex_ad_retry_restart|ad_write|RETRY_IS_RESTART=true NPORT=1 NSLOT=1 SVINVAL=false|fence held past its limit
cex_ad_retry_keep|ad_write|RETRY_DISCARDS=1 NPORT=1 NSLOT=1 SVINVAL=false|fence held past its limit
cex_ad_retry_discard|ad_write|RETRY_DISCARDS=2 NPORT=1 NSLOT=1 SVINVAL=false|fence held past its limit
cex_ad_retry_ahead|ad_write|NWALK=1 RETRY_REQUEUE=false NPORT=1 NSLOT=1 SVINVAL=false|walk of another domain waited past its limit
fence_msg_ctx|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 SVINVAL=false NSLOT=1|pass
cex_ctx_join|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 WHOLE_CONTEXT_MATCH=false SVINVAL=false NSLOT=1|detached request gets a translation of another context
cex_ctx_walker|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 DETACH_WALKER=false SVINVAL=false NSLOT=1|old-context walk filled after done
cex_ctx_queued|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 DETACH_QUEUED=false SVINVAL=false NSLOT=1|old-context walk filled after done
cex_ctx_mshr|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 DETACH_MSHR=false SVINVAL=false NSLOT=1|old-context walk filled after done
cex_ctx_pwc|fence_msg|CTX_SWITCH=true NPAGE=1 NWALK=1 DETACH_PWC_LOOKUP=true SVINVAL=false NSLOT=1|detached request gets a translation of another context
cex_early_fill|fence_msg|NWALK=1 DETACH_WALKER=false SVINVAL=false NSLOT=1|fill walked for a request accepted before the fence lands after done
fence_msg_inval|fence_msg|NPAGE=1 FENCE_CORES=1 OTHER_CONTEXT=false|pass
cex_order_early|fence_msg|NPAGE=1 FENCE_CORES=1 OTHER_CONTEXT=false EARLIER_WAIT=false|L2 entry read before the fence survives done
cex_slot_accept|fence_msg|NPAGE=1 NWALK=1 ONE_QUEUED=false|at most NCORE operations wait for their broadcast
fence_msg_both|fence_msg|NPAGE=1 NWALK=1 OTHER_CONTEXT=false ADDR_FENCES=false|pass|--set-capacity 536870912
cex_order_both|fence_msg|NPAGE=1 NWALK=1 OTHER_CONTEXT=false ADDR_FENCES=false EARLIER_WAIT=false|L2 entry read before the fence survives done
ad_write_slots|ad_write|NWALK=1 INVAL_PORTS=1|pass
cex_ad_slot_wait|ad_write|NWALK=1 INVAL_PORTS=1 WRITE_WAIT_ALL=false|A/D write of a marked walk lands after done
'

for name in $only; do
  echo "$runs" | grep -q "^$name|" || { echo "no run named $name"; exit 1; }
done

rm -f "$build/failed"
printf '%-20s %-8s %12s %8s  %s\n' run result states seconds detail
while IFS='|' read -r name model changes expect options; do
  [ -n "$name" ] || continue
  [ "$only" = "  " ] || case "$only" in *" $name "*) ;; *) continue ;; esac

  # constants are changed by rewriting their declaration line
  : > "$build/$name.sed"
  for change in $changes; do
    echo "s/^  ${change%%=*} : .*;/  ${change%%=*} : ${change#*=};/" >> "$build/$name.sed"
  done
  sed -f "$build/$name.sed" "$here/$model.m" > "$build/$name.m"
  missing=
  for change in $changes; do
    grep -q "^  ${change%%=*} : ${change#*=};" "$build/$name.m" || missing="$missing ${change%%=*}"
  done
  if [ -n "$missing" ] || [ ! -s "$build/$name.m" ]; then
    echo "$name: constant not found:$missing"
    echo "$name" >> "$build/failed"
    continue
  fi

  # a counterexample run takes one thread, so that its search is breadth first
  # and stops at the shortest trace
  run_threads=$threads
  [ "$expect" = pass ] || run_threads=1

  if ! rumur --quiet --threads "$run_threads" --deadlock-detection stuck $options \
      --output "$build/$name.c" "$build/$name.m" < /dev/null \
    || ! $cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "$name: build failed"
    echo "$name" >> "$build/failed"
    continue
  fi

  start=$(date +%s)
  "$build/$name" > "$build/$name.log" 2>&1 < /dev/null
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)

  if [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$build/$name.log" && [ "${states:-0}" -gt 0 ]; then
      result=pass; detail=
    else
      result=FAIL; detail="see $build/$name.log"
    fi
  else
    if [ "$status" -ne 0 ] && grep -q "$expect" "$build/$name.log"; then
      result=found; detail=$expect
    else
      result=FAIL; detail="expected: $expect"
    fi
  fi
  printf '%-20s %-8s %12s %8s  %s\n' "$name" "$result" "${states:-?}" "$seconds" "$detail"
  [ "$result" != FAIL ] || echo "$name" >> "$build/failed"
done <<EOF
$runs
EOF

if [ -s "$build/failed" ]; then
  echo "failed: $(tr '\n' ' ' < "$build/failed")"
  exit 1
fi
