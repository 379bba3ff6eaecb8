+define+IMC_GATE_NETLIST
+incdir+dv/tb
rtl/imc_pkg.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
dv/model/imc_ref_codec_pkg.sv
dv/model/imc_ref_model_pkg.sv
dv/tb/imc_tb_pkg.sv
dv/tb/imc_tb_host.sv
dv/tb/imc_tb_dram.sv
dv/tb/imc_tb_apb.sv
dv/tb/imc_probe_pkg.sv
dv/tb/tb_top.sv
dv/tb/imc_tb_regs.c
