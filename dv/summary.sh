#!/usr/bin/env bash
# Prints the totals of the recorded test results. A waived failure counts as
# failed, and the closing line says how many of the failures were waived.
set -uo pipefail
logs=${BUILD:-build}/logs
cat "$logs"/*.result 2>/dev/null | sort
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^PASS')
failed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^FAIL')
waived=$(cat "$logs"/*.result 2>/dev/null | grep -c '^FAIL .* (waived: ')
echo "tests: $passed passed, $failed failed ($waived of them waived)"
[ "$passed" -gt 0 ]
