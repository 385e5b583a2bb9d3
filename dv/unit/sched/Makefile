# -----------------------------------------------------------------------------
# Makefile : kvr_sched unit testbench
# -----------------------------------------------------------------------------

include ../unit.mk

# Runs as zmax:test:seed:chk_latency:flip_latency:extra plusargs
RUNS := \
  128:random:1:2:3: \
  128:random:2:4:4: \
  128:random:3:0:0: \
  128:random:4:3:1:+wt_gap=0+fin_gap=0+frame_gap=0 \
  128:errors:5:2:2: \
  128:errors:6:4:0: \
  128:et:7:1:4: \
  128:et:8:4:0:+wt_gap=0+fin_gap=0 \
  128:share:9:2:2: \
  128:share:10:0:4:+wt_gap=30 \
  128:perf:11:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf_et:12:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:17:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:18:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf:19:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:perf_et:20:4:4:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:reset:21:2:3: \
  128:reset:22:0:4:+wt_gap=0+fin_gap=0+frame_gap=0 \
  128:storage:23:2:3:+wt_gap=0+fin_gap=0+frame_gap=0+host=0 \
  128:storage:24:4:1: \
  32:random:13:1:2: \
  32:errors:14:3:3: \
  32:et:15:0:1: \
  32:share:16:4:4: \
  32:storage:25:1:2:+wt_gap=0+fin_gap=0+frame_gap=0+host=0

# Builds named z<ZMax>, cases named <test>_s<seed>
run_case = z$(word 1,$(1))/$(word 2,$(1))_s$(word 3,$(1))
run_of   = $(foreach run,$(RUNS),$(if $(filter $(1),$(call run_case,$(subst :, ,$(run)))),$(subst :, ,$(run))))
run_args = +test=$(word 2,$(1)) +chk_latency=$(word 4,$(1)) +flip_latency=$(word 5,$(1)) \
  $(subst +, +,$(word 6,$(1)))

BUILDS     := z128 z32
CASES      := $(foreach run,$(RUNS),$(call run_case,$(subst :, ,$(run))))
case_args   = $(call seed_args,$(2)) $(call run_args,$(call run_of,$(1)/$(2)))
ECHO_LINES := ^perf:
TOP        := tb_kvr_sched
SOURCES    := $(CURDIR)/tb.vlt \
  $(addprefix $(RTL)/,kvr_pkg.sv kvr_ram_pkg.sv kvr_ram_flops.sv kvr_ram_macro.sv \
    kvr_ram_tiled.sv kvr_ram_1r1w.sv kvr_ram_1rw.sv kvr_icg.sv kvr_sched_fetch.sv \
    kvr_sched_issue.sv kvr_sched_wback.sv kvr_sched_verdict.sv kvr_sched.sv) \
  $(CURDIR)/tb_kvr_sched.sv
