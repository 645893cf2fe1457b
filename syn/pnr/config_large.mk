# Layout of the large build
export DESIGN_NAME = gb_ttc_large
BUILD = large

SRAM_MACROS = \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_64x64_c2_bm_bist

# About 2.6 mm2 of cells and 2.7 mm2 of macros. The core leaves the cells
# about half of what the macros and their halos do not take.
export DIE_AREA = 0 0 2800 2800
export CORE_AREA = 20 20 2780 2780

include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk
