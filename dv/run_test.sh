#!/usr/bin/env bash
# Runs one test command, logs it and records PASS or FAIL. A failure of a
# test listed under "Known issues" in README.md is recorded but does not stop
# the build.
set -uo pipefail
name=$1
shift
logs=${BUILD:-build}/logs
mkdir -p "$logs"
rm -f "$logs/$name.result"

"$@" >"$logs/$name.log" 2>&1
rc=$?

if [ $rc -eq 0 ]; then
  echo "PASS $name" | tee "$logs/$name.result"
  exit 0
fi

tail -n 20 "$logs/$name.log"
reason=$(grep -m1 "^- \`$name\`" README.md | sed 's/^- `[^`]*` *//')
if [ -n "$reason" ]; then
  echo "FAIL $name (known issue: $reason)" | tee "$logs/$name.result"
  exit 0
fi
echo "FAIL $name" | tee "$logs/$name.result"
exit 1
