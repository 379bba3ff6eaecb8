[tasks]
b64d1
b64d2
b64d4
b32d1
b32d2
b64d1_cover
b64d2_cover
b64d4_cover
b32d1_cover
b32d2_cover

[options]
timeout 2400
b64d1: mode bmc
b64d1: depth 7
b64d1_cover: mode cover
b64d1_cover: depth 8
b64d2: mode bmc
b64d2: depth 7
b64d2_cover: mode cover
b64d2_cover: depth 8
b64d4: mode bmc
b64d4: depth 7
b64d4_cover: mode cover
b64d4_cover: depth 8
b32d1: mode bmc
b32d1: depth 7
b32d1_cover: mode cover
b32d1_cover: depth 8
b32d2: mode bmc
b32d2: depth 7
b32d2_cover: mode cover
b32d2_cover: depth 8

[engines]
b64d1: smtbmc bitwuzla
b64d1_cover: smtbmc bitwuzla
b64d2: smtbmc yices
b64d4: smtbmc yices
b32d1: smtbmc yices
b32d2: smtbmc yices
b64d2_cover: smtbmc yices
b64d4_cover: smtbmc yices
b32d1_cover: smtbmc yices
b32d2_cover: smtbmc yices

[script]
b64d1: read_slang --ignore-assertions -D BD_KIND=1 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b64d1_cover: read_slang --ignore-assertions -D BD_KIND=1 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b64d2: read_slang --ignore-assertions -D BD_KIND=2 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b64d2_cover: read_slang --ignore-assertions -D BD_KIND=2 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b64d4: read_slang --ignore-assertions -D BD_KIND=3 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b64d4_cover: read_slang --ignore-assertions -D BD_KIND=3 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b32d1: read_slang --ignore-assertions -D BD_KIND=4 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b32d1_cover: read_slang --ignore-assertions -D BD_KIND=4 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b32d2: read_slang --ignore-assertions -D BD_KIND=5 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
b32d2_cover: read_slang --ignore-assertions -D BD_KIND=5 imc_pkg.sv imc_comp_bdelta.sv imc_decomp_bdelta.sv imc_decomp_high_half.sv codec_bdelta_core.sv --top codec_bdelta_core
read_slang codec_bdelta_check.sv --top codec_bdelta_check
prep -top codec_bdelta_check

[files]
../rtl/imc_pkg.sv
../rtl/imc_comp_bdelta.sv
../rtl/imc_decomp_bdelta.sv
../rtl/imc_decomp_high_half.sv
codec_bdelta_core.sv
codec_bdelta_check.sv
