# ICU_ELAB_FILES and ICU_ELAB_PARAMS come from the Makefile's elab target
set files $::env(ICU_ELAB_FILES)
set params $::env(ICU_ELAB_PARAMS)

yosys read_slang -Irtl --top icu_top {*}$params {*}$files
yosys hierarchy -check -top icu_top
yosys proc

# latches inferred by proc
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH_*}

# loops, undriven and multiply driven nets, across module boundaries
yosys flatten
yosys check -assert
