[tasks]
two_prove two prove
one_prove one prove
two_cover two cover

[options]
prove: mode prove
two_prove: depth 22
one_prove: depth 32
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
one: read_slang -D FORMAL -D SYNTHESIS -G NUM_LANES=1 crb_pkg.sv crb_band_coef_pkg.sv crb_band_pkg.sv crb_band_rail.sv crb_band_split.sv crb_band_split_props.sv --top crb_band_split_props
two: read_slang -D FORMAL -D SYNTHESIS -G NUM_LANES=2 crb_pkg.sv crb_band_coef_pkg.sv crb_band_pkg.sv crb_band_rail.sv crb_band_split.sv crb_band_split_props.sv --top crb_band_split_props
prep -top crb_band_split_props
opt_mem
memory_map
opt -fast

[files]
../../../rtl/pkg/crb_pkg.sv
../../../rtl/dpd/crb_band_coef_pkg.sv
../../../rtl/dpd/crb_band_pkg.sv
../../../rtl/dpd/crb_band_rail.sv
../../../rtl/dpd/crb_band_split.sv
crb_band_split_props.sv
