export PLATFORM = asap7
export DESIGN_NAME = smp_top
export DESIGN_NICKNAME = smp_$(SMP_BUILD)

# SOURCES
# The RTL files of the build file list, without the simulation models.
SMP_FILELIST ?= $(SMP_ROOT)/rtl/smp_$(SMP_BUILD).f
export VERILOG_FILES = $(addprefix $(SMP_ROOT)/,$(shell grep -E '^[^+-].*\.v$$' $(SMP_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(SMP_ROOT)/rtl/include $(SMP_ROOT)/rtl
export SDC_FILE = $(SMP_ROOT)/syn/smp.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The pipeline SRAM is fakeram7_256x256 and the derandomizer data memory
# fakeram7_64x256. The spy memory holds its candidate words in fakeram_256x64
# and its flags in fakeram7_64x28. None has GDS in the platform.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram_256x64.lef $(PLATFORM_DIR)/lef/fakeram7_64x28.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x28.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
