+incdir+dv/tb
dv/config/imc_small_pkg.sv
dv/model/imc_ref_codec_pkg.sv
dv/model/imc_ref_model_pkg.sv
dv/tb/imc_tb_pkg.sv
dv/tb/imc_tb_host.sv
dv/tb/imc_tb_dram.sv
dv/tb/imc_tb_apb.sv
dv/tb/imc_probe_pkg.sv
dv/tb/tb_top.sv
dv/tb/imc_host_probe.sv
rtl/sva/imc_meta_lookup_sva.sv
rtl/sva/imc_meta_pick_sva.sv
rtl/sva/imc_meta_victim_sva.sv
rtl/sva/imc_meta_ways_sva.sv
rtl/sva/imc_meta_check_sva.sv
rtl/sva/imc_meta_prefetch_sva.sv
rtl/sva/imc_repack_store_sva.sv
dv/tb/imc_tb_regs.c
