[tasks]
cover
bmc
prove

[options]
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 24
prove: mode prove

[engines]
cover: smtbmc yices
bmc: smtbmc yices
prove: abc pdr

[script]
~prove: read_slang -f formal/qm/files.f --top sch_qm_formal
prove: read_slang -D HOLD_ONLY -f formal/qm/files.f --top sch_qm_formal
prep -flatten -top sch_qm_formal
memory_map
opt_clean
setundef -undriven -anyseq
prove: techmap
prove: opt -fast
prove: setundef -anyseq

[files]
rtl/include rtl/include
rtl/qm rtl/qm
formal/common formal/common
formal/qm formal/qm
