#!/usr/bin/env bash
# Equivalence of mutant ED03: see tests/mutants/eqy/env_dec_equiv.sh.
exec bash "$1/tests/mutants/eqy/env_dec_equiv.sh" ED03 "$1" "$2"
