# m24: default of ck_hit_full in the scheduler's head check

# Match registers and ports only, and leave the memories whole. Matching
# every wire of the 256 way copies, or mapping the memories to flops, makes
# the partition step run out of time or memory.
[gold]
read_slang -f @GOLD@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
async2sync
opt_clean
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[gate]
read_slang -f @GATE@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
async2sync
opt_clean
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
