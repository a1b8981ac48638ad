# =============================================================================
# proofs.mk : SymbiYosys proofs run by make formal
# =============================================================================

# SECDED code at the narrowest, a middle and the common RAM word width
FORMAL_PROOFS += secded.data13 secded.data32 secded.data64

# Shared FIFO and arbiter at the sizes where requests first collide
FORMAL_PROOFS += sync_fifo.depth2 sync_fifo.depth3 rr_arb

# Host DMA record input and its credits against a free host write port
FORMAL_PROOFS += dma

# Outstanding-read limit of one DRAM read ID
FORMAL_PROOFS += mem_read_port

# Reorder buffer ownership at the reduced size, the smallest the package has
FORMAL_PROOFS += rob_owner

# Async FIFO across resets of either side, with both clocks free at any ratio
FORMAL_PROOFS += async_fifo.unbounded
