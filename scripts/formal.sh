#!/usr/bin/env bash
# ============================================================================
# formal.sh : proofs, harness simulations and mutant equivalence checks
# ============================================================================
set -u
out=${1:-build/formal}
jobs=${2:-2}
mkdir -p "$out"
out=$(cd "$out" && pwd)
root=$(pwd)
status=0
started=$(date +%s)

# Proof tasks and harness simulations that fail and are listed as known
# issues, one name a line among the test names
mapfile -t known < <(grep -v '^#' "$root/dv/known_failures.txt" 2>/dev/null | awk 'NF {print $1}')
is_known() {
  local name=$1 entry
  for entry in "${known[@]}"; do [ "$entry" = "$name" ] && return 0; done
  return 1
}

# ============================================================================
# Proofs
# ============================================================================

# The proofs read a copy of rtl/ in which every assertion that Yosys can read
# is kept (a one-clock A |-> B as !(A) || (B)) and the rest are blanked
src=$out/src
rm -rf "$src"
mkdir -p "$src"
if ! python3 formal/rbd_sva_copy.py rtl "$src/rtl" "$out/unread.txt"; then
  echo "FAIL formal: assertion copy of rtl/ not made"
  exit 1
fi
ln -s "$root/formal" "$src/formal"

# Each task has its own time-out in its .sby file. This one only catches a
# task that hangs outside the engines.
run_task() {
  local proof=$1 task=$2
  rm -rf "$out/${proof}_$task"
  (cd "$src" && timeout 1800 sby -f -d "$out/${proof}_$task" "formal/$proof.sby" "$task") \
    >"$out/${proof}_$task.log" 2>&1
  echo $? >"$out/${proof}_$task.rc"
}
export -f run_task
export out src

tasks=()
for sby_file in formal/*.sby; do
  [ -e "$sby_file" ] || continue
  proof=$(basename "$sby_file" .sby)
  for task in $(sby --dumptasks "$sby_file"); do
    tasks+=("$proof $task")
  done
done
if [ ${#tasks[@]} -eq 0 ]; then
  echo "FAIL formal: no proof tasks"
  exit 1
fi

# ============================================================================
# Mutant equivalence checks
# ============================================================================

# A check names its row of the mutant table in its file name (m04_saturate
# or ldpc_m30). It runs in its own folder, where rtl/ and formal/ point at
# the repository and gate/ holds the mutated file at its repository path,
# so the .eqy file names both copies by relative paths.
table=dv/mutants/mutants.tsv
checks=()
for eqy_file in formal/equiv/*.eqy; do
  [ -e "$eqy_file" ] || continue
  check=$(basename "$eqy_file" .eqy)
  id=$(printf '%s\n' "$check" | grep -oiE '(^|_)m[0-9]+(_|$)' | head -n 1 | tr -d _ |
    tr '[:lower:]' '[:upper:]')
  run=$out/equiv/$check
  rm -rf "$run"
  mkdir -p "$run"
  ln -s "$root/rtl" "$run/rtl"
  ln -s "$root/formal" "$run/formal"

  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$id" ] || [ -z "$row" ]; then
    echo "FAIL $check (no row ${id:-named} in the mutant table)"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file line _ _ old new <<<"$row"
  mkdir -p "$run/gate/$(dirname "$file")"
  cp "$file" "$run/gate/$file"
  if ! python3 scripts/mutants_apply.py "$run/gate/$file" "$line" "$old" "$new"; then
    echo "FAIL $check ($file:$line no longer holds the old text)"
    status=1
    continue
  fi
  checks+=("$check $eqy_file")
done

# A check that runs past 30 minutes is undecided, so it fails
run_check() {
  local check=$1 eqy_file=$2 begin
  begin=$(date +%s)
  (cd "$out/equiv/$check" && timeout 1800 eqy -f -d work "$root/$eqy_file" \
    >eqy.log 2>&1)
  echo $? >"$out/equiv/$check.rc"
  echo $(($(date +%s) - begin)) >"$out/equiv/$check.time"
}
export -f run_check
export root

# ============================================================================
# Runs
# ============================================================================

# The equivalence checks and the proof tasks share one pool of JOBS. The
# longest are started first, by the times of the last run in this folder,
# and a job without a time counts as the longest.
run_job() {
  local kind=$1 name=$2 begin
  begin=$(date +%s)
  case $kind in
    equiv) run_check "$name" "$3" ;;
    proof) run_task "$name" "$3" ;;
  esac
  printf '%s\t%s\n' "$kind $name $3" $(($(date +%s) - begin)) >>"$out/job_times.new"
}
export -f run_job
rm -f "$out/job_times.new"
{
  for entry in "${checks[@]}"; do echo "equiv $entry"; done
  for entry in "${tasks[@]}"; do echo "proof $entry"; done
} | awk -F'\t' -v times="$out/job_times.tsv" '
  BEGIN { while ((getline line < times) > 0) { split(line, f, "\t"); seconds[f[1]] = f[2] } }
  { print (($0 in seconds) ? seconds[$0] : 1e9) "\t" $0 }' |
  sort -s -t$'\t' -k1,1nr | cut -f2- | xargs -P "$jobs" -L 1 bash -c 'run_job "$@"' _
mv "$out/job_times.new" "$out/job_times.tsv"
pool_done=$(date +%s)

# ============================================================================
# Harness simulations
# ============================================================================

# Each harness is run in Verilator on random legal traffic, with its
# invariants and the concurrent copies of its properties as assertions.
# The builds run one at a time, after the proofs, because each takes four
# compiler jobs.
sims=()
for sim_dir in formal/sim/*/; do
  [ -d "$sim_dir" ] || continue
  sim=$(basename "$sim_dir")
  sims+=("$sim")
  rm -rf "$out/sim/$sim"
  timeout 1800 scripts/sim.sh "$sim_dir" "$out/sim/$sim" >"$out/sim_$sim.log" 2>&1
  echo $? >"$out/sim_$sim.rc"
done
sims_done=$(date +%s)

# The mutant table's own checks in dv/mutants/equiv have their own runner,
# which must be present whenever that folder is
mutants_equiv=none
if [ -d dv/mutants/equiv ]; then
  begin=$(date +%s)
  if [ ! -x scripts/mutants_equiv.sh ]; then
    mutants_equiv=missing
  elif scripts/mutants_equiv.sh "$out/mutants_equiv" "$jobs" >"$out/mutants_equiv.log" 2>&1; then
    mutants_equiv=pass
  else
    mutants_equiv=fail
  fi
  echo $(($(date +%s) - begin)) >"$out/mutants_equiv.time"
fi

# ============================================================================
# Results
# ============================================================================

# Proofs
# Every task with its result, time and depth, then every property of the
# task with its own result and source line. A proof holds at every depth, a
# bounded check names its depth, and anything else fails unless the task is
# a listed known failure that ends with a counterexample.
proven=0
failed=0
known_failed=0
for entry in "${tasks[@]}"; do
  read -r proof task <<<"$entry"
  name=${proof}_$task
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo none)
  config=$out/$name/config.sby
  mode=$(sed -n "s/^mode[[:space:]]*//p" "$config" 2>/dev/null | head -n 1)
  depth=$(sed -n "s/^depth[[:space:]]*//p" "$config" 2>/dev/null | head -n 1)
  engine=$(sed -n '/^\[engines\]/{n;p}' "$config" 2>/dev/null)
  wall=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$out/$name.log" | tail -n 1)
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$/\1/p' "$out/$name.log" | tail -n 1)
  done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$out/$name.log" 2>/dev/null | tail -n 1)
  times="${wall:-?} s, ${cpu:-?} s of processor time"

  if [ "$rc" = 0 ] && [ "$mode" = prove ] && [ "${engine%% *}" = smtbmc ]; then
    result="PROVEN all depths, k-induction at depth $depth ($engine)"
  elif [ "$rc" = 0 ] && [ "$mode" = prove ]; then
    result="PROVEN all depths ($engine)"
  elif [ "$rc" = 0 ] && [ "$mode" = bmc ]; then
    result="BOUNDED holds to depth $depth ($engine)"
  elif [ "$rc" = 0 ] && [ "$mode" = cover ]; then
    result="COVERED within depth $depth ($engine)"
  elif [ "$rc" = 124 ]; then
    result="FAIL timed out"
  elif [[ $done_line == "DONE (TIMEOUT"* ]]; then
    result="FAIL timed out in sby"
  elif [[ $done_line == "DONE (FAIL"* ]]; then
    result="FAIL counterexample ($engine)"
  elif [[ $done_line == "DONE (UNKNOWN"* ]]; then
    result="FAIL undecided ($engine)"
  else
    result="FAIL (sby rc $rc, ${done_line:-no result})"
  fi
  task_failed=0
  case $result in
    FAIL\ counterexample*)
      if is_known "$name"; then
        result="KNOWN ${result#FAIL }, a listed known failure"
        known_failed=$((known_failed + 1))
      else
        task_failed=1
      fi ;;
    FAIL*) task_failed=1 ;;
    *)
      proven=$((proven + 1))
      is_known "$name" && result="$result (listed as a known failure, now passing)" ;;
  esac
  echo "$result $name, $times"

  if ! python3 - "$out/$name/status.sqlite" "$src" "$mode" "$depth" <<'EOF'; then
import json, pathlib, re, sqlite3, sys
database, source, mode, depth = sys.argv[1:5]
connection = sqlite3.connect(database)
columns = {row[1] for row in connection.execute("pragma table_info(task_property)")}
where = "src" if "src" in columns else "location"
rows = connection.execute(
    f"select id, {where}, kind, name from task_property order by {where}, id").fetchall()
if not rows:
    sys.exit(1)
failed = False
listed = []
for ident, location, kind, name in rows:
    last = connection.execute(
        "select status, data from task_property_status where task_property = ? "
        "order by id desc limit 1", (ident,)).fetchone()
    status = last[0] if last else "NONE"
    step = json.loads(last[1] or "{}").get("step") if last else None
    if status == "PASS" and mode == "prove":
        result = "PROVEN all depths"
    elif status == "PASS" and mode == "bmc":
        result = f"HOLDS to depth {depth}"
    elif status == "PASS" and mode == "cover":
        result = f"REACHED at step {step}" if step is not None else "REACHED"
    elif status == "FAIL":
        result = f"FAILS at step {step}"
        failed = True
    elif mode == "bmc" and step is not None and kind == "ASSERT":
        # Checked up to the step at which the task ended
        result = f"HOLDS to step {step}"
    elif step is None:
        result = "UNDECIDED"
        failed = True
    else:
        result = f"UNDECIDED past step {step}"
        failed = True

    # A property without a source line is listed by its cell name
    if ":" not in location:
        text = f"{json.loads(name)[-1].lstrip(chr(92))} (no source line)"
    else:
        path, span = location.rsplit(":", 1)
        parts = span.split("-")
        first, final = int(parts[0].split(".")[0]), int(parts[-1].split(".")[0])
        lines = (pathlib.Path(source) / path).read_text().splitlines()[first - 1:final]
        text = re.sub(r"\s+", " ", " ".join(lines)).strip().removesuffix(");")
        text = re.sub(r"^(\w+ ?: )?(assert|assume|cover) property \(@\(posedge clk\) "
                      r"(disable iff \(!rst_n\) )?", "", text)
        text = f"{path}:{first}  {text[:90]}"
    listed.append((result, kind, text))

# The instances of a property in a generate loop share a line, and are
# counted on it when their results agree
for (result, kind, text) in dict.fromkeys(listed):
    count = listed.count((result, kind, text))
    label = f"{result} x{count}" if count > 1 else result
    print(f"  {label:<28} {kind:<6} {text}")
sys.exit(2 if failed else 0)
EOF
    [[ $result == KNOWN* ]] || task_failed=1
    [[ $result == KNOWN* ]] || echo "  FAIL $name: property list missing, or a property not proven"
  fi
  if [ $task_failed -eq 1 ]; then
    failed=$((failed + 1))
    status=1
    grep -E 'summary|DONE|ERROR' "$out/$name.log" | tail -n 8
  fi

  # Progress bound beside the specification's own
  if [ "$mode" = prove ]; then reach="all depths"; else reach="depth $depth"; fi
  awk -F'\t' -v task="$name" -v reach="$reach" '$1 == task {
    printf "  BOUND %s, checked to %s\n        specification: %s\n", $2, reach, $3 }' \
    formal/bounds.tsv
done

# Assertions of the proved units that Yosys cannot read
python3 - "$out" <<'EOF'
import glob, sqlite3, sys
out = sys.argv[1]
read = set()
for database in glob.glob(f"{out}/*/status.sqlite"):
    connection = sqlite3.connect(database)
    columns = {row[1] for row in connection.execute("pragma table_info(task_property)")}
    where = "src" if "src" in columns else "location"
    for (location,) in connection.execute(f"select {where} from task_property"):
        if location.startswith("rtl/"):
            read.add(location.split(":")[0])
for line in open(f"{out}/unread.txt"):
    if line.split(":")[0] in read:
        print(f"NOT READ {line.rstrip()}")
EOF

# Harness simulations
simulated=0
for sim in "${sims[@]}"; do
  run=$out/sim/$sim
  if [ "$(cat "$out/sim_$sim.rc")" = 0 ] && grep -q '^TEST PASSED' "$run/run.log"; then
    summary=$(grep -v '^TEST\|^-\|^\[' "$run/run.log" | head -n 1)
    echo "PASS sim $sim ($summary)"
    simulated=$((simulated + 1))
  elif is_known "sim_$sim"; then
    echo "KNOWN FAIL sim $sim, a listed known failure (see $run/run.log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL sim $sim (see $run/run.log)"
    grep -E '%Error|TEST FAILED' "$run/run.log" "$run/build.log" 2>/dev/null | head -n 5
    failed=$((failed + 1))
    status=1
  fi
done
if [ $simulated -eq 0 ] && [ $failed -eq 0 ]; then
  echo "FAIL formal: no harness simulation"
  status=1
fi

# Equivalence checks
for entry in "${checks[@]}"; do
  read -r check _ <<<"$entry"
  rc=$(cat "$out/equiv/$check.rc" 2>/dev/null || echo none)
  seconds=$(cat "$out/equiv/$check.time" 2>/dev/null || echo "?")
  if [ "$rc" = 0 ] && grep -q 'DONE (PASS' "$out/equiv/$check/eqy.log"; then
    echo "EQUIVALENT $check, $seconds s"
  else
    echo "FAIL $check (eqy rc $rc), $seconds s"
    grep -E 'ERROR|FAIL|DONE' "$out/equiv/$check/eqy.log" | tail -n 8
    status=1
  fi
done
case $mutants_equiv in
  missing)
    echo "FAIL dv/mutants/equiv (scripts/mutants_equiv.sh missing)"
    status=1 ;;
  pass | fail)
    cat "$out/mutants_equiv.log"
    echo "dv/mutants/equiv checks: $(cat "$out/mutants_equiv.time") s"
    if [ $mutants_equiv = fail ]; then
      echo "FAIL dv/mutants/equiv (scripts/mutants_equiv.sh)"
      status=1
    fi ;;
esac

finished=$(date +%s)
echo "time: proofs and equivalence checks $((pool_done - started)) s, harness simulations" \
  "$((sims_done - pool_done)) s, dv/mutants/equiv $(cat "$out/mutants_equiv.time" 2>/dev/null || echo 0) s," \
  "$jobs jobs"
echo "formal: $proven tasks proven or reached, $known_failed listed known failures," \
  "$failed failed, $simulated harness simulations passed, $((finished - started)) s"
exit $status
