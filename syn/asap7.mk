# ASAP7 slow corner, regular threshold cells, and the memory macros that
# imc_ram_1p and imc_ram_1r1w place
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SYN_CELL_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYN_MACROS := \
  fakeram7_256x256 \
  fakeram_256x128 \
  fakeram_256x64 \
  fakeram7_128x64 \
  fakeram7_256x32 \
  fakeram_512x8 \
  fakeram7_2048x39 \
  fakeram_32x46 \
  fakeregfile_64x64 \
  fakeregfile_32x46

SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS := $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC := syn/imc.sdc
# every unit that is laid out on its own (make synth-units)
SYN_UNITS := imc_comp imc_decomp imc_layout imc_host_port imc_meta_cache imc_mem_port imc_alloc \
  imc_realloc imc_csr imc_rmw imc_repack imc_capacity

# cell models for gate-level simulation; empty.v holds the tap, fill and decap cells
GATE_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
