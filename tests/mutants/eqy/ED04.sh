#!/usr/bin/env bash
# Equivalence of mutant ED04: see tests/mutants/eqy/env_dec_equiv.sh.
exec bash "$1/tests/mutants/eqy/env_dec_equiv.sh" ED04 "$1" "$2"
