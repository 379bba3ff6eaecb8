# every field of the write request is assigned after its default,
# so the default's value never reaches the output

[gold]
read_slang --ignore-assertions {rtl}/imc_pkg.sv {rtl}/imc_ram_1r1w.sv {gold} --top imc_meta_wb
prep -top imc_meta_wb
memory_map

[gate]
read_slang --ignore-assertions {rtl}/imc_pkg.sv {rtl}/imc_ram_1r1w.sv {gate} --top imc_meta_wb
prep -top imc_meta_wb
memory_map

[strategy sat]
use sat
depth 1
