# =============================================================================
# tests.mk : self-test of the reference model on hand-computed cases
# =============================================================================

UNIT_TESTS += model_selftest

model_selftest_TOP := python:dv/model/test_model.py

# Table generator: loadable tables whose delays follow the cold-plasma law
UNIT_TESTS += tables_selftest

tables_selftest_TOP  := python:dv/gen/pmt_tables.py
tables_selftest_ARGS := --self-test
