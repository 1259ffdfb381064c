#!/usr/bin/env bash
set -uo pipefail
name=$1
shift
logs=${BUILD:-build}/logs
log=$logs/$name.log
mkdir -p "$logs"
rm -f "$logs/$name.result"

"$@" >"$log" 2>&1
rc=$?

# WAIVED CHECKS
# A failed test passes the build only if every failure in its log is named
# on a CHECK-FAIL line and the known issues in README.md list exactly those
# checks for it. A run that dies early leaves no FAILURES line.
readme=$(dirname "$0")/../README.md
listed=$(grep "^- \`$name\` " "$readme" | grep -o '`[^`]* check=[^`]*`' | tr -d '`' | sort -u)
named=$(sed -n 's/^CHECK-FAIL //p' "$log" | sort -u)
count=$(grep -c '^CHECK-FAIL ' "$log")
failures=$(sed -n 's/^FAILURES \([0-9]*\)$/\1/p' "$log" | tail -n 1)

if [ $rc -eq 0 ] && [ -z "$listed" ]; then
  echo "PASS $name" | tee "$logs/$name.result"
  exit 0
fi

[ $rc -ne 0 ] && tail -n 20 "$log"
if [ $rc -eq 1 ] && [ -n "$listed" ] && [ "$named" = "$listed" ] && [ "$failures" = "$count" ]; then
  echo "FAIL $name (waived: $(echo "$listed" | paste -sd ';' | sed 's/;/; /g'))" |
    tee "$logs/$name.result"
  exit 0
fi

# REASON
comm -23 <(echo "$named") <(echo "$listed") | sed '/^$/d; s/^/not waived: /'
comm -13 <(echo "$named") <(echo "$listed") | sed '/^$/d; s/^/waived but not failed: /'
if [ -z "$failures" ]; then
  [ $rc -ne 0 ] && echo "no FAILURES line, the run did not reach its end"
elif [ "$failures" != "$count" ]; then
  echo "$failures failures, $count of them named"
fi
echo "FAIL $name" | tee "$logs/$name.result"
exit 1
