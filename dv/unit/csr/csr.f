rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
rtl/imc_csr_stats.sv
rtl/imc_csr_errlog.sv
rtl/imc_csr_cmd.sv
rtl/imc_csr.sv
dv/unit/csr/tb_csr.sv
