[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mr_pkg.sv mr_ram_1r1w.sv mr_ibuf_free.sv ibuf_free_prf.sv --top ibuf_free_prf
prep -top ibuf_free_prf

[files]
mr_pkg.sv ../build/formal/small/mr_pkg.sv
../rtl/mem/mr_ram_1r1w.sv
../rtl/mr_ibuf_free.sv
ibuf_free_prf.sv
