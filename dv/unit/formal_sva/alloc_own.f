rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
rtl/imc_ram_1r1w.sv
rtl/imc_alloc.sv
formal/alloc_own_core.sv
dv/unit/formal_sva/tb_alloc_own.sv
