#!/usr/bin/env bash
set -uo pipefail
logs=${BUILD:-build}/logs
cat "$logs"/*.result 2>/dev/null | sort
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^PASS')
failed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^FAIL')

# A waived test is counted as failed.
waived=$(cat "$logs"/*.result 2>/dev/null | grep -c '^FAIL .* (waived: ')
echo "tests: $passed passed, $failed failed ($waived of them waived)"
[ "$passed" -gt 0 ]
