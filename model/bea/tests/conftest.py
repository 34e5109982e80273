"""Shared pytest setup for the band-energy alarm model tests: makes model/bea importable."""

import os
import sys

BEA_MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if BEA_MODEL_DIR not in sys.path:
    sys.path.insert(0, BEA_MODEL_DIR)
