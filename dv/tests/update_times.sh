#!/usr/bin/env bash
# Writes dv/tests/cases/times.list from the run times that the last make test left
set -euo pipefail
cd "$(dirname "$0")/../.."
logs=${1:-build/dv/logs}
ls "$logs"/*.time > /dev/null
{
  echo "# Seconds of each run of make test, longest first, from which dv/run_tests and the mutant"
  echo "# runner start the longest runs first. Written by dv/tests/update_times.sh after a make test"
  echo "# on 8 idle cores."
  cat "$logs"/*.time | sort -k2,2nr -k1,1
} > dv/tests/cases/times.list
