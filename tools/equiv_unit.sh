#!/usr/bin/env bash
set -u
top=$1
out=$2

# SYNTHESIS
# The module is synthesized alone, with the parameters of AG_EQUIV_PARAMETERS
# (NAME=VALUE ..). Its netlist is checked, or, where AG_EQUIV_NETLIST names a
# netlist with modules, the module of that name in it, and the synthesis alone
# gives the hints. AG_EQUIV_STAGES, where set, gives them in its place.
mkdir -p "$out"
rm -f "$out/summary.txt"
start=$(date +%s)
parameters=(${AG_EQUIV_PARAMETERS:-})
export AG_SYNTH_PARAMETERS="${parameters[*]}"
export AG_SYNTH_BOXES_BY_PARAMETERS=1
if [[ -n ${AG_EQUIV_STAGES:-} ]]; then
  stages=$AG_EQUIV_STAGES
else
  export AG_SYNTH_TOP=$top
  export AG_SYNTH_OUT=$out/synth
  if ! gatesyn "$AG_ROOT/tools/synth.tcl" > "$out/synth.log" 2>&1; then
    tail -n 20 "$out/synth.log"
    echo "$top: synthesis failed"
    exit 5
  fi
  stages=$AG_SYNTH_OUT/stages
fi
netlist=${AG_EQUIV_NETLIST:-$out/synth/$top.v}

# REFERENCE AND JOB
run=$out/check
rm -rf "$run"
mkdir -p "$run/in/lib"

# Macros with a Liberty of their own are read from it, in the reference and in
# the job, and compared at their pins. Other modules named in
# AG_SYNTH_BLACKBOXES are black boxes of the reference, named by their
# parameters as in the synthesis.
libs=()
ref_options=(--boxes-by-parameters)
for parameter in "${parameters[@]}"; do
  ref_options+=(-G "$parameter")
done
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
gatesyn ref --top "$top" --ignore-assertions "${ref_options[@]}" \
  --findings "$run/in/${top}_ref.findings" -o "$run/in/${top}_ref.v" -f "$AG_SYNTH_FILE_LIST" \
  > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "$top: reference failed"
  exit 5
}

# A netlist with modules gives the module and those below it, without the
# black boxes, whose instances take the reference's names of the boxes by
# their paths. AG_EQUIV_MODULE names the module of the netlist where it is not
# the top, such as one variant of a module kept with parameters (NAME__HASH$1).
if [[ -n ${AG_EQUIV_NETLIST:-} ]]; then
  python3 "$AG_ROOT/syn/netlist_module.py" --netlist "$netlist" --top "$top" \
    --module "${AG_EQUIV_MODULE:-$top}" --boxes ${AG_SYNTH_BLACKBOXES:-} \
    --reference "$run/in/${top}_ref.v" --output "$run/in/$top.v" > "$out/module.log" 2>&1 || {
    cat "$out/module.log"
    echo "$top: module not taken from $netlist"
    exit 5
  }
else
  cp "$netlist" "$run/in/$top.v"
fi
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
printf 'exit %s\nseconds %s\n' "$code" "$((end - start))" > "$out/summary.txt"
echo "$top: exit $code in $((end - start)) s"
grep -h 'Verdict' eqcheck.log 2>/dev/null | tail -n 1
exit $code
