[tasks]
cover
bmc
fence
prove

[options]
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 20
fence: mode bmc
fence: depth 25
prove: mode prove
prove: depth 3

[engines]
fence: smtbmc bitwuzla
~fence: smtbmc yices

[script]
cover: read_slang -f formal/qm/files.f --top sch_qm_formal
bmc: read_slang -f formal/qm/files.f --top sch_qm_formal
fence: read_slang -D ONE_QUEUE -f formal/qm/files.f --top sch_qm_formal
prove: read_slang -D HOLD_ONLY -f formal/qm/files.f --top sch_qm_formal
prep -flatten -top sch_qm_formal
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/qm/sch_qm_rr.v rtl/qm/sch_qm_rr.v
rtl/qm/sch_qm_sched.v rtl/qm/sch_qm_sched.v
rtl/qm/sch_qm_buf.v rtl/qm/sch_qm_buf.v
rtl/qm/sch_qm.v rtl/qm/sch_qm.v
rtl/qm/sch_qm_defs.vh formal/qm/sch_qm_defs.vh
formal/common formal/common
formal/qm/files.f formal/qm/files.f
formal/qm/sch_qm_formal.sv formal/qm/sch_qm_formal.sv
