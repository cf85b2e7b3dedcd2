[tasks]
lanes4 small
lanes1 small
lanes2 small
lanes4_full_l1 full
lanes4_full_l2 full
lanes4_full_l3 full
lanes4_full_l4 full
lanes1_full_l1 full
lanes1_full_l2 full
lanes1_full_l3 full
lanes1_full_l4 full
lanes4_cover cover
lanes1_cover cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read -formal -I. icu_tree_addr.v
read -formal -I. icu_tree_addr_formal.v
lanes4: chparam -set LANES 4 -set MAX_COLUMNS 80 -set WIDTH_LIMIT 80 icu_tree_addr_formal
lanes1: chparam -set LANES 1 -set MAX_COLUMNS 80 -set WIDTH_LIMIT 80 icu_tree_addr_formal
lanes2: chparam -set LANES 2 -set MAX_COLUMNS 80 -set WIDTH_LIMIT 80 icu_tree_addr_formal
lanes4_full_l1: chparam -set LANES 4 -set MAX_COLUMNS 2048 -set WIDTH_LIMIT 2048 -set LEVELS_LOW 1 -set LEVELS_HIGH 1 icu_tree_addr_formal
lanes4_full_l2: chparam -set LANES 4 -set MAX_COLUMNS 2048 -set WIDTH_LIMIT 2048 -set LEVELS_LOW 2 -set LEVELS_HIGH 2 icu_tree_addr_formal
lanes4_full_l3: chparam -set LANES 4 -set MAX_COLUMNS 2048 -set WIDTH_LIMIT 2048 -set LEVELS_LOW 3 -set LEVELS_HIGH 3 icu_tree_addr_formal
lanes4_full_l4: chparam -set LANES 4 -set MAX_COLUMNS 2048 -set WIDTH_LIMIT 2048 -set LEVELS_LOW 4 -set LEVELS_HIGH 4 icu_tree_addr_formal
lanes4_cover: chparam -set LANES 4 -set MAX_COLUMNS 80 -set WIDTH_LIMIT 80 icu_tree_addr_formal
lanes1_cover: chparam -set LANES 1 -set MAX_COLUMNS 80 -set WIDTH_LIMIT 80 icu_tree_addr_formal
lanes1_full_l1: chparam -set LANES 1 -set MAX_COLUMNS 1024 -set WIDTH_LIMIT 1024 -set LEVELS_LOW 1 -set LEVELS_HIGH 1 icu_tree_addr_formal
lanes1_full_l2: chparam -set LANES 1 -set MAX_COLUMNS 1024 -set WIDTH_LIMIT 1024 -set LEVELS_LOW 2 -set LEVELS_HIGH 2 icu_tree_addr_formal
lanes1_full_l3: chparam -set LANES 1 -set MAX_COLUMNS 1024 -set WIDTH_LIMIT 1024 -set LEVELS_LOW 3 -set LEVELS_HIGH 3 icu_tree_addr_formal
lanes1_full_l4: chparam -set LANES 1 -set MAX_COLUMNS 1024 -set WIDTH_LIMIT 1024 -set LEVELS_LOW 4 -set LEVELS_HIGH 4 icu_tree_addr_formal
prep -top icu_tree_addr_formal

[files]
../../rtl/icu_defs.vh
../../rtl/icu_tree_addr.v
icu_tree_addr_formal.v
