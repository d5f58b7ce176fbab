#!/usr/bin/env bash
# Instruction-set simulator cross-check

set -u
action=${1:-run}
out=${2:-build/iss}
jobs=${3:-2}
cd "$(dirname "$0")/../.."

# Install the simulator in its own environment unless one is given or on PATH
spike=${SPIKE:-$(command -v spike || true)}
if [ -z "$spike" ]; then
  spike=$out/venv/bin/spike
  if [ ! -x "$spike" ]; then
    echo "iss: installing the spike package in $out/venv"
    mkdir -p "$out"
    python3 -m venv "$out/venv" && "$out/venv/bin/pip" install --quiet --no-cache-dir spike || {
      echo "iss: the spike package did not install"
      exit 1
    }
  fi
fi
[ "$action" = install ] && exit 0

exec python3 dv/iss/run_iss.py --out "$out" --spike "$spike" --jobs "$jobs"
