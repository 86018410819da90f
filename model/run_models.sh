#!/usr/bin/env bash
# =============================================================================
# run_models.sh : build and run the rumur models
# =============================================================================

set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build="${MODEL_BUILD:-${TMPDIR:-/tmp}/crw-model}"

# an argument that names no model is the build folder, as make model passes it
if [ $# -gt 0 ] && [ "$1" != protocol ] && [ "$1" != pipeline ]; then
  build="$1"
  shift
fi
threads="${MODEL_THREADS:-4}"
limit="${MODEL_LIMIT:-300}"

# rumur from the Debian package
if ! command -v rumur > /dev/null; then
  if [ "$(id -u)" -ne 0 ]; then
    echo "model: rumur is missing and apt-get needs root" >&2
    exit 1
  fi
  apt-get update
  DEBIAN_FRONTEND=noninteractive apt-get install -y rumur
fi
command -v python3 > /dev/null || { echo "model: python3 is missing" >&2; exit 1; }

mkdir -p "$build"

# Runs are configurations of one model file. Each is a copy in the build folder with
# constants rewritten. A cover tagged with a run name, such as "[one_line] ...", is kept
# only in that run.
runs_protocol=(
  "one_line|NumLines=1 NumGen=1 MaxReqs=2"
  "two_lines|NumGen=2 MaxReqs=2 EnableIo=false EnableAtomic=false EnableEvictClean=false EnableUpgrade=false FillerLine1=true"
)
runs_pipeline=(
  "errors|CheckDrain=false"
  "drain|EnableScrub=false"
)

status=0

# one verifier run; prints its figures and returns nonzero on any failure
run_one() {
  local model="$1" name="$2" settings="$3" budget="$4"
  local src="$here/crw_$model.m"
  local base="$build/${model}_$name"
  local key value

  cp "$src" "$base.m" || return 1
  sed -i -E "/^ *cover \"\[[a-z_]+\]/{/^ *cover \"\[$name\]/!d}" "$base.m" || return 1
  for setting in $settings; do
    case "$setting" in
      *=*)
        key="${setting%%=*}"
        value="${setting#*=}"
        grep -Eq "^  $key +: " "$base.m" || { echo "model: $model has no constant $key" >&2; return 1; }
        sed -i -E "s/^(  $key +: ).*;/\1$value;/" "$base.m" || return 1
        ;;
      *)
        echo "model: bad setting $setting" >&2
        return 1
        ;;
    esac
  done

  local built start end rc=0
  built=$(date +%s.%N)
  rumur --quiet --colour off --output-format machine-readable --threads "$threads" \
    --deadlock-detection stuck --output "$base.c" "$base.m" || return 1
  cc -O2 -mcx16 -o "$base" "$base.c" -lpthread || return 1

  start=$(date +%s.%N)
  timeout "$budget" "$base" > "$base.xml" 2> "$base.err" || rc=$?
  end=$(date +%s.%N)
  echo "$start $end" > "$base.time"

  python3 - "$model" "$name" "$base.xml" "$base.err" "$rc" "$built" "$start" "$end" << 'EOF'
import sys
import xml.etree.ElementTree as et

model, name, xml_path, err_path, rc, built, start, end = sys.argv[1:]
rc = int(rc)
wall = float(end) - float(start)
build = float(start) - float(built)
label = f"{model}/{name}"

def fail(msg):
    print(f"FAIL  {label:22s} {msg}")
    sys.exit(1)

if rc == 124:
    fail(f"did not finish within its time limit ({wall:.0f} s)")
err = open(err_path).read().strip()
if err:
    fail("unparsed stderr: " + err.splitlines()[0])
try:
    root = et.parse(xml_path).getroot()
except et.ParseError as exc:
    fail(f"unparsed output ({exc})")
if root.tag != "rumur_run":
    fail("unparsed output: no rumur_run element")

summary = None
for item in root:
    if item.tag == "information" or item.tag == "progress":
        continue
    if item.tag == "cover_result":
        if int(item.get("count", "0")) == 0:
            fail(f'cover "{item.get("message")}" never hit')
        continue
    if item.tag == "error":
        message = item.findtext("message", default="?").strip()
        fail(f"violation: {message} (trace in {xml_path})")
    if item.tag == "summary":
        summary = item
        continue
    fail(f"unparsed output element <{item.tag}>")

if summary is None:
    fail("no summary in the output")
if summary.get("errors") != "0" or rc != 0:
    fail(f"verifier reported errors={summary.get('errors')} exit={rc}")
states = int(summary.get("states"))
rules = int(summary.get("rules_fired"))
print(f"PASS  {label:22s} {states:>10,d} states {rules:>11,d} rules"
      f" {wall:7.1f} s run {build:6.1f} s build")
EOF
}

run_model() {
  local model="$1"
  local -n runs="runs_$model"
  local used=0 entry name settings span
  for entry in "${runs[@]}"; do
    name="${entry%%|*}"
    settings="${entry#*|}"
    if [ "$used" -ge "$limit" ]; then
      echo "FAIL  $model/$name not started: $model used its $limit s"
      return 1
    fi
    run_one "$model" "$name" "$settings" $((limit - used)) || return 1
    span=$(awk '{printf "%d", $2 - $1 + 0.999}' "$build/${model}_$name.time")
    used=$((used + span))
  done
  echo "      $model verifier time $used s of $limit s"
}

models=("$@")
[ ${#models[@]} -gt 0 ] || models=(protocol pipeline)
for model in "${models[@]}"; do
  case "$model" in
    protocol|pipeline) run_model "$model" || status=1 ;;
    *) echo "model: unknown model $model" >&2; status=1 ;;
  esac
done
exit $status
