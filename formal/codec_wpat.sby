[tasks]
w00
w01
w02
w03
w04
w05
w06
w07
w08
w09
w10
w11
w12
w13
w14
w15
cover

[options]
timeout 2400
w00: mode bmc
w00: depth 7
w01: mode bmc
w01: depth 7
w02: mode bmc
w02: depth 7
w03: mode bmc
w03: depth 7
w04: mode bmc
w04: depth 7
w05: mode bmc
w05: depth 7
w06: mode bmc
w06: depth 7
w07: mode bmc
w07: depth 7
w08: mode bmc
w08: depth 7
w09: mode bmc
w09: depth 7
w10: mode bmc
w10: depth 7
w11: mode bmc
w11: depth 7
w12: mode bmc
w12: depth 7
w13: mode bmc
w13: depth 7
w14: mode bmc
w14: depth 7
w15: mode bmc
w15: depth 7
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions imc_pkg.sv imc_comp_wpat.sv imc_decomp_wpat.sv codec_wpat_core.sv --top codec_wpat_core
w00: read_slang -D WORD=0 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w01: read_slang -D WORD=1 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w02: read_slang -D WORD=2 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w03: read_slang -D WORD=3 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w04: read_slang -D WORD=4 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w05: read_slang -D WORD=5 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w06: read_slang -D WORD=6 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w07: read_slang -D WORD=7 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w08: read_slang -D WORD=8 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w09: read_slang -D WORD=9 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w10: read_slang -D WORD=10 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w11: read_slang -D WORD=11 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w12: read_slang -D WORD=12 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w13: read_slang -D WORD=13 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w14: read_slang -D WORD=14 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
w15: read_slang -D WORD=15 -D NARROW_OTHERS=1 codec_wpat_check.sv --top codec_wpat_check
cover: read_slang codec_wpat_check.sv --top codec_wpat_check
prep -top codec_wpat_check

[files]
../rtl/imc_pkg.sv
../rtl/imc_comp_wpat.sv
../rtl/imc_decomp_wpat.sv
codec_wpat_core.sv
codec_wpat_check.sv
