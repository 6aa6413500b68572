# =============================================================================
# tools.mk : commands of the team simulator and synthesis tools
# =============================================================================

ifndef TOOLS_DIR
TOOLS_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
endif
PDK_ROOT        ?= /opt/pdk
NPROC           ?= $(shell nproc)
IHP_REF         := $(PDK_ROOT)/ihp-sg13g2/libs.ref
IHP_SLOW_LIB    := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
IHP_TECH_LEF    := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
IHP_SRAM_SLOW   := $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x16_c3_bm_bist_slow_1p08V_125C.lib \
                   $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x8_c3_bm_bist_slow_1p08V_125C.lib
IHP_FAST_LIB    := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
IHP_SRAM_FAST   := $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x16_c3_bm_bist_fast_1p32V_m55C.lib \
                   $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x8_c3_bm_bist_fast_1p32V_m55C.lib
IHP_SRAM_V      := $(IHP_REF)/sg13g2_sram/verilog

# Every family that the RAM wrapper can pick for the plot extractor
IHP_PLX_SRAMS   := RM_IHPSG13_1P_256x48_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
                   RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
                   RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist
IHP_PLX_SRAM_SLOW := $(foreach m,$(IHP_PLX_SRAMS),$(IHP_REF)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
IHP_PLX_SRAM_FAST := $(foreach m,$(IHP_PLX_SRAMS),$(IHP_REF)/sg13g2_sram/lib/$(m)_fast_1p32V_m55C.lib)
IHP_CELL_V      := $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                   $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v
IHP_SRAM_MODELS := $(IHP_SRAM_V)/RM_IHPSG13_1P_4096x16_c3_bm_bist.v \
                   $(IHP_SRAM_V)/RM_IHPSG13_1P_4096x8_c3_bm_bist.v \
                   $(IHP_SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
IHP_PLX_SRAM_MODELS := $(foreach m,$(IHP_PLX_SRAMS),$(IHP_SRAM_V)/$(m).v) \
                       $(IHP_SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# Runs go side by side, so each simulates on one thread. Poppy keys its
# compile cache by sources and options and checks the sources on every run,
# so runs of one build share a compile and an edited file is compiled again.
SIM_THREADS     ?= 1
SIM_CACHE       ?= $(BUILD_DIR)/sim-cache
SIM_OPTIONS     = --timescale 1ns/1ps --threads $(SIM_THREADS) --cache $(SIM_CACHE)

# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = poppy sim $(SIM_OPTIONS) $(1) --top $(2) --seed $(3) $(4)

# Compile and elaborate without a run, to tell a build error from a failure
# $(call sim_build,SOURCES,TOP)
sim_build = poppy sim $(SIM_OPTIONS) --lint-only $(1) --top $(2)

# $(call sim_run_random,SOURCES,TOP,SEED,PLUSARGS,MODULE)
sim_run_random = poppy sim $(SIM_OPTIONS) $(1) --top $(2) --seed $(3) \
                 --two-state=random:$(3) --two-state-module $(5) $(4)

# A netlist runs without its cells' timing, on the functional SRAM models.
# SRAM_MODELS defaults to the models of the sweep buffer.
# $(call gate_sim_run,SOURCES,TOP,SEED,PLUSARGS[,SRAM_MODELS])
gate_sim_run = $(call sim_run,$(1) -nospecify +define+FUNCTIONAL \
               $(addprefix -v ,$(IHP_CELL_V) $(if $(5),$(5),$(IHP_SRAM_MODELS))),$(2),$(3),$(4))

SIM_TOOL_CHECK  := command -v poppy >/dev/null

# -----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
# gatesyn only warns of a read that can pass the end of an array (SV-276),
# whose value then differs between simulation and netlist, so the check also
# fails on that message.
# $(call elab_run,TOP,SOURCES,PARAMS)
elab_run = log=$$(gatesyn lint --top $(1) --rules chip --no-latches --check-all \
           --portable $(3) $(2) 2>&1); status=$$?; printf '%s\n' "$$log"; \
           if printf '%s\n' "$$log" | grep -q '\[SV-276\]'; then \
               echo "elab: a read can pass the end of an array (SV-276)"; exit 1; \
           fi; test $$status -eq 0

# -----------------------------------------------------------------------------
# Synthesis at the slow corner with the SRAM macros
# -----------------------------------------------------------------------------
# The macros' Liberty files come last, since the first file sets the units.
# SRAM_LIBS defaults to the macros of the sweep buffer.
# $(call synth_run,TOP,OUTDIR,SOURCE WORDS,PARAMS,STAGES,LOG,SDC[,SRAM_LIBS])
synth_run = gatesyn $(TOOLS_DIR)/synth.tcl top=$(1) out=$(2) sdc=$(7) \
            "libs=$(IHP_SLOW_LIB) $(if $(8),$(8),$(IHP_SRAM_SLOW))" lef=$(IHP_TECH_LEF) \
            $(3) "params=$(4)" defines=PK_USE_MACROS threads=$(NPROC) \
            stages=$(5) >$(6) 2>&1 \
            || { tail -n 20 $(6); echo "synthesis failed, see $(6)"; exit 1; }

SYNTH_TOOL_CHECK := command -v gatesyn >/dev/null
