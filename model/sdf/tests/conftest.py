"""Shared pytest setup for the sigma-delta front end model tests: makes model/sdf importable."""

import os
import sys

SDF_MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if SDF_MODEL_DIR not in sys.path:
    sys.path.insert(0, SDF_MODEL_DIR)
