# Reduced sizes for place and route, otherwise the synthesis settings of the chip build
include $(BLSU_ROOT)/syn/config.mk

export VERILOG_DEFINES = -D BLSU_REDUCED
