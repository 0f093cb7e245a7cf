#!/usr/bin/env bash
set -u
top=$1
out=$2

# SYNTHESIS
# A netlist given in AG_EQUIV_NETLIST, with its stages in AG_EQUIV_STAGES, is
# checked as it stands.
mkdir -p "$out"
start=$(date +%s)
if [[ -n ${AG_EQUIV_NETLIST:-} ]]; then
  netlist=$AG_EQUIV_NETLIST
  stages=${AG_EQUIV_STAGES:?AG_EQUIV_STAGES is not set}
else
  export AG_SYNTH_TOP=$top
  export AG_SYNTH_OUT=$out/synth
  export AG_SYNTH_BOXES_BY_PARAMETERS=1
  if ! gatesyn "$AG_ROOT/tools/synth.tcl" > "$out/synth.log" 2>&1; then
    tail -n 20 "$out/synth.log"
    echo "$top: synthesis failed"
    exit 5
  fi
  netlist=$AG_SYNTH_OUT/$top.v
  stages=$AG_SYNTH_OUT/stages
fi

# REFERENCE AND JOB
# AG_EQUIV_CUT names the instance and module of the reset synchronizer and the
# copies of its last stage. It is then a black box in the reference and cut out
# of a copy of the netlist.
run=$out/check
rm -rf "$run"
mkdir -p "$run/in/lib"

# Macros with a Liberty of their own are read from it, in the reference and in
# the job, and compared at their pins. Other modules named in
# AG_SYNTH_BLACKBOXES are black boxes of the reference.
libs=()
ref_options=()
if [[ ${AG_SYNTH_BOXES_BY_PARAMETERS:-0} == 1 ]]; then
  ref_options+=(--boxes-by-parameters)
fi
for lib in $AG_SYNTH_LIBS; do
  cp "$lib" "$run/in/lib/"
  libs+=("'in/lib/$(basename "$lib")'")
  ref_options+=(--lib "$lib")
done
for module in ${AG_SYNTH_BLACKBOXES:-}; do
  for lib in $AG_SYNTH_LIBS; do
    [[ $(basename "$lib") == "$module".lib* ]] && continue 2
  done
  ref_options+=(--blackbox "$module")
done
if [[ -n ${AG_EQUIV_CUT:-} ]]; then
  read -r cut_instance cut_module cut_copies <<< "$AG_EQUIV_CUT"
  ref_options+=(--blackbox "$cut_module")
  python3 "$AG_ROOT/syn/cut_reset_sync.py" --netlist "$netlist" --output "$run/in/$top.v" \
    --instance "$cut_instance" --module "$cut_module" --copies "${cut_copies:-1}" \
    > "$out/cut.log" 2>&1 || {
    cat "$out/cut.log"
    echo "$top: synchronizer not cut"
    exit 5
  }
else
  cp "$netlist" "$run/in/$top.v"
fi
gatesyn ref --top "$top" --ignore-assertions "${ref_options[@]}" \
  --findings "$run/in/${top}_ref.findings" -o "$run/in/${top}_ref.v" -f "$AG_SYNTH_FILE_LIST" \
  > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "$top: reference failed"
  exit 5
}
cp -r "$stages" "$run/in/stages"
sed -e "s/@TOP@/$top/g" -e "s|@LIBS@|$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')|" \
  -e "s/@BUDGET@/${AG_EQUIV_BUDGET:-1800}/" -e "s/@THREADS@/${AG_EQUIV_THREADS:-2}/" \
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
