# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

export PLATFORM                = asap7
export DESIGN_NAME             = pdc_top
export DESIGN_NICKNAME         = pdc

# =============================================================================
# Sources
# =============================================================================

PDC_FILE_LIST                  = $(PDC_ROOT)/rtl/pdc.f
PDC_FILE_ENTRIES               = $(shell sed -e 's|$${PDC_ROOT}|$(PDC_ROOT)|g' $(PDC_FILE_LIST))

export VERILOG_FILES           = $(filter-out +% -% //% #%,$(PDC_FILE_ENTRIES))
export VERILOG_INCLUDE_DIRS    = $(patsubst +incdir+%,%,$(filter +incdir+%,$(PDC_FILE_ENTRIES)))
export SDC_FILE                = $(PDC_ROOT)/syn/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =
export SYNTH_HIERARCHICAL      = 1

# pdc_ram_1p instantiates the fakeram macros only under this define.
export VERILOG_DEFINES         = -DPDC_ASAP7_MACROS

# =============================================================================
# Macros and corners
# =============================================================================

# pdc_ram_1p picks 64x256 tiles at DQ 64 and 128x64 tiles at DQ 16 and 32.
PDC_MACROS                     = fakeram7_64x256 fakeram7_128x64

export ADDITIONAL_LEFS         = $(foreach macro,$(PDC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS         = $(foreach macro,$(PDC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER                  = WC
export CORNERS                 = WC BC
export WC_LIB_FILES            = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES            = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION        = 40
export PLACE_DENSITY           = 0.60
export MACRO_PLACE_HALO        = 2 2
export GDS_ALLOW_EMPTY         = fake.*
