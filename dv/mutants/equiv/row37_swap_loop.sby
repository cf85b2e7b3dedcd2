[tasks]
prove
cover
loop

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
loop: mode prove
loop: depth 2

[engines]
smtbmc bitwuzla

[script]
prove: read -formal row37_swap_loop.v
cover: read -formal row37_swap_loop.v
prove: prep -top row37_swap_loop
cover: prep -top row37_swap_loop
loop: read -formal row37_loop_model.v
loop: prep -top row37_loop_model

[files]
row37_swap_loop.v
row37_loop_model.v
