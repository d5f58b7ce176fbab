#!/usr/bin/env bash
# Instruction-set simulator cross-check

set -u
out=${1:-build/iss}
jobs=${2:-2}
cd "$(dirname "$0")/../.."

# Install the simulator in its own environment on first use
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

exec python3 dv/iss/run_iss.py --out "$out" --spike "$spike" --jobs "$jobs"
