[tasks]
bmc
bmc_write
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 12
bmc_write: mode bmc
bmc_write: depth 13
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
bmc_write: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions imc_pkg.sv imc_ram_1r1w.sv imc_mem_ids.sv imc_mem_rdq.sv imc_mem_wq.sv imc_mem_otab.sv imc_mem_resp.sv imc_mem_filter.sv imc_mem_wr_entry.sv imc_mem_wr_issue.sv imc_mem_port.sv mem_order_core.sv --top mem_order_core
bmc: read_slang mem_order_check.sv --top mem_order_check
bmc_write: read_slang -G ACTIVE_RD=1 -G ACTIVE_WR=1 mem_order_check.sv --top mem_order_check
cover: read_slang mem_order_check.sv --top mem_order_check
prep -top mem_order_check

[files]
../rtl/imc_pkg.sv
../rtl/imc_ram_1r1w.sv
../rtl/imc_mem_ids.sv
../rtl/imc_mem_rdq.sv
../rtl/imc_mem_wq.sv
../rtl/imc_mem_otab.sv
../rtl/imc_mem_resp.sv
../rtl/imc_mem_filter.sv
../rtl/imc_mem_wr_entry.sv
../rtl/imc_mem_wr_issue.sv
../rtl/imc_mem_port.sv
mem_order_core.sv
mem_order_check.sv
