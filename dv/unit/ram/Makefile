# -----------------------------------------------------------------------------
# Makefile : RAM wrapper and clock gate unit tests
# -----------------------------------------------------------------------------

include ../unit.mk

SEEDS   ?= 1 7
TIMEOUT ?= 120

WRAPPERS := $(addprefix $(RTL)/,kvr_icg.sv kvr_ram_1r1w.sv kvr_ram_1rw.sv)
TILING   := $(addprefix $(RTL)/,kvr_ram_pkg.sv kvr_ram_macro.sv kvr_ram_tiled.sv kvr_ram_flops.sv) \
            $(wildcard $(ROOT)/dv/macros/*.sv)
CHECKERS := $(addprefix $(CURDIR)/,kvr_ram_1r1w_checker.sv kvr_ram_1rw_checker.sv kvr_ram_tb.sv)

# Behavioral models as the other units see them, and macro tiling with
# clock-gated flops as synthesis builds them
BUILDS         := behav macros
TOP            := kvr_ram_tb
SOURCES        := $(WRAPPERS) $(CHECKERS)
SOURCES_macros := $(TILING) $(WRAPPERS) $(CHECKERS)
DEFINES_macros := +define+KVR_USE_MACROS
