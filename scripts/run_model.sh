#!/usr/bin/env bash
# Model-check the host ownership protocol with rumur, then check that each rule the
# models rely on is needed: with it switched off the checker must find the counterexample.
set -u
out=${1:-build/model}
root=${DSY_ROOT:?}
mkdir -p "$out"
command -v rumur > /dev/null || { echo "rumur is not installed (apt-get install rumur)"; exit 1; }

check() {
  local name=$1 src=$2 expect=$3
  rumur --deadlock-detection stuck "$src" --output "$out/$name.c" > "$out/$name.rumur.log" 2>&1 &&
    gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.gcc.log" 2>&1 || {
    echo "model $name: BUILD FAILED"; return 1; }
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  local rc=$?
  local states
  states=$(grep -m 1 'states,' "$out/$name.log" | sed 's/^\s*//')
  if [ "$expect" = pass ] && [ $rc -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "model $name: no error ($states)"
  elif [ "$expect" = fail ] && grep -q 'error trace' "$out/$name.log"; then
    echo "model $name: counterexample found as expected ($(grep -m 1 -E 'failed|deadlock' "$out/$name.log" | sed 's/^\s*//'))"
  else
    echo "model $name: FAILED (exit $rc, $(grep -m 1 -E 'failed|deadlock' "$out/$name.log" | sed 's/^\s*//'), see $out/$name.log)"
    return 1
  fi
}

status=0
check host_msgs "$root/model/host_msgs.m" pass || status=1
check host_pipe "$root/model/host_pipe.m" pass || status=1
sed 's/PARITY_ERRORS: 0;/PARITY_ERRORS: 1;/; s/CHAN_DEPTH: 4;/CHAN_DEPTH: 5;/' "$root/model/host_msgs.m" > "$out/host_msgs_parity.m"
check host_msgs_parity "$out/host_msgs_parity.m" pass || status=1
sed 's/PARITY_ERRORS: 0;/PARITY_ERRORS: 1;/; s/CHAN_DEPTH: 4;/CHAN_DEPTH: 5;/; s/REBUILD_FROM_RECORD: true;/REBUILD_FROM_RECORD: false;/' \
  "$root/model/host_msgs.m" > "$out/host_msgs_parity_no_rebuild.m"
check host_msgs_parity_no_rebuild "$out/host_msgs_parity_no_rebuild.m" fail || status=1
sed 's/WAIT_GRANT_ACK: true;/WAIT_GRANT_ACK: false;/' "$root/model/host_msgs.m" > "$out/host_msgs_no_grant_ack.m"
check host_msgs_no_grant_ack "$out/host_msgs_no_grant_ack.m" fail || status=1
sed 's/FORWARD: true;/FORWARD: false;/' "$root/model/host_pipe.m" > "$out/host_pipe_no_forward.m"
check host_pipe_no_forward "$out/host_pipe_no_forward.m" fail || status=1
sed 's/WAIT_LINE_RECALL: true;/WAIT_LINE_RECALL: false;/' "$root/model/host_pipe.m" > "$out/host_pipe_no_line_recall_wait.m"
check host_pipe_no_line_recall_wait "$out/host_pipe_no_line_recall_wait.m" fail || status=1
sed 's/TAKE_AT_FETCH: true;/TAKE_AT_FETCH: false;/' "$root/model/host_pipe.m" > "$out/host_pipe_entry_at_grant.m"
check host_pipe_entry_at_grant "$out/host_pipe_entry_at_grant.m" fail || status=1
sed 's/TAKE_AT_ANSWER: true;/TAKE_AT_ANSWER: false;/' "$root/model/host_pipe.m" > "$out/host_pipe_entry_at_retry.m"
check host_pipe_entry_at_retry "$out/host_pipe_entry_at_retry.m" fail || status=1
exit $status
