[tasks]
prove_sat  prove sat
prove_spec prove spec
cover_sat  cover sat
cover_spec cover spec

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
sat:  read_slang mr_age_arb.sv age_arb_prf.sv --top age_arb_prf -G N=4 -G AGE_W=3 -G SPEC_AGES=0
spec: read_slang mr_age_arb.sv age_arb_prf.sv --top age_arb_prf -G N=4 -G AGE_W=3 -G SPEC_AGES=1
prep -top age_arb_prf

[files]
../rtl/mr_age_arb.sv
age_arb_prf.sv
