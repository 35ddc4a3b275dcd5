#!/bin/bash
# One lane unit through syn/run.sh: run.sh [top] [work dir], LANE_ANTENNAS=16 for 16 antennas
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
exec "$root/syn/run.sh" "${1:-ldg_lane}" "${2:-$root/build/lane/syn}"
