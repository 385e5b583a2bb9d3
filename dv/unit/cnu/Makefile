# -----------------------------------------------------------------------------
# Makefile : kvr_cnu unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS ?= 1 2 3
CODES ?= 12

# Builds named z<ZMax>_a<AppWidth>_w<WeightWidth>, and the weighting sweep,
# which covers every width pair in one run
BUILDS  := weigh z128_a8_w6 z16_a7_w4 z32_a9_w8 z16_a9_w6
CASES   := weigh/sweep $(call seed_cases,$(filter-out weigh,$(BUILDS)))
TOP     := tb_kvr_cnu
SOURCES := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_flops.sv kvr_ram_macro.sv \
    kvr_ram_tiled.sv kvr_ram_1r1w.sv kvr_icg.sv kvr_cnu_recode.sv kvr_cnu_lanes.sv kvr_cnu.sv) \
  $(CURDIR)/tb_kvr_cnu.sv

TOP_weigh     := tb_kvr_cnu_weigh
SOURCES_weigh := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_cnu_recode.sv kvr_cnu_lanes.sv) \
  $(CURDIR)/tb_kvr_cnu_weigh.sv

# The sweep builds without coverage, because its two RTL modules are measured
# in the configuration builds. It runs without plusargs.
UNCOVERED := weigh
case_args  = $(if $(filter weigh,$(1)),,$(call seed_args,$(2)) +codes=$(CODES))
