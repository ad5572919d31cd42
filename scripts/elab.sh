#!/usr/bin/env bash
# usage: scripts/elab.sh FILELIST LOGFILE
set -euo pipefail
flist=$1
log=$2
mkdir -p "$(dirname "$log")"
export TMPDIR=/tmp
yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS -f $flist --top sq_top;
  hierarchy -check -top sq_top;
  proc;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
  check -assert;
  tee -o $log.stat stat -top sq_top
"
grep -Eq "^ +[0-9]+ +cells$" "$log.stat" || { echo "elab: no statistics in $log.stat" >&2; exit 1; }
echo "elab: $flist clean"
