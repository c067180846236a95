#!/usr/bin/env bash
# Build one testbench for every test that shares it
#
#   shared_build.sh <build dir> <verilator command...>
#
# The first test to arrive builds under a lock and the others wait for it.
# A build is reused only while no source under rtl/, dv/ or syn/lint/ is
# newer than it.
set -euo pipefail

dir=$1
shift
mkdir -p "$dir"
exec 9>"$dir/lock"
flock 9

if [ -x "$dir/obj/Vtb" ] && [ -z "$(find rtl dv syn/lint -type f -newer "$dir/obj/Vtb" -print -quit)" ]; then
  echo "reusing the build in $dir"
  exit 0
fi

echo "building $dir"
rm -rf "$dir/obj"
"$@" --Mdir "$dir/obj" -o Vtb
