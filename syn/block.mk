# =============================================================================
# block.mk  Flow configuration of one hard block
# =============================================================================

# The flow builds every block of BLOCKS with this file, found next to
# config.mk, when the block has no folder of its own. It passes
# DESIGN_NAME=<block> and DESIGN_NICKNAME=<top>_<block>, and every variable
# given on the parent's command line comes along too, so the parent's
# selection is overridden here and the block is built flat.
SYN_HARD_BLOCK = 1

override SYN_TOP    = $(DESIGN_NAME)
override SYN_PARAMS = $(SYN_BLOCK_PARAMS.$(DESIGN_NAME))
override SYN_BLOCKS =

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
