# -----------------------------------------------------------------------------
# Makefile : kvr_wram unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1

# Builds named w<WeightWidth>
BUILDS  := w4 w6 w8
TOP     := tb_kvr_wram
SOURCES := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_icg.sv kvr_ram_1rw.sv kvr_ram_1r1w.sv \
    kvr_wram_stream.sv kvr_wram.sv) \
  $(CURDIR)/tb_kvr_wram.sv
