rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
rtl/imc_comp_bdelta.sv
rtl/imc_decomp_bdelta.sv
rtl/imc_decomp_high_half.sv
formal/codec_bdelta_core.sv
dv/unit/formal_sva/tb_codec_bdelta.sv
