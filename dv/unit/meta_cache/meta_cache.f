rtl/imc_pkg.sv
dv/unit/meta_cache/tb_meta_pkg.sv
rtl/imc_ram_1p.sv
rtl/imc_ram_1r1w.sv
rtl/imc_meta_secded_enc.sv
rtl/imc_meta_secded_dec.sv
rtl/imc_meta_upd.sv
rtl/imc_meta_wb.sv
rtl/imc_meta_mshr.sv
rtl/imc_meta_victim.sv
rtl/imc_meta_event.sv
rtl/imc_meta_bank.sv
rtl/imc_meta_cache.sv
dv/unit/meta_cache/tb_layout_model.sv
dv/unit/meta_cache/tb_scan_model.sv
dv/unit/meta_cache/tb.sv
