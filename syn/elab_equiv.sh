#!/usr/bin/env bash
# Equivalence of one unit's elaborated logic at two commits

set -euo pipefail

usage="usage: elab_equiv.sh OLD_COMMIT NEW_COMMIT UNIT"
old=${1:?$usage}
new=${2:?$usage}
unit=${3:?$usage}
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp

command -v yosys > /dev/null || { echo "elab_equiv: yosys not found"; exit 1; }

# Take the sources of both commits, not the work tree
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
reads=()
for side in old new; do
  commit=${!side}
  mkdir -p "$work/$side"
  git -C "$root" archive "$commit" rtl | tar -x -C "$work/$side"
  list=rtl/qph_units.f
  [ -f "$work/$side/rtl/$unit.f" ] && list=rtl/$unit.f
  files=$(grep -v '^//' "$work/$side/$list" | grep -v '^$' | sed "s#^#$work/$side/#" | tr '\n' ' ')
  reads+=("read_slang -I$work/$side/rtl/common $files --top $unit; hierarchy -top $unit; \
proc; flatten; memory -nomap; opt_clean -purge; rename $unit $side; design -stash $side")
done

# Match the two netlists by name and prove the unmatched logic by induction
echo "elab_equiv: $unit at $old against $new"
yosys -p "${reads[0]}; ${reads[1]}; design -copy-from old -as old old; \
  design -copy-from new -as new new; memory_map; opt_clean; async2sync; \
  equiv_make old new equiv; hierarchy -top equiv; equiv_simple -seq 2; equiv_induct -seq 2; \
  equiv_status -assert" > "$work/yosys.log" 2>&1 \
  || { tail -20 "$work/yosys.log"; echo "elab_equiv: $unit FAILED"; exit 1; }
grep -A2 "^Found [0-9]* \$equiv cells" "$work/yosys.log" | sed 's/^/elab_equiv: /'
echo "elab_equiv: $unit PASS"
