# m24: default of ck_hit_full in the scheduler's head check

[gold]
read_slang -f @GOLD@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
async2sync

[gate]
read_slang -f @GATE@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
async2sync

[strategy sat]
use sat
depth 1
