rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
dv/model/imc_ref_codec_pkg.sv
rtl/imc_comp_wpat.sv
rtl/imc_comp_bdelta.sv
rtl/imc_codec_delay.sv
rtl/imc_comp.sv
rtl/imc_decomp_wpat.sv
rtl/imc_decomp_bdelta.sv
rtl/imc_decomp_high_half.sv
rtl/imc_decomp.sv
dv/unit/codec/tb_codec.sv
