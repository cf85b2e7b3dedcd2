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
read -formal row50_chunk_loop.v
large: chparam -set WORD_BITS 10 row50_chunk_loop
small: chparam -set WORD_BITS 11 row50_chunk_loop
prep -top row50_chunk_loop

[files]
row50_chunk_loop.v
