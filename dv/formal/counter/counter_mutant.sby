[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL crb_pkg.sv crb_sat_counter.sv crb_counter_props.sv --top crb_counter_props
prep -top crb_counter_props

[files]
crb_pkg.sv
crb_sat_counter.sv
crb_counter_props.sv
