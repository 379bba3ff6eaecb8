rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
rtl/imc_comp_wpat.sv
rtl/imc_decomp_wpat.sv
formal/codec_wpat_core.sv
dv/unit/formal_sva/tb_codec_wpat.sv
