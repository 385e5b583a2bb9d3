# -----------------------------------------------------------------------------
# Makefile : kvr_egress unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1 2 3

# Builds named z<ZMax>_a<AppWidth>
BUILDS  := z128_a8 z32_a7 z256_a9 z64_a8
TOP     := tb_kvr_egress
SOURCES := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_icg.sv kvr_ram_1rw.sv kvr_egress.sv) \
  $(CURDIR)/tb_kvr_egress.sv
