[tasks]
prove_large: prove large
prove_small: prove small
cover_large: cover large
cover_small: cover small

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
read -formal row48_padding.v
large: chparam -set POSITION_BITS 10 row48_padding
small: chparam -set POSITION_BITS 9 row48_padding
prep -top row48_padding

[files]
row48_padding.v
