#!/usr/bin/env bash
# =============================================================================
# run.sh : formal proofs, one at a time, as make targets
# =============================================================================
# run.sh --list             names of the proofs of FORMAL_SET (ci by default)
#                           that match the pattern FORMAL_ONLY, longest first
# run.sh --one NAME DIR     one proof of the table, its line to DIR/NAME.result
# run.sh --summary DIR      the line of each proof of the set, and the count
# make formal, make release and make ci run one make target per proof.

set -u

here=$(cd "$(dirname "$0")" && pwd)
only=${FORMAL_ONLY:-}
set_name=${FORMAL_SET:-ci}

# -----------------------------------------------------------------------------
# Proofs: name, folder, sby file, task, engine, kind and depth, wall-clock
# limit in seconds, and the set that runs it
# -----------------------------------------------------------------------------
# The longest proofs go first so that the short ones fill in beside them. A
# limit stops a hung run only, and a proof that reaches it fails. Each limit
# of the set ci is four times the longest time of its proof measured in make
# ci (.ci/run from clean clones, on 8 processors and on 2 with taskset -c 0,1,
# on a machine shared with other work), rounded up to 100 s, and at least
# 300 s. The longest times, in seconds, were core_drop 896, epoch_fill 678,
# fdw_stream 637, core_epoch 626, core_fill 543, core_order 483,
# core_order_reach 446, stream_prove 402 (its own timeout of 400 s in
# stream.sby), core_reach 282, core_fill_reach 275, stream_bmc 273,
# fdw_progress 242, fdw_epoch 226, core_drop_reach 213 and 50 or less for the
# others; stream_cover reached its own timeout of 480 s in stream.sby once,
# and is given 2,000 s here. A later run of .ci/run on 8 processors at a
# lower scheduling priority, beside a 2-processor run, took 1,043 s for
# core_drop, 1,042 s for fdw_stream, 749 s for core_fill and 704 s for
# core_order, and those four limits are at least three times these. In that
# run core_fill_reach, core_reach, fdw_progress and stream_bmc reached the
# old limits of 300 s and core_order_reach that of 500 s, so their times are
# not known, and their limits are at least three times the old ones. The release set holds the longest proofs, which
# make release runs before each release and make ci leaves out.
proofs=(
  "core_move         core_epoch  core_epoch.sby  move               abc-bmc3         bmc-22          5400  release"
  "stream_prove      stream      stream.sby      prove              smtbmc-yices     k-induction-2   1700  ci"
  "core_drop         core        core.sby        drop               abc-bmc3         bmc-20          3600  ci"
  "core_slots        core        core.sby        slots              abc-bmc3         bmc-18          2400  release"
  "core_epoch        core_epoch  core_epoch.sby  epoch              abc-bmc3         bmc-21          2600  ci"
  "epoch_fill        core_epoch  core_epoch.sby  fill               abc-bmc3         bmc-20          2800  ci"
  "core_fill         core        core.sby        fill               abc-bmc3         bmc-27          2300  ci"
  "fdw_stream        fdw         fdw.sby         stream             abc-bmc3         bmc-24          3200  ci"
  "core_move_reach   core_epoch  core_epoch.sby  reach_move_header  abc-bmc3         reach-22         600  release"
  "core_order        core        core.sby        order              abc-bmc3         bmc-27          2200  ci"
  "stream_cover      stream      stream.sby      cover              smtbmc-bitwuzla  cover-15        2000  ci"
  "core_order_reach  core        core.sby        reach_second       abc-bmc3         reach-27        1800  ci"
  "fdw_epoch         fdw         fdw.sby         epoch              abc-bmc3         bmc-21          1000  ci"
  "core_fill_reach   core        core.sby        reach_fill         abc-bmc3         reach-27        1100  ci"
  "core_reach        core        core.sby        reach              abc-bmc3         reach-20        1200  ci"
  "fdw_progress      fdw         fdw.sby         progress           abc-bmc3         bmc-24          1000  ci"
  "stream_bmc        stream      stream.sby      bmc                abc-bmc3         bmc-10          1100  ci"
  "core_drop_reach   core        core.sby        reach_tag          abc-bmc3         reach-20         900  ci"
  "freelist_cover    buffer      freelist.sby    cover              smtbmc-bitwuzla  cover-20         300  ci"
  "fdw_held_reach    fdw         fdw.sby         reach_held         abc-bmc3         reach-21         300  ci"
  "freelist_prove    buffer      freelist.sby    prove              smtbmc-bitwuzla  k-induction-2    300  ci"
  "fdw_latency_reach fdw         fdw.sby         reach_latency      abc-bmc3         reach-24         300  ci"
  "fdw_stop_reach    fdw         fdw.sby         reach_stop         abc-bmc3         reach-24         300  ci"
  "fdw_drop_reach    fdw         fdw.sby         reach_drop         abc-bmc3         reach-24         300  ci"
  "fdw_span_reach    fdw         fdw.sby         reach_span         abc-bmc3         reach-21         300  ci"
  "fdw_stall_reach   fdw         fdw.sby         reach_stall        abc-bmc3         reach-21         300  ci"
  "fdw_retire_reach  fdw         fdw.sby         reach_retire       abc-bmc3         reach-21         300  ci"
  "fdw_done_reach    fdw         fdw.sby         reach_done         abc-bmc3         reach-24         300  ci"
)

# Rows that a make include adds to PROOF_TABLE of the Makefile, each ended by ';'
IFS=';' read -ra rows <<< "${FORMAL_TABLE:-}"
for row in "${rows[@]}"; do
  read -ra fields <<< "$row"
  [[ ${#fields[@]} -gt 0 ]] && proofs+=("${fields[*]}")
done

# Proofs expected to fail, one per line: name and reason
known_file="$here/known_failures.txt"

known_reason() {
  [[ -f "$known_file" ]] || return 1
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' \
    "$known_file"
}

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 folder=$2 file=$3 task=$4 engine=$5 depth=$6 limit=$7
  local work="$build/$name"
  local start end verdict status note=""
  for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
    if ! command -v "$tool" > /dev/null; then
      echo "ERROR $name $tool not found" > "$build/$name.result"
      return
    fi
  done

  rm -rf "$work"
  start=$(date +%s)
  (cd "$here/$folder" && timeout --kill-after=30 "$limit" sby -f -d "$work" "$file" "$task") \
    > "$build/$name.log" 2>&1
  case $? in
    124 | 137) note=" (wall-clock limit of $limit s reached)" ;;
  esac
  end=$(date +%s)

  # Only a PASS in the status file counts. An undriven wire in the model
  # would make a property vacuous, so it turns a pass into an error.
  status=$(awk 'NR == 1 { print $1 }' "$work/status" 2> /dev/null)
  case "$status" in
    PASS) verdict=PASS ;;
    FAIL) verdict=FAIL ;;
    *) verdict=ERROR ;;
  esac

  # A reach task asserts that its covers are not all reached, so it passes
  # only when the engine finds the trace that reaches them
  if [[ $depth == reach-* ]]; then
    if [[ $status == FAIL ]] && grep -q "was asserted in frame" "$build/$name.log"; then
      verdict=PASS
    elif [[ $status == PASS ]]; then
      verdict=FAIL
    fi
  fi
  if [[ $verdict == PASS ]] && grep -q "has no driver" "$work"/model/design*.log 2> /dev/null; then
    verdict=ERROR
  fi

  printf '%-5s %-17s %-16s %-14s %4d s%s\n' "$verdict" "$name" "$engine" "$depth" \
    "$((end - start))" "$note" > "$build/$name.result"
}

# Proofs of the set that match FORMAL_ONLY
names=()
for entry in "${proofs[@]}"; do
  read -r name _ <<< "$entry"
  [[ ${entry##* } == "$set_name" && $name =~ $only ]] && names+=("$name")
done

case "${1:-}" in
  --list)
    printf '%s\n' "${names[@]}"
    ;;
  --one)
    [[ $# -eq 3 ]] || { echo "usage: $0 --one NAME DIR" >&2; exit 2; }
    mkdir -p "$3" || exit 2
    build=$(cd "$3" && pwd)
    for entry in "${proofs[@]}"; do
      # shellcheck disable=SC2086
      [[ ${entry%% *} == "$2" ]] && { run_one ${entry% *}; exit 0; }
    done
    echo "ERROR $2 is no proof of formal/run.sh" > "$build/$2.result"
    ;;
  --summary)
    [[ $# -eq 2 ]] || { echo "usage: $0 --summary DIR" >&2; exit 2; }
    if [[ ${#names[@]} -eq 0 ]]; then
      echo "formal: no proof in the set $set_name matches '$only'"
      echo "formal: 0 passed, 1 failed"
      exit 1
    fi
    passed=0
    failed=0
    known=0
    for name in "${names[@]}"; do
      if [[ ! -s "$2/$name.result" ]]; then
        echo "ERROR $name no result"
        failed=$((failed + 1))
        continue
      fi
      line=$(cat "$2/$name.result")
      if [[ ${line%% *} == PASS ]]; then
        echo "$line"
        passed=$((passed + 1))
      elif reason=$(known_reason "$name"); then
        echo "$line (known failure: $reason)"
        known=$((known + 1))
      else
        echo "$line"
        failed=$((failed + 1))
      fi
    done
    if [[ $known -gt 0 ]]; then
      echo "formal: $known known failure(s), listed in formal/known_failures.txt"
    fi
    echo "formal: $passed passed, $failed failed"
    [[ $failed -eq 0 ]]
    ;;
  *)
    echo "usage: $0 --list | --one NAME DIR | --summary DIR" >&2
    exit 2
    ;;
esac
