#!/usr/bin/env bash
set -u
module=$1
out=$2

# REFERENCE OF THE DESIGN WITH THE MODULE BOXED
# gatesyn ref names each set of parameters that the design gives the module as
# a box of its own (MODULE__HASH) and lists the values in comments of its file
# of boxes. The same names stand in the reference of every check that boxes
# the module, so they name the sets in all checks.
mkdir -p "$out"
rm -f "$out/sets.txt"
ref_options=(--boxes-by-parameters --blackbox "$module")
for lib in $AG_SYNTH_LIBS; do
  ref_options+=(--lib "$lib")
done
for box in ${AG_SYNTH_BLACKBOXES:-}; do
  for lib in $AG_SYNTH_LIBS; do
    [[ $(basename "$lib") == "$box".lib* ]] && continue 2
  done
  ref_options+=(--blackbox "$box")
done
gatesyn ref --top "${AG_EQUIV_SETS_TOP:-ag_top}" --ignore-assertions "${ref_options[@]}" \
  -o "$out/reference.v" -f "$AG_SYNTH_FILE_LIST" > "$out/ref.log" 2>&1 || {
  tail -n 20 "$out/ref.log"
  echo "$module: reference of the design failed"
  exit 5
}

# SETS
# One line a set: the box name, then NAME=VALUE for each parameter given, in
# decimal. A box under the plain name takes the defaults.
python3 - "$module" "$out/reference.v" "$out/reference.v.boxes" "$out/sets.txt" <<'EOF'
import re
import sys

module, reference, boxes, output = sys.argv[1:]
comment = re.compile(r'^//\s*(\S+):\s*' + re.escape(module) + r'\s*#\((.*)\)\s*$')
value = re.compile(r"\.(\w+)\((?:\d*'[sS]?([bBoOdDhH])([0-9a-fA-F_]+)|(\d+))\)")
bases = {"b": 2, "o": 8, "d": 10, "h": 16}
lines = []
with open(boxes, encoding="utf-8") as handle:
    for line in handle:
        match = comment.match(line.strip())
        if not match:
            continue
        parameters = []
        for name, base, digits, plain in value.findall(match.group(2)):
            number = int(digits.replace("_", ""), bases[base.lower()]) if base else int(plain)
            parameters.append(f"{name}={number}")
        lines.append(" ".join([match.group(1)] + parameters))
with open(reference, encoding="utf-8") as handle:
    if re.search(r'^\s*' + re.escape(module) + r'\s', handle.read(), re.MULTILINE):
        lines.append(module)
if not lines:
    sys.exit(f"parameter_sets: {module} is not instantiated in the design")
with open(output, "w", encoding="utf-8") as handle:
    handle.write("\n".join(sorted(lines)) + "\n")
print(f"{module}: {len(lines)} sets of parameters")
EOF
