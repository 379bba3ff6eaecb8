# the initial value of cold_way is overwritten whenever a cold way exists,
# and it is selected only then, so the outputs of the two designs agree

[gold]
read_verilog -sv {gold}
prep -top imc_meta_victim

[gate]
read_verilog -sv {gate}
prep -top imc_meta_victim

[match imc_meta_victim]
gold-nomatch cold_way
gate-nomatch cold_way

[strategy sat]
use sat
depth 1
