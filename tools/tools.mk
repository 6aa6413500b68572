# =============================================================================
# tools.mk : commands of the team simulator and synthesis tools
# =============================================================================

PDK_ROOT        ?= /opt/pdk
IHP_REF         := $(PDK_ROOT)/ihp-sg13g2/libs.ref
IHP_SLOW_LIB    := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
IHP_TECH_LEF    := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
IHP_SRAM_SLOW   := $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x16_c3_bm_bist_slow_1p08V_125C.lib \
                   $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_4096x8_c3_bm_bist_slow_1p08V_125C.lib
IHP_SRAM_V      := $(IHP_REF)/sg13g2_sram/verilog

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = poppy sim --timescale 1ns/1ps $(1) --top $(2) --seed $(3) $(4)

# $(call sim_run_random,SOURCES,TOP,SEED,PLUSARGS,MODULE)
sim_run_random = poppy sim --timescale 1ns/1ps $(1) --top $(2) --seed $(3) \
                 --two-state=random:$(3) --two-state-module $(5) $(4)

SIM_TOOL_CHECK  := command -v poppy >/dev/null

# -----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
# $(call elab_run,TOP,SOURCES,PARAMS)
elab_run = gatesyn lint --top $(1) --rules chip --no-latches --check-all \
           --portable $(3) $(2)

# -----------------------------------------------------------------------------
# Synthesis at the slow corner with the SRAM macros
# -----------------------------------------------------------------------------
# $(call synth_run,TOP,SOURCES,SDC,NETLIST,STAT)
synth_run = gatesyn --top $(1) --lib $(IHP_SLOW_LIB) \
            $(foreach l,$(IHP_SRAM_SLOW),--lib $(l)) --lef $(IHP_TECH_LEF) \
            --sdc $(3) --same-polarity --threads $(NPROC) -D PK_USE_MACROS \
            $(foreach f,$(wildcard $(IHP_SRAM_V)/RM_IHPSG13_1P_4096x*_c3_bm_bist.v),--blackbox $(basename $(notdir $(f)))) \
            --stat $(5) -o $(4) $(2)

SYNTH_TOOL_CHECK := command -v gatesyn >/dev/null
