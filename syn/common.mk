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
# The pipeline SRAM is fakeram7_256x256, the derandomizer data memory
# fakeram7_64x256, the rate counter banks fakeregfile_128x64 (large) or
# fakeregfile_64x64 (small), and the spy memory fakeram_256x64 for its
# candidate words and fakeram7_64x28 for its flags. None has GDS in the
# platform.
SMP_MACROS := fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeram_256x64 \
              fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach m,$(SMP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SMP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
