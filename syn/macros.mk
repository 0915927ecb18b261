# ASAP7 memory macros that the RAM wrappers (rtl/common/ita_ram_1p.sv, ita_ram_1r1w.sv) may
# instantiate when ITA_USE_ASAP7_MACROS is defined: every type in the tables of
# rtl/common/ita_ram_pkg.sv, whichever a configuration ends up using. Include this file in a
# flow configuration after FLOW_HOME is set; the flow ignores macros that are not instantiated.

ASAP7_MACRO_DIR ?= $(FLOW_HOME)/platforms/asap7

ASAP7_SRAM_1P_MACROS := \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeram_256x64 fakeram_256x128 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeram_32x46
ASAP7_REGFILE_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_RAM_MACROS := $(ASAP7_SRAM_1P_MACROS) $(ASAP7_REGFILE_MACROS)

ADDITIONAL_LEFS += $(foreach m,$(ASAP7_RAM_MACROS),$(ASAP7_MACRO_DIR)/lef/$(m).lef)
ADDITIONAL_LIBS += $(foreach m,$(ASAP7_RAM_MACROS),$(ASAP7_MACRO_DIR)/lib/NLDM/$(m).lib)
