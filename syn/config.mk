# Flow settings of one unit on ASAP7

# TF_* variables come from the synth-unit target of the Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(TF_UNIT)
export DESIGN_NICKNAME = $(TF_UNIT)

export VERILOG_FILES = $(TF_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(TF_ROOT)/rtl/include
export VERILOG_DEFINES += -DTF_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(TF_TOP_PARAMS)
export SDC_FILE = $(TF_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# -noabc only drops ABC from the coarse synth step. The flow still maps the
# gates with one ABC pass after flop mapping, and on a flattened engine that
# pass ran for over 40 minutes. We keep every module above 1,000 NAND2
# equivalents, so ABC maps each one separately and identical modules once.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map gives no gain on these datapaths without ABC.
export ADDER_MAP_FILE :=

# macros the RAM wrappers can pick
TF_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
            fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
            fakeram_256x64 fakeram_256x128 fakeram_512x8 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TF_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TF_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
