# -----------------------------------------------------------------------------
# Makefile : kvr_csr unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1 2 3

# Builds named z<ZMax>_w<WeightWidth>
BUILDS  := z128_w6 z32_w4 z256_w8
TOP     := tb_kvr_csr
SOURCES := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_icg.sv kvr_csr.sv kvr_csr_bus.sv kvr_csr_gated_reg.sv \
    kvr_csr_irq.sv kvr_csr_prof.sv kvr_csr_queue.sv) \
  $(CURDIR)/tb_kvr_csr.sv
