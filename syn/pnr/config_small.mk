# Layout of the small build
export DESIGN_NAME = gb_ttc_small
BUILD = small

SRAM_MACROS = \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_64x64_c2_bm_bist

# About 1.7 mm2 of cells and 2.3 mm2 of macros
export DIE_AREA = 0 0 2400 2400
export CORE_AREA = 20 20 2380 2380

include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk
