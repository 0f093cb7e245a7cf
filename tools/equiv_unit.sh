#!/usr/bin/env bash
set -u
top=$1
out=$2

# SYNTHESIS
export AG_SYNTH_TOP=$top
export AG_SYNTH_OUT=$out/synth
mkdir -p "$out"
start=$(date +%s)
if ! gatesyn "$AG_ROOT/tools/synth.tcl" > "$out/synth.log" 2>&1; then
  tail -n 20 "$out/synth.log"
  echo "$top: synthesis failed"
  exit 5
fi

# REFERENCE AND JOB
run=$out/check
rm -rf "$run"
mkdir -p "$run/in/lib"
boxes=()
for module in ${AG_SYNTH_BLACKBOXES:-}; do
  boxes+=(--blackbox "$module")
done
gatesyn ref --top "$top" --ignore-assertions "${boxes[@]}" --findings "$run/in/${top}_ref.findings" \
  -o "$run/in/${top}_ref.v" -f "$AG_SYNTH_FILE_LIST" > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "$top: reference failed"
  exit 5
}
cp "$AG_SYNTH_OUT/$top.v" "$run/in/"
cp -r "$AG_SYNTH_OUT/stages" "$run/in/"
libs=()
for lib in $AG_SYNTH_LIBS; do
  cp "$lib" "$run/in/lib/"
  libs+=("'in/lib/$(basename "$lib")'")
done
sed -e "s/@TOP@/$top/g" -e "s|@LIBS@|$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')|" \
  -e "s/@BUDGET@/${AG_EQUIV_BUDGET:-1800}/" -e "s/@THREADS@/${AG_EQUIV_THREADS:-2}/" \
  -e "s/@CONTROL_RULE@/${AG_EQUIV_CONTROL_RULE:-on}/" \
  "$AG_ROOT/tools/eqcheck_unit.yaml" > "$run/job.yaml"

# CHECK
cd "$run"
eqcheck --config job.yaml > equivalence.log 2>&1
code=$?
echo $code > exit_code
end=$(date +%s)
echo "$top: exit $code in $((end - start)) s"
grep -h 'Verdict' eqcheck.log 2>/dev/null | tail -n 1
exit $code
