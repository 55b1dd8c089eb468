RAM_BUILD  := $(BUILD)/ram
RAM_MODELS := dv/ram/fakeram7_256x256.sv dv/ram/fakeregfile_model.sv dv/ram/fakeregfile_32x46.sv dv/ram/fakeregfile_64x64.sv \
              dv/ram/fakeregfile_128x64.sv
RAM_SRCS   := rtl/mar_ram_sp.sv rtl/mar_ram_1r1w.sv dv/ram/tb_mar_ram_1r1w_port.sv \
              dv/ram/tb_mar_ram_sp_port.sv dv/ram/tb_mar_ram.sv

.PHONY: test-ram
UNIT_TESTS += test-ram

# the wrappers run on their flop models and on the macro models
test-ram:
	@mkdir -p $(RAM_BUILD)/flops $(RAM_BUILD)/macros
	$(VERILATOR_SIM) --Mdir $(RAM_BUILD)/flops --top-module tb_mar_ram -o tb_mar_ram $(RAM_SRCS)
	$(VERILATOR_SIM) --Mdir $(RAM_BUILD)/macros --top-module tb_mar_ram -o tb_mar_ram \
	  +define+MAR_FAKERAM $(RAM_MODELS) $(RAM_SRCS)
	$(RAM_BUILD)/flops/tb_mar_ram +verilator+rand+reset+2 +verilator+seed+17
	$(RAM_BUILD)/macros/tb_mar_ram +verilator+rand+reset+2 +verilator+seed+17
