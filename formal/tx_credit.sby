[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DMR_TILE_DIM=2 mr_pkg.sv mr_out_if.sv mr_credit_if.sv mr_crret_if.sv mr_cfg_if.sv mr_cong_if.sv mr_tx_metric.sv mr_tx.sv tx_credit_prf.sv --top tx_credit_prf
prep -top tx_credit_prf

[files]
../rtl/mr_pkg.sv
../rtl/if/mr_out_if.sv
../rtl/if/mr_credit_if.sv
../rtl/if/mr_crret_if.sv
../rtl/if/mr_cfg_if.sv
../rtl/if/mr_cong_if.sv
../rtl/mr_tx_metric.sv
../rtl/mr_tx.sv
tx_credit_prf.sv
