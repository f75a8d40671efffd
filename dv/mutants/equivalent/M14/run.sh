#!/usr/bin/env bash
# Prove mutant M14 equivalent with the shared proof script
exec bash "$(dirname "$0")/../yosys_proof.sh" "$(dirname "$0")" "$@"
