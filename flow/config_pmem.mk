# brio-ports with the program-memory emulator, one 4 KiB bank: the default configuration with
# pmem.banks = 1 at base 0h, on config.mk's settings, with the SRAM macro from the PDK.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The top's CFG, every field written out (a field added to brio_cfg_t stops elaboration here
# until it is added): the default configuration but pmem.
export VERILOG_TOP_PARAMS = CFG {'{page: 8'hFF, port_en: 8'h0F, has_t01: 1'b1, has_t2: 1'b1, \
  has_uart: 1'b1, sync_stages: 2, min_strobe: 2, rstsup: brio_pkg::RSTSUP_CFG_DEFAULT, \
  portx: brio_pkg::PORTX_CFG_DEFAULT, pmem: '{base: 4'h0, banks: 1}}}

SRAM_CELL := RM_IHPSG13_1P_4096x8_c3_bm_bist
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_CELL).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_CELL).gds
# The macro's corners beside the cells': wc (1.08 V, 125 C) with slow, bc (1.32 V, -55 C) with
# fast, characterized colder than the cells' -40 C.
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_fast_1p32V_m55C.lib

# The macro (236.8 x 618.3 um) sits in the core's top-left corner with its pins facing the
# cells below it; the cells fill the column to its right and the strip under it.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 460 760
export CORE_AREA = 20 20 440 740
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(BRIO_ROOT)/flow/macro_place.tcl
# No pins on the edges that the macro takes (left, and top above it), which would route around it.
export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-290
export PDN_TCL = $(BRIO_ROOT)/flow/pdn_macro.tcl

# Hold repair runs after clock tree synthesis and again on global-route parasitics; nothing
# repairs after detailed routing, and the macro's input hold times rise steeply with the input
# slew, so a difference between the estimated and the extracted wires shows there first. Two
# earlier layouts missed hold into the macro after routing, by 0.13 ns and then by 0.081 ns
# with the 0.25 ns of extra hold uncertainty at its clock pin. The repair therefore overfixes
# every hold path by 0.20 ns, above the larger miss; the routed design is still checked at the
# constraints' own uncertainty, without this margin. The flow's margin is global, so it also
# buffers the block's short flop-to-flop paths, not only those into the macro.
export HOLD_SLACK_MARGIN = 0.20
