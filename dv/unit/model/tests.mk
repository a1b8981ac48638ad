# =============================================================================
# tests.mk : self-test of the reference model on hand-computed cases
# =============================================================================

UNIT_TESTS += model_selftest

model_selftest_TOP := python:dv/model/test_model.py
