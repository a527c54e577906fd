#!/usr/bin/env bash
# run_limited.sh SECONDS COMMAND...: runs COMMAND with SECONDS of processor time for
# each of its processes and four times as much wall time. The processor limit ends a
# run with status 152 (SIGXCPU), the wall limit with status 124.
set -u
limit=$1
shift
ulimit -S -t "$limit" || exit 1
exec timeout "$((4 * limit))" "$@"
