[tasks]
cover
bmc

[options]
cover: mode cover
cover: depth 32
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/mov/sch_mov.f formal/mov/sch_mov_formal.sv --top sch_mov_formal
prep -flatten -top sch_mov_formal
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/mov rtl/mov
formal/mov formal/mov
