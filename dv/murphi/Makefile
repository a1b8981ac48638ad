# =============================================================================
# Makefile : model checking of the reorder window
# =============================================================================

include model.mk
