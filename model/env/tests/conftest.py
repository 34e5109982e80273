"""Shared pytest setup for the envelope demodulator model tests: makes model/env importable."""

import os
import sys

ENV_MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if ENV_MODEL_DIR not in sys.path:
    sys.path.insert(0, ENV_MODEL_DIR)
