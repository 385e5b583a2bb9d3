# -----------------------------------------------------------------------------
# Makefile : kvr_ingest unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1 2 3

# Builds named z<ZMax>
BUILDS  := z128 z32 z256
TOP     := tb_kvr_ingest
SOURCES := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_icg.sv kvr_ram_1rw.sv kvr_ingest.sv) \
  $(CURDIR)/tb_kvr_ingest.sv
