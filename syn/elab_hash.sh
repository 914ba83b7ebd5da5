#!/usr/bin/env bash
# Hash of the elaborated logic of one unit at one commit

set -euo pipefail

usage="usage: elab_hash.sh COMMIT UNIT [NAME VALUE ...]"
commit=${1:?$usage}
unit=${2:?$usage}
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp

command -v yosys > /dev/null || { echo "elab_hash: yosys not found"; exit 1; }

# Take the sources of the commit, not the work tree
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
git -C "$root" archive "$commit" rtl | tar -x -C "$work"
cd "$work"

# Read the unit as the flow does, from its own list or the unit list
list=rtl/qph_units.f
[ -f "rtl/$unit.f" ] && list=rtl/$unit.f
files=$(grep -v '^//' "$list" | grep -v '^$' | tr '\n' ' ')
params=""
while [ $# -ge 2 ]; do
  params="$params -G $1=$2"
  shift 2
done

# Drop source positions and enumerate internal names, so that comments,
# renamed locals and moved lines leave the hash unchanged
yosys -q -p "read_slang -Irtl/common $files --top $unit $params; hierarchy -top $unit; \
  proc; flatten; opt_clean -purge; setattr -unset src; setattr -mod -unset src; \
  rename -enumerate; write_rtlil elab.il" > yosys.log 2>&1 \
  || { tail -20 yosys.log; echo "elab_hash: $unit at $commit FAILED"; exit 1; }
echo "$unit $commit $(grep -v '^#\|autoidx' elab.il | md5sum | cut -c1-12)"
