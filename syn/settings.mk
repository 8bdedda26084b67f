# Synthesis and layout settings for IHP SG13G2, in the stock flow's variable names

PDK_ROOT ?= /opt/pdk
SG13G2   := $(PDK_ROOT)/ihp-sg13g2/libs.ref

export PLATFORM = ihp-sg13g2
export CORNERS  = slow fast
export SDC_FILE = $(abspath syn/slh.sdc)

export TECH_LEF       = $(SG13G2)/sg13g2_stdcell/lef/sg13g2_tech.lef
export SC_LEF         = $(SG13G2)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
export SLOW_LIB_FILES = $(SG13G2)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export FAST_LIB_FILES = $(SG13G2)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib

# Wire load model of the kit's default, for timing before placement
export STA_WIRE_LOAD = 1k

# Same list as the platform's, so synthesis never picks a cell that layout refuses
export DONT_USE_CELLS = sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# Single-port macros that the RAM wrapper can choose
SRAM_SHAPES := 64x64_c2 256x8_c3 256x16_c2 256x32_c2 256x48_c2 256x64_c2 \
               512x8_c3 512x16_c2 512x32_c2 512x64_c2 1024x8_c2 1024x16_c2 \
               1024x32_c2 1024x64_c2 2048x64_c2 4096x8_c3 4096x16_c3
SRAM_NAMES  := $(foreach shape,$(SRAM_SHAPES),RM_IHPSG13_1P_$(shape)_bm_bist)

# Two-port macros that the two-port wrapper can choose
SRAM_NAMES  += RM_IHPSG13_2P_64x32_c2 \
               $(foreach shape,256x32_c2 512x32_c2 1024x32_c2,RM_IHPSG13_2P_$(shape)_bm_bist)

export ADDITIONAL_LEFS      = $(foreach name,$(SRAM_NAMES),$(SG13G2)/sg13g2_sram/lef/$(name).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach name,$(SRAM_NAMES),$(SG13G2)/sg13g2_sram/lib/$(name)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach name,$(SRAM_NAMES),$(SG13G2)/sg13g2_sram/lib/$(name)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach name,$(SRAM_NAMES),$(SG13G2)/sg13g2_sram/gds/$(name).gds)

# Sizes of each build at full size
SYNTH_PARAMS_hn   := SlcKib=128 FilterEntries=4096
SYNTH_PARAMS_pool := SlcKib=128

# Sizes of hn in the layout
SYNTH_PARAMS_layout := SlcKib=32 FilterEntries=1024
