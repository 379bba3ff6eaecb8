../../../rtl/imc_pkg.sv
tb_meta_pkg.sv
../../../rtl/imc_ram_1p.sv
../../../rtl/imc_ram_1r1w.sv
../../../rtl/imc_meta_secded_enc.sv
../../../rtl/imc_meta_secded_dec.sv
../../../rtl/imc_meta_upd.sv
../../../rtl/imc_meta_wb.sv
../../../rtl/imc_meta_mshr.sv
../../../rtl/imc_meta_victim.sv
../../../rtl/imc_meta_event.sv
../../../rtl/imc_meta_bank.sv
../../../rtl/imc_meta_cache.sv
tb_layout_model.sv
tb_scan_model.sv
tb.sv
