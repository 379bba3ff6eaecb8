rtl/imc_pkg.sv
rtl/imc_ram_1r1w.sv
rtl/imc_alloc.sv
dv/unit/alloc/tb.sv
