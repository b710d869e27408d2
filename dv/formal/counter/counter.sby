[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL crb_pkg.sv crb_sat_counter.sv crb_counter_props.sv --top crb_counter_props
prep -top crb_counter_props

[files]
../../../rtl/pkg/crb_pkg.sv
../../../rtl/common/crb_sat_counter.sv
crb_counter_props.sv
