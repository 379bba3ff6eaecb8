rtl/imc_pkg.sv
dv/tb/imc_tb_pkg.sv
rtl/imc_fifo.sv
rtl/imc_ram_1r1w.sv
rtl/imc_realloc.sv
formal/realloc_lock_core.sv
dv/unit/formal_sva/tb_realloc_lock.sv
