#!/usr/bin/env bash
set -u
module=$1
out=$2

# SETS AND CHECKS
# The module is proved once for each set of parameters that the design gives
# it. On the netlist of the layout (AG_EQUIV_NETLIST), every module variant
# that an instance of a set uses is proved with that set, and the variants of
# one set share the hints of one synthesis of the set alone.
rm -rf "$out"
mkdir -p "$out"
$AG_EQUIV_SETS_CMD "$module" "$out/sets" || exit 5
netlist=()
if [[ -n ${AG_EQUIV_NETLIST:-} ]]; then
  netlist=(--netlist "$AG_EQUIV_NETLIST")
fi
python3 "$AG_ROOT/syn/box_variants.py" --module "$module" --sets "$out/sets/sets.txt" \
  --reference "$out/sets/reference.v" "${netlist[@]}" --output "$out/variants.txt" || exit 5

# CHECKS
# All checks are listed before they run, so that one that never ends counts
# as not run.
failed=0
first=""
cut -d ' ' -f 1 "$out/variants.txt" > "$out/checks.txt"
while read -r folder box variant parameters paths; do
  [[ $parameters == - ]] && parameters=""
  stages=""
  if [[ -n ${AG_EQUIV_NETLIST:-} ]]; then
    if [[ $box == "${first%% *}" ]]; then
      stages=${first#* }
    else
      first="$box $out/$folder/synth/stages"
    fi
  fi
  echo "$module: $folder, $box ${parameters:-(defaults)}, at $paths"
  AG_EQUIV_PARAMETERS=${parameters//,/ } AG_EQUIV_MODULE=${variant#-} AG_EQUIV_STAGES=$stages \
    $AG_EQUIV_UNIT_CMD "$module" "$out/$folder" < /dev/null || failed=1
done < "$out/variants.txt"
exit $failed
