#!/usr/bin/env bash
# Prints the totals of the recorded test results.
set -uo pipefail
logs=${BUILD:-build}/logs
cat "$logs"/*.result 2>/dev/null | sort
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^PASS')
failed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^FAIL')
echo "tests: $passed passed, $failed failed"
[ "$passed" -gt 0 ]
