# m24: default of ck_hit_full in the scheduler's head check

# Match registers and ports only. Matching every wire of the 256 way
# copies makes the partition step run for longer than the proof.
[gold]
read_slang -f @GOLD@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
memory_map
async2sync
opt_clean
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[gate]
read_slang -f @GATE@ @BOXES@ --top sch_fau_sched
prep -top sch_fau_sched
memory_map
async2sync
opt_clean
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
