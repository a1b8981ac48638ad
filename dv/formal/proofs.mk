# =============================================================================
# proofs.mk : SymbiYosys proofs run by make formal
# =============================================================================

# SECDED code at the narrowest, a middle and the common RAM word width
FORMAL_PROOFS += secded.data13 secded.data32 secded.data64

# Shared FIFO and arbiter at the sizes where requests first collide
FORMAL_PROOFS += sync_fifo.depth2 sync_fifo.depth3 rr_arb

# Host DMA record input against a free host write port
FORMAL_PROOFS += dma

# Outstanding-read limit of one DRAM read ID
FORMAL_PROOFS += mem_read_port

# Reorder buffer ownership at the reduced size, the smallest the package has
FORMAL_PROOFS += rob_owner

# Async FIFO across its reset handshake, with the clocks one edge and two
# edges apart at most
FORMAL_PROOFS += async_fifo.lead1 async_fifo.lead2

# With the clocks two edges apart, an acknowledge left in the synchronizer
# from an earlier handshake releases the write side before the read side has
# cleared, and the read side later reads an entry that was never written.
KNOWN_ISSUES += async_fifo.lead2
