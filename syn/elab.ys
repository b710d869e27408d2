read_slang -F rtl/crb_dfe.f --top crb_dfe_top
hierarchy -check -top crb_dfe_top
proc

# no latch may be inferred anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven, multiply driven and combinational loops across the hierarchy
flatten
opt_clean
check -assert
