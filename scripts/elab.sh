#!/usr/bin/env bash
# usage: scripts/elab.sh FILELIST LOGFILE [TOP]
set -euo pipefail
flist=$1
log=$2
top=${3:-sq_top}
mkdir -p "$(dirname "$log")"
export TMPDIR=/tmp

cuts=$(dirname "$0")/elab_cuts.v

# Yosys's check pass copies a cell's whole port for every bit-to-bit edge it records, so its time
# grows with the square of a cell's width. Register arrays are therefore read as registers, as in
# the flow, and any memory that is still inferred with 1,024 bits or more per word is mapped, and
# every bitwise cell wider than 64 bits is cut into 64-bit slices (elab_cuts.v). These steps keep
# the driver, the users and the combinational paths of every bit. The cut runs as a single techmap
# iteration, because each further one walks the whole design and no slice needs another cut.
yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS --no-implicit-memories -f $flist --top $top;
  hierarchy -check -top $top;
  proc;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr;
  tee -o $log.stat stat -top $top;

  memory_collect;
  memory_map t:\$mem_v2 r:WIDTH>=1024 %i;
  memory_unpack;
  bwmuxmap;
  demuxmap;
  techmap -max_iter 1 -map $cuts r:WIDTH>64 r:Y_WIDTH>64 %u;
  tee -o $log.cut stat -width;
  check -assert
"
grep -Eq "^ +[0-9]+ +cells$" "$log.stat" || { echo "elab: no statistics in $log.stat" >&2; exit 1; }
echo "elab: $flist clean"
