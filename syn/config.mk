export PLATFORM = asap7
export DESIGN_NAME = $(or $(BLSU_UNIT),blsu_top)
export DESIGN_NICKNAME = blsu

# A unit synthesized alone takes the parameters that blsu_top gives it (MshrRequesters and
# EventSources there), and BLSU_UNIT_PARAMS picks another instance, such as PipeIndex 1
BLSU_PARAMS_blsu_miss = Requesters 4
BLSU_PARAMS_blsu_csr = EventSources 5
export VERILOG_TOP_PARAMS = $(strip $(BLSU_PARAMS_$(BLSU_UNIT)) $(BLSU_UNIT_PARAMS))
export VERILOG_DEFINES = $(if $(BLSU_REDUCED),-D BLSU_REDUCED)

export SYNTH_HDL_FRONTEND = slang
# Resource sharing by SAT does not finish on the flattened queues
export SYNTH_ARGS = -noabc -noshare
export SYNTH_HIERARCHICAL = 1
export VERILOG_FILES = $(addprefix $(BLSU_ROOT)/,$(shell grep -v '^+' $(BLSU_ROOT)/rtl/blsu.f))
export VERILOG_INCLUDE_DIRS = $(BLSU_ROOT)/rtl
export SDC_FILE = $(BLSU_ROOT)/syn/constraint.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
