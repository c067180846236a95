#!/usr/bin/env bash
# Build one testbench for every test that shares it
#
#   shared_build.sh <build dir> <verilator command...>
#   shared_build.sh --keyed <shared root> <test obj link> <verilator command...>
#
# The first test to arrive builds under a lock and the others wait for it.
# A build is reused only while its command, job counts aside, is the same
# and no source under rtl/, dv/ or syn/lint/ is newer than the start of that
# build. With --keyed the build directory is named after the top module and
# a hash of the whole command, so tests whose build commands are the same
# share one build, and the test's own obj directory links to it.
# BNC_BUILD_SLOTS, where set, limits how many builds run at once.
set -euo pipefail

link=""
if [ "$1" = --keyed ]; then
  root=$2
  link=$3
  shift 3
  top=tb
  previous=""
  for word in "$@"; do
    [ "$previous" = --top-module ] && top=$word
    previous=$word
  done
  dir=$root/$top-$(printf '%s\n' "$@" | sha1sum | cut -c1-10)
else
  dir=$1
  shift
fi
mkdir -p "$dir"

# Point the test's obj directory at the shared build
if [ -n "$link" ]; then
  mkdir -p "$(dirname "$link")"
  rm -rf "$link"
  ln -s "$(realpath "$dir")/obj" "$link"
fi

exec 9>"$dir/lock"
flock 9

# Reuse the build only if it was made by the same command, because a named
# build is shared whatever its flags, for example with COVERAGE=1 and without.
# Job counts do not change the model, so they are left out.
command_now=$(printf '%s\n' "$@" | awk 'skip { skip = 0; next } /^(-j|--build-jobs)$/ { skip = 1; next } { print }')
if [ -x "$dir/obj/Vtb" ] && [ "$(cat "$dir/command" 2>/dev/null)" = "$command_now" ] &&
  [ -z "$(find rtl dv syn/lint -type f -newer "$dir/obj/Vtb" -print -quit)" ]; then
  echo "reusing the build in $dir"
  exit 0
fi

# Wait for one of BNC_BUILD_SLOTS build slots. Waiters queue by priority and
# then by arrival, and a build that asks for --build-jobs (the top-level
# harness) goes first, because it is the longest. flock alone hands a freed
# lock to any waiter, which let the unit builds starve the top-level build.
wait_start=$SECONDS
slots=${BNC_BUILD_SLOTS:-0}
if [ "$slots" -gt 0 ]; then
  slot_dir=$(dirname "$dir")/slots
  mkdir -p "$slot_dir/waiting"
  priority=1
  case " $* " in *" --build-jobs "*) priority=0 ;; esac

  # Take a ticket
  exec 7>"$slot_dir/queue"
  flock 7
  ticket=$(($(cat "$slot_dir/tickets" 2>/dev/null || echo 0) + 1))
  echo "$ticket" >"$slot_dir/tickets"
  place=$(printf '%d-%06d-%d' "$priority" "$ticket" "$$")
  touch "$slot_dir/waiting/$place"
  flock -u 7

  # Take a free slot once no live waiter is ahead
  taken=""
  while [ -z "$taken" ]; do
    flock 7
    first=""
    for entry in $(ls "$slot_dir/waiting" | sort); do
      if kill -0 "${entry##*-}" 2>/dev/null; then
        first=$entry
        break
      fi
      rm -f "$slot_dir/waiting/$entry"
    done
    if [ "$first" = "$place" ]; then
      for slot in $(seq "$slots"); do
        exec 8>"$slot_dir/slot$slot"
        if flock -n 8; then
          taken=$slot
          rm -f "$slot_dir/waiting/$place"
          break
        fi
        exec 8>&-
      done
    fi
    flock -u 7
    [ -z "$taken" ] && sleep 1
  done
fi

echo "building $dir after $((SECONDS - wait_start)) s in the queue"
start=$SECONDS
rm -rf "$dir/obj" "$dir/command"
touch "$dir/started"

# Build outside make's job server. Verilator passes its -j or --build-jobs to
# make only where MAKEFLAGS names no job server, and under make test every
# waiting test holds one of the server's slots, so the build got one job.
env -u MAKEFLAGS -u MFLAGS "$@" --Mdir "$dir/obj" -o Vtb

# Date the binary from the start of the build, so that a source edited while
# it ran is newer than the binary and the next test builds again
touch -r "$dir/started" "$dir/obj/Vtb"
printf '%s\n' "$command_now" >"$dir/command"
echo "built $dir in $((SECONDS - start)) s"
