[tasks]
cover
bmc
prove

[options]
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 3

[engines]
cover: smtbmc yices
bmc: smtbmc yices
prove: smtbmc yices

[script]
~prove: read_slang -f formal/qm/files.f --top sch_qm_formal
prove: read_slang -D HOLD_ONLY -f formal/qm/files.f --top sch_qm_formal
prep -flatten -top sch_qm_formal
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/qm rtl/qm
formal/common formal/common
formal/qm formal/qm
