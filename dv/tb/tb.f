+incdir+dv/tb
dv/model/imc_ref_codec_pkg.sv
dv/model/imc_ref_model_pkg.sv
dv/tb/imc_tb_pkg.sv
dv/tb/imc_tb_host.sv
dv/tb/imc_tb_dram.sv
dv/tb/imc_tb_apb.sv
dv/tb/imc_probe_pkg.sv
dv/tb/tb_top.sv
dv/tb/imc_host_probe.sv
dv/tb/imc_tb_regs.c
