# Elaboration check of both builds: no latch, loop, undriven or multiply driven net.
include tools/tools.mk

BUILD ?= build

.PHONY: all
all:
	$(ELAB_CMD) --top dln_top -f rtl/dln_large.f
	$(ELAB_CMD) --top dln_top -f rtl/dln_small.f
