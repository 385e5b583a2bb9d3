# -----------------------------------------------------------------------------
# Makefile : kvr_rot unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1

# Builds named z<ZMax>_a<AppWidth>
BUILDS  := z128_a8 z16_a8 z32_a8 z64_a8 z256_a8 z128_a7 z128_a9
TOP     := tb_kvr_rot
SOURCES := $(CURDIR)/tb.vlt $(RTL)/kvr_pkg.sv $(RTL)/kvr_rot.sv $(CURDIR)/tb_kvr_rot.sv
