#!/usr/bin/env bash
# Simulator compile check

set -euo pipefail

exec poppy sim --lint-only -f "$1" --top tb
